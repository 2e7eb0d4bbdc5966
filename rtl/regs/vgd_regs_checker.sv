module vgd_regs_checker
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   awvalid,
    input logic                   awready,
    input logic                   wvalid,
    input logic                   wready,
    input logic                   bvalid,
    input logic                   bready,
    input logic [            1:0] bresp,
    input logic                   arvalid,
    input logic                   arready,
    input logic                   rvalid,
    input logic                   rready,
    input logic [LITE_DATA_W-1:0] rdata,
    input logic [            1:0] rresp,

    input logic                        admin_sqe_valid,
    input logic                        admin_sqe_ready,
    input admin_sqe_t                  admin_sqe_data,
    input logic                        irq_ready,
    input logic                        admin_cqe_ready,
    input logic       [NUM_GROUPS-1:0] irq_group,
    input logic                        doorbell_valid,
    input logic                        head_write_valid,
    input logic                        halt_clear_valid,

    input logic [NUM_DRIVES-1:0] drive_enable,
    input logic [NUM_DRIVES-1:0] contained,
    input logic [NUM_DRIVES-1:0] mailbox_busy,
    input logic                  mailbox_submit,
    input logic [   DRIVE_W-1:0] mailbox_drive
);
  // the registered reset and the reset register ahead of it start from random values, so a single
  // low sample at power-up can be followed by a high one; nothing is checked before two low
  // samples in a row
  logic reset_low;
  logic reset_seen;
  initial begin
    reset_low  = 1'b0;
    reset_seen = 1'b0;
  end
  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  // rst_n is the unit's registered reset; a cycle is in reset from the first edge that samples it
  // low up to and including the cycle after it rises
  logic in_reset;
  initial in_reset = 1'b0;
  always @(posedge clk) in_reset <= !rst_n;

  logic [1:0] writes_accepted;
  logic reads_accepted;

  // responses hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bvalid && !bready |=> bvalid && $stable(bresp));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  a_admin_sqe_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    admin_sqe_valid && !admin_sqe_ready |=> admin_sqe_valid && $stable(
      admin_sqe_data
  ));

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bvalid |-> bresp == RESP_OKAY || bresp == RESP_SLVERR);

  // one write and one read at a time
  a_b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bvalid |-> writes_accepted == 2'b11);

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rvalid |-> reads_accepted);

  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset |-> !awready && !wready && !arready && !bvalid && !rvalid &&
      !admin_sqe_valid && !irq_ready && !admin_cqe_ready && irq_group == '0 && !doorbell_valid &&
      !head_write_valid && !halt_clear_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_accepted <= '0;
      reads_accepted  <= 1'b0;
    end else begin
      if (awvalid && awready) writes_accepted[0] <= 1'b1;
      if (wvalid && wready) writes_accepted[1] <= 1'b1;
      if (bvalid && bready) writes_accepted <= '0;
      if (arvalid && arready) reads_accepted <= 1'b1;
      if (rvalid && rready) reads_accepted <= 1'b0;
    end
  end

  a_no_second_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) writes_accepted[0] |-> !awready);

  a_no_second_ar :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reads_accepted |-> !arready);

  // a mailbox command of a disabled or contained drive ends in the next cycle
  for (genvar d = 0; d < NUM_DRIVES; d++) begin : g_abandon
    a_mailbox_abandon :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!drive_enable[d] || contained[d]) && !(mailbox_submit && mailbox_drive == DRIVE_W'(d)) |=>
      !mailbox_busy[d]);
  end
endmodule
