module tb_sub_top
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [63:APERTURE_SHIFT] aperture_base,
    input logic [   NUM_DRIVES-1:0] drive_enable,
    input logic [     SQ_IDX_W-1:0] drive_depth_m1    [NUM_DRIVES],
    input logic [             63:2] drive_sq_doorbell [NUM_DRIVES],
    input logic [             63:2] drive_asq_doorbell[NUM_DRIVES],

    input  logic               reserve_valid,
    output logic               reserve_ready,
    input  logic [DRIVE_W-1:0] reserve_drive,

    input  logic     command_valid,
    output logic     command_ready,
    input  command_t command_data,

    input  logic     head_valid,
    output logic     head_ready,
    input  sq_head_t head_data,

    input  logic       admin_valid,
    output logic       admin_ready,
    input  admin_sqe_t admin_data,

    input  logic           read_valid,
    output logic           read_ready,
    input  aperture_read_t read_data,

    output logic           rdata_valid,
    input  logic           rdata_ready,
    output aperture_beat_t rdata,

    output logic                   aw_valid,
    input  logic                   aw_ready,
    output logic [CLIENT_ID_W-1:0] aw_id,
    output logic [     ADDR_W-1:0] aw_addr,
    output logic [      LEN_W-1:0] aw_len,
    output logic [     SIZE_W-1:0] aw_size,
    output logic [  UP_USER_W-1:0] aw_user,
    output logic                   w_valid,
    input  logic                   w_ready,
    output logic [     DATA_W-1:0] w_data,
    output logic [     STRB_W-1:0] w_strb,
    output logic                   w_last,
    input  logic                   b_valid,
    input  logic [CLIENT_ID_W-1:0] b_id,

    output logic idle
);
  vgd_cfg_if cfg ();
  vgd_stream_if #(.T(logic [DRIVE_W-1:0])) sq_reserve ();
  vgd_stream_if #(.T(command_t)) command ();
  vgd_stream_if #(.T(sq_head_t)) sq_head ();
  vgd_stream_if #(.T(admin_sqe_t)) admin_sqe ();
  vgd_stream_if #(.T(aperture_read_t)) aperture_read ();
  vgd_stream_if #(.T(aperture_beat_t)) aperture_rdata ();
  vgd_axi_wr_if #(.USER_W(UP_USER_W)) up_wr ();

  // configuration
  always_comb begin
    cfg.enable = 1'b1;
    cfg.aperture_base = aperture_base;
    cfg.hbm_base = '0;
    cfg.hbm_limit = '0;
    cfg.replay_limit = REPLAY_LIMIT_RESET;
    cfg.prg_credits = PRG_CREDITS_RESET;
    cfg.flush_on_quiesce = 1'b0;
    cfg.hysteresis = HYSTERESIS_RESET;
    for (int r = 0; r < NUM_RINGS; r++) cfg.ring[r] = '0;
    for (int d = 0; d < NUM_DRIVES; d++) begin
      cfg.drive_enable[d] = drive_enable[d];
      cfg.drive_depth_m1[d] = drive_depth_m1[d];
      cfg.drive_sq_doorbell[d] = drive_sq_doorbell[d];
      cfg.drive_asq_doorbell[d] = drive_asq_doorbell[d];
    end
  end

  assign sq_reserve.valid = reserve_valid;
  assign sq_reserve.data = reserve_drive;
  assign reserve_ready = sq_reserve.ready;
  assign command.valid = command_valid;
  assign command.data = command_data;
  assign command_ready = command.ready;
  assign sq_head.valid = head_valid;
  assign sq_head.data = head_data;
  assign head_ready = sq_head.ready;
  assign admin_sqe.valid = admin_valid;
  assign admin_sqe.data = admin_data;
  assign admin_ready = admin_sqe.ready;
  assign aperture_read.valid = read_valid;
  assign aperture_read.data = read_data;
  assign read_ready = aperture_read.ready;
  assign rdata_valid = aperture_rdata.valid;
  assign rdata = aperture_rdata.data;
  assign aperture_rdata.ready = rdata_ready;

  assign aw_valid = up_wr.aw_valid;
  assign aw_id = up_wr.aw_id;
  assign aw_addr = up_wr.aw_addr;
  assign aw_len = up_wr.aw_len;
  assign aw_size = up_wr.aw_size;
  assign aw_user = up_wr.aw_user;
  assign up_wr.aw_ready = aw_ready;
  assign w_valid = up_wr.w_valid;
  assign w_data = up_wr.w_data;
  assign w_strb = up_wr.w_strb;
  assign w_last = up_wr.w_last;
  assign up_wr.w_ready = w_ready;
  assign up_wr.b_valid = b_valid;
  assign up_wr.b_id = b_id;
  assign up_wr.b_resp = RESP_OKAY;

  vgd_sub u_sub (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .sq_reserve(sq_reserve),
      .command(command),
      .sq_head(sq_head),
      .admin_sqe(admin_sqe),
      .aperture_read(aperture_read),
      .aperture_rdata(aperture_rdata),
      .up_wr(up_wr),
      .idle(idle)
  );
endmodule
