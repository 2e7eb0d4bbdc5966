module vgd_sub_doorbell
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ NUM_DRIVES-1:0] drive_enable,
    input logic [   SQ_IDX_W-1:0] sq_tail      [NUM_DRIVES],
    input logic [ADMIN_IDX_W-1:0] admin_tail   [NUM_DRIVES],
    input logic [           63:2] sq_address   [NUM_DRIVES],
    input logic [           63:2] admin_address[NUM_DRIVES],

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

    output logic pending
);
  localparam int unsigned QUEUES = 2 * NUM_DRIVES;
  localparam int unsigned QUEUE_W = $clog2(QUEUES);
  localparam int unsigned LANE_W = BEAT_SHIFT - 2;
  localparam int unsigned DOORBELL_SIZE = 2;

  // queue q < 8 is the I/O SQ of drive q, q >= 8 the admin SQ of drive q - 8
  logic [SQ_IDX_W-1:0] tail[QUEUES];
  logic [63:2] address[QUEUES];
  logic [SQ_IDX_W-1:0] rung[QUEUES];
  logic [QUEUES-1:0] outstanding;
  logic [QUEUES-1:0] due;
  logic [QUEUE_W-1:0] pointer;
  logic [QUEUE_W-1:0] pick;
  logic pick_valid;
  logic busy;
  logic load;
  logic aw_done;
  logic w_done;

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      tail[d] = sq_tail[d];
      tail[d+NUM_DRIVES] = SQ_IDX_W'(admin_tail[d]);
      address[d] = sq_address[d];
      address[d+NUM_DRIVES] = admin_address[d];
    end
    for (int q = 0; q < QUEUES; q++) begin
      due[q] = drive_enable[q%NUM_DRIVES] && !outstanding[q] && (tail[q] != rung[q]);
    end
  end

  // round robin from the queue after the last one served
  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int i = QUEUES - 1; i >= 0; i--) begin
      logic [QUEUE_W-1:0] q;
      q = pointer + QUEUE_W'(i);
      if (due[q]) begin
        pick = q;
        pick_valid = 1'b1;
      end
    end
  end

  assign load = !busy && pick_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      aw_done <= 1'b0;
      w_done <= 1'b0;
      pointer <= '0;
      outstanding <= '0;
      for (int q = 0; q < QUEUES; q++) rung[q] <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (!drive_enable[q%NUM_DRIVES]) rung[q] <= '0;
      end

      if (load) begin
        busy <= 1'b1;
        aw_done <= 1'b0;
        w_done <= 1'b0;
        pointer <= pick + 1'b1;
        rung[pick] <= tail[pick];
      end else if (busy) begin
        if (aw_valid && aw_ready) aw_done <= 1'b1;
        if (w_valid && w_ready) w_done <= 1'b1;
        if ((aw_done || (aw_valid && aw_ready)) && (w_done || (w_valid && w_ready))) busy <= 1'b0;
      end

      for (int q = 0; q < QUEUES; q++) begin
        if (load && pick == QUEUE_W'(q)) outstanding[q] <= 1'b1;
        else if (b_valid && b_id == CLIENT_ID_W'(q)) outstanding[q] <= 1'b0;
      end
    end
  end

  // write held until both channels take it
  logic [  LANE_W-1:0] lane;
  logic [SQ_IDX_W-1:0] value;

  always_ff @(posedge clk) begin
    if (load) begin
      aw_addr <= {address[pick], 2'b00};
      aw_id <= CLIENT_ID_W'(pick);
      value <= tail[pick];
      lane <= address[pick][BEAT_SHIFT-1:2];
    end
  end

  assign aw_valid = busy && !aw_done;
  assign w_valid  = busy && !w_done;
  assign aw_len   = '0;
  assign aw_size  = SIZE_W'(DOORBELL_SIZE);
  assign aw_user  = AT_UNTRANSLATED;
  assign w_last   = 1'b1;

  always_comb begin
    w_data = '0;
    w_strb = '0;
    w_data[lane*32+:32] = 32'(value);
    w_strb[lane*4+:4] = 4'hf;
  end

  assign pending = busy || due != '0 || outstanding != '0;
endmodule
