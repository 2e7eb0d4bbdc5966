module vgd_regs_mailbox
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic [    DRIVE_W-1:0] write_drive,
    input logic [            3:0] write_word,
    input logic [LITE_DATA_W-1:0] write_data,
    input logic                   sqe_write,
    input logic                   submit,
    input logic                   done_clear,
    input logic [ NUM_DRIVES-1:0] abandon,

    input  logic [    DRIVE_W-1:0] read_drive,
    input  logic [            3:0] read_word,
    output logic [LITE_DATA_W-1:0] read_sqe,
    output logic [LITE_DATA_W-1:0] read_cqe,
    output logic [            1:0] read_status,

    output logic [NUM_DRIVES-1:0] busy,
    output logic                  pending,

    vgd_stream_if.source admin_sqe,
    vgd_stream_if.sink   admin_cqe
);
  localparam int unsigned SQE_WORDS = SQE_W / 32;
  localparam int unsigned CQE_WORDS = CQE_W / 32;

  logic [31:0] sqe[NUM_DRIVES][SQE_WORDS];
  logic [31:0] cqe[NUM_DRIVES][CQE_WORDS];
  logic [NUM_DRIVES-1:0] done;
  logic sqe_valid;
  admin_sqe_t sqe_data;
  admin_cqe_t cqe_data;
  logic cqe_fire;
  logic cqe_take;
  logic submit_send;
  logic [SQE_W-1:0] submit_entry;

  // a completion that arrives after its command was ended is not taken, so it cannot end a later one
  assign cqe_data = admin_cqe.data;
  assign cqe_fire = admin_cqe.valid && admin_cqe.ready;
  assign cqe_take = cqe_fire && busy[cqe_data.drive];

  // an entry leaves only for a drive that can fetch it, so the command ended here and the entry
  // dropped later are always the same command
  assign submit_send = submit && !abandon[write_drive];

  // entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < NUM_DRIVES; d++) begin
        for (int w = 0; w < SQE_WORDS; w++) sqe[d][w] <= '0;
        for (int w = 0; w < CQE_WORDS; w++) cqe[d][w] <= '0;
      end
    end else begin
      if (sqe_write) sqe[write_drive][write_word] <= write_data;
      if (cqe_take) begin
        for (int w = 0; w < CQE_WORDS; w++) cqe[cqe_data.drive][w] <= cqe_data.entry[w*32+:32];
      end
    end
  end

  // submit and completion
  always_comb begin
    for (int w = 0; w < SQE_WORDS; w++) submit_entry[w*32+:32] = sqe[write_drive][w];
    submit_entry[31:16] = MAILBOX_CID;
  end

  assign admin_cqe.ready = running;
  assign admin_sqe.valid = sqe_valid;
  assign admin_sqe.data = sqe_data;
  assign pending = sqe_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      done <= '0;
      sqe_valid <= 1'b0;
    end else begin
      if (admin_sqe.valid && admin_sqe.ready) sqe_valid <= 1'b0;
      if (submit_send) sqe_valid <= 1'b1;
      busy <= busy & ~abandon;
      if (done_clear) done[write_drive] <= 1'b0;
      if (cqe_take) begin
        busy[cqe_data.drive] <= 1'b0;
        done[cqe_data.drive] <= 1'b1;
      end
      if (submit) begin
        busy[write_drive] <= submit_send;
        done[write_drive] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (submit_send) begin
      sqe_data.drive <= write_drive;
      sqe_data.entry <= submit_entry;
    end
  end

  assign read_sqe = sqe[read_drive][read_word];
  assign read_cqe = cqe[read_drive][read_word[1:0]];
  assign read_status = {done[read_drive], busy[read_drive]};
endmodule
