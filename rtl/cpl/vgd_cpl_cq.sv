module vgd_cpl_cq
  import vgd_pkg::*;
#(
    localparam int unsigned QUEUES  = 2 * NUM_DRIVES,
    localparam int unsigned QUEUE_W = $clog2(QUEUES)
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_DRIVES-1:0]               drive_enable,
    input logic [NUM_DRIVES-1:0][SQ_IDX_W-1:0] drive_depth_m1,

    input logic       write_valid,
    input cqe_write_t write_entry,

    output logic               entry_valid,
    input  logic               entry_ready,
    output logic               entry_admin,
    output logic [DRIVE_W-1:0] entry_drive,
    output logic [  CQE_W-1:0] entry_data,

    output logic [ QUEUES-1:0]               doorbell_request,
    output logic [ QUEUES-1:0][SQ_IDX_W-1:0] doorbell_head,
    input  logic                             doorbell_issue,
    input  logic [QUEUE_W-1:0]               doorbell_issue_queue,
    input  logic                             doorbell_done,
    input  logic [QUEUE_W-1:0]               doorbell_done_queue,

    output logic pending
);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned IO_ADDR_W = DRIVE_W + SQ_IDX_W;
  localparam int unsigned ADMIN_ADDR_W = DRIVE_W + ADMIN_IDX_W;
  localparam int unsigned PHASE_BIT = 3 * 32 + 16;

  logic [NUM_DRIVES-1:0] enabled;
  logic [NUM_DRIVES-1:0] enable_rise;
  logic [NUM_DRIVES-1:0][SQ_DEPTH-1:0] io_phase;
  logic [NUM_DRIVES-1:0][ADMIN_DEPTH-1:0] admin_phase;
  logic [QUEUES-1:0][SQ_IDX_W-1:0] head;
  logic [QUEUES-1:0] expect_phase;
  logic [QUEUES-1:0] head_phase;
  logic [QUEUES-1:0] fresh;
  logic [QUEUES-1:0] dirty;
  logic [QUEUES-1:0] busy;

  logic issue_space;
  logic [QUEUES-1:0] pick_grant;
  logic [QUEUE_W-1:0] issue_queue;
  logic issue_valid;
  logic issue_admin;
  logic [DRIVE_W-1:0] issue_drive;
  logic [SQ_IDX_W-1:0] issue_slot;
  logic [QUEUES-1:0] head_wrap;

  logic read_valid;
  logic read_admin;
  logic [DRIVE_W-1:0] read_drive;
  logic [CQE_W-1:0] io_read_data;
  logic [CQE_W-1:0] admin_read_data;
  logic [COUNT_W-1:0] fifo_count;
  logic fifo_push_ready;

  assign enable_rise = drive_enable & ~enabled;

  // queue entries
  vgd_ram_1r1w #(
      .DEPTH(NUM_DRIVES * SQ_DEPTH),
      .WIDTH(CQE_W)
  ) u_io_ram (
      .clk(clk),
      .write(write_valid && !write_entry.admin),
      .write_addr({write_entry.drive, write_entry.slot}),
      .write_data(write_entry.entry),
      .read(issue_valid && !issue_admin),
      .read_addr(IO_ADDR_W'({issue_drive, issue_slot})),
      .read_data(io_read_data)
  );

  vgd_ram_1r1w #(
      .DEPTH(NUM_DRIVES * ADMIN_DEPTH),
      .WIDTH(CQE_W)
  ) u_admin_ram (
      .clk(clk),
      .write(write_valid && write_entry.admin),
      .write_addr({write_entry.drive, write_entry.slot[ADMIN_IDX_W-1:0]}),
      .write_data(write_entry.entry),
      .read(issue_valid && issue_admin),
      .read_addr(ADMIN_ADDR_W'({issue_drive, issue_slot[ADMIN_IDX_W-1:0]})),
      .read_data(admin_read_data)
  );

  // phase bit of every slot, kept in flops so that the head check needs no read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      io_phase <= '0;
      admin_phase <= '0;
    end else begin
      for (int d = 0; d < NUM_DRIVES; d++) begin
        if (enable_rise[d]) begin
          io_phase[d] <= '0;
          admin_phase[d] <= '0;
        end
      end
      if (write_valid && write_entry.admin) begin
        admin_phase[write_entry.drive][write_entry.slot[ADMIN_IDX_W-1:0]] <= write_entry.entry[PHASE_BIT];
      end
      if (write_valid && !write_entry.admin) begin
        io_phase[write_entry.drive][write_entry.slot] <= write_entry.entry[PHASE_BIT];
      end
    end
  end

  // new entry at each head
  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      head_phase[d] = io_phase[d][head[d]];
      head_phase[NUM_DRIVES+d] = admin_phase[d][head[NUM_DRIVES+d][ADMIN_IDX_W-1:0]];
    end
    fresh = (head_phase ~^ expect_phase) & {enabled & drive_enable, enabled & drive_enable};
  end

  // one read per cycle, with room kept for the two reads in flight
  logic pick_valid;
  logic [QUEUE_W-1:0] pick_queue;
  logic [SQ_IDX_W-1:0] pick_slot;

  assign issue_space = (fifo_count + COUNT_W'(issue_valid) + COUNT_W'(read_valid)) < COUNT_W'(FIFO_DEPTH);

  vgd_rr_arbiter #(
      .WIDTH(QUEUES)
  ) u_issue_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(fresh & {QUEUES{issue_space}}),
      .advance(1'b1),
      .grant(pick_grant),
      .grant_index(pick_queue),
      .grant_valid(pick_valid)
  );

  always_comb begin
    pick_slot = '0;
    for (int q = 0; q < QUEUES; q++) pick_slot = pick_slot | (head[q] & {SQ_IDX_W{pick_grant[q]}});
  end

  // the RAM read is a cycle after the pick, so the RAM address comes from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    issue_queue <= pick_queue;
    issue_slot  <= pick_slot;
  end

  assign issue_admin = issue_queue[QUEUE_W-1];
  assign issue_drive = issue_queue[DRIVE_W-1:0];

  // next head of every queue, ready before the grant
  logic [QUEUES-1:0][SQ_IDX_W-1:0] head_next;

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      head_wrap[d] = head[d] == drive_depth_m1[d];
      head_wrap[NUM_DRIVES+d] = head[NUM_DRIVES+d] == SQ_IDX_W'(ADMIN_DEPTH - 1);
    end
    for (int q = 0; q < QUEUES; q++) head_next[q] = head_wrap[q] ? '0 : head[q] + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled <= '0;
      head <= '0;
      expect_phase <= '1;
      dirty <= '0;
      busy <= '0;
    end else begin
      enabled <= drive_enable;
      if (doorbell_issue) begin
        busy[doorbell_issue_queue]  <= 1'b1;
        dirty[doorbell_issue_queue] <= 1'b0;
      end
      if (doorbell_done) busy[doorbell_done_queue] <= 1'b0;
      for (int q = 0; q < QUEUES; q++) begin
        if (pick_grant[q]) begin
          dirty[q] <= 1'b1;
          head[q]  <= head_next[q];
          if (head_wrap[q]) expect_phase[q] <= !expect_phase[q];
        end
      end
      for (int d = 0; d < NUM_DRIVES; d++) begin
        if (enable_rise[d]) begin
          head[d] <= '0;
          head[NUM_DRIVES+d] <= '0;
          expect_phase[d] <= 1'b1;
          expect_phase[NUM_DRIVES+d] <= 1'b1;
          dirty[d] <= 1'b0;
          dirty[NUM_DRIVES+d] <= 1'b0;
        end
      end
    end
  end

  assign doorbell_request = dirty & ~busy & {enabled & drive_enable, enabled & drive_enable};
  assign doorbell_head = head;

  // consumed entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_admin <= issue_admin;
    read_drive <= issue_drive;
  end

  vgd_fifo #(
      .WIDTH(1 + DRIVE_W + CQE_W),
      .DEPTH(FIFO_DEPTH)
  ) u_entries (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_valid),
      .push_ready(fifo_push_ready),
      .push_data({read_admin, read_drive, read_admin ? admin_read_data : io_read_data}),
      .pop_valid(entry_valid),
      .pop_ready(entry_ready),
      .pop_data({entry_admin, entry_drive, entry_data}),
      .count(fifo_count)
  );

  // issue_space keeps the fifo from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = fifo_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pending = doorbell_request != '0 || busy != '0 || fifo_count != '0 || read_valid || issue_valid;
endmodule
