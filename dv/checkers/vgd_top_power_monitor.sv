module vgd_top_power_monitor #(
    parameter int unsigned GATES = 10
) (
    input logic clk,
    input logic rst_n,

    // bit order regs, ring, split, atc, ats, sub, inb, cpl, port, rcv
    input logic [GATES-1:0] unit_enable,
    input logic [GATES-1:0] gate_enable,

    // SGL walker gate, in both builds
    input logic walker_gate_enable,

    // write path gate, low in the read-only build
    input logic write_gate_enable,

    input logic qreqn,
    input logic qacceptn,
    input logic qdeny,
    input logic qactive,

    // input valids
    input logic s_axil_awvalid,
    input logic [vgd_pkg::LITE_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_arvalid,
    input logic s_axi_awvalid,
    input logic s_axi_wvalid,
    input logic s_axi_arvalid,
    input logic ats_inv_valid,
    input logic ats_tcpl_valid,
    input logic ats_prgrsp_valid,

    // response valids of the masters
    input logic m_mem_bvalid,
    input logic m_mem_rvalid,
    input logic m_up_bvalid,
    input logic m_up_rvalid,

    // ready outputs
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axi_awready,
    input logic s_axi_wready,
    input logic s_axi_arready,
    input logic ats_tcpl_ready,
    input logic ats_inv_ready,
    input logic ats_prgrsp_ready,
    input logic m_mem_bready,
    input logic m_mem_rready,
    input logic m_up_bready,
    input logic m_up_rready
);

  // read by the top-level tests
  logic [GATES-1:0] gates_open  /*verilator public_flat_rd*/;
  logic [GATES-1:0] units_enabled  /*verilator public_flat_rd*/;

  logic walker_gate_open  /*verilator public_flat_rd*/;
  logic write_gate_open  /*verilator public_flat_rd*/;

  assign gates_open = gate_enable;
  assign walker_gate_open = walker_gate_enable;
  assign write_gate_open = write_gate_enable;
  assign units_enabled = unit_enable;

  logic input_valid;
  logic ready_out;

  assign input_valid = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || s_axi_awvalid ||
      s_axi_wvalid || s_axi_arvalid || ats_inv_valid || ats_tcpl_valid || ats_prgrsp_valid;
  assign ready_out = s_axil_awready || s_axil_wready || s_axil_arready || s_axi_awready ||
      s_axi_wready || s_axi_arready || ats_tcpl_ready || ats_inv_ready || ats_prgrsp_ready ||
      m_mem_bready || m_mem_rready || m_up_bready || m_up_rready;

  // every gate is opened at R2, so the gated clocks run from R3 until reset ends at D2
  localparam int unsigned OPEN_FROM_EDGE = 2;
  localparam int unsigned RELEASE_EDGES = 3;

  int unsigned low_edges;
  int unsigned high_edges;

  initial begin
    low_edges  = 0;
    high_edges = RELEASE_EDGES;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (high_edges != 0) low_edges <= 1;
      else if (low_edges < 1024) low_edges <= low_edges + 1;
      high_edges <= 0;
    end else if (high_edges < RELEASE_EDGES) begin
      high_edges <= high_edges + 1;
    end
  end

  clocks_run_in_reset_a :
  assert property (@(posedge clk) low_edges > OPEN_FROM_EDGE && high_edges < RELEASE_EDGES |->
      &gate_enable && walker_gate_enable)
  else $error("clock gate closed in reset: enables %b, walker %b", gate_enable, walker_gate_enable);

  // q-channel outputs
  accept_deny_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(!qacceptn && qdeny))
  else $error("qacceptn low and qdeny high together");

  accept_on_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn) |-> $past(!qreqn))
  else $error("qacceptn fell without qreqn low in the cycle before");

  deny_on_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(!qreqn))
  else $error("qdeny rose without qreqn low in the cycle before");

  stopped_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) !qacceptn && !qreqn |=> !qacceptn)
  else $error("qacceptn rose while qreqn was low");

  exit_next_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) !qacceptn && qreqn |=> qacceptn)
  else $error("qacceptn did not rise in the cycle after qreqn rose");

  deny_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) qdeny && !qreqn |=> qdeny)
  else $error("qdeny fell while qreqn was low");

  deny_release_a :
  assert property (@(posedge clk) disable iff (!rst_n) qdeny && qreqn |=> !qdeny)
  else $error("qdeny did not fall in the cycle after qreqn rose");

  // stopped: no transfer, every unit clock off
  stopped_ready_low_a :
  assert property (@(posedge clk) disable iff (!rst_n) !qacceptn |-> !ready_out)
  else $error("ready output high while qacceptn is low");

  stopped_clocks_off_a :
  assert property (@(posedge clk) disable iff (!rst_n) !qacceptn && !qreqn |-> gate_enable == '0 && !walker_gate_enable)
  else $error("clock gate open while stopped: enables %b, walker %b", gate_enable, walker_gate_enable);

  qactive_on_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) input_valid |=> qactive)
  else $error("qactive low in the cycle after an input valid");

  // no input transfer while the unit behind the port is gated
  localparam int unsigned GATE_REGS = 0;
  localparam int unsigned GATE_ATC = 3;
  localparam int unsigned GATE_ATS = 4;
  localparam int unsigned GATE_INB = 6;
  localparam int unsigned GATE_PORT = 8;

  lite_aw_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && s_axil_awready |-> gate_enable[GATE_REGS])
  else $error("s_axil AW taken with the register clock gated");

  lite_w_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && s_axil_wready |-> gate_enable[GATE_REGS])
  else $error("s_axil W taken with the register clock gated");

  lite_ar_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && s_axil_arready |-> gate_enable[GATE_REGS])
  else $error("s_axil AR taken with the register clock gated");

  inbound_aw_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid && s_axi_awready |-> gate_enable[GATE_INB])
  else $error("s_axi AW taken with the inbound clock gated");

  inbound_w_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && s_axi_wready |-> gate_enable[GATE_INB])
  else $error("s_axi W taken with the inbound clock gated");

  inbound_ar_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && s_axi_arready |-> gate_enable[GATE_INB])
  else $error("s_axi AR taken with the inbound clock gated");

  tcpl_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) ats_tcpl_valid && ats_tcpl_ready |-> gate_enable[GATE_ATC])
  else $error("translation completion taken with the ATC clock gated");

  inv_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) ats_inv_valid && ats_inv_ready |-> gate_enable[GATE_ATS])
  else $error("invalidation taken with the ATS clock gated");

  prgrsp_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) ats_prgrsp_valid && ats_prgrsp_ready |-> gate_enable[GATE_ATS])
  else $error("page response taken with the ATS clock gated");

  mem_b_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_bvalid && m_mem_bready |-> gate_enable[GATE_PORT])
  else $error("m_mem B taken with the port clock gated");

  mem_r_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_rvalid && m_mem_rready |-> gate_enable[GATE_PORT])
  else $error("m_mem R taken with the port clock gated");

  up_b_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_up_bvalid && m_up_bready |-> gate_enable[GATE_PORT])
  else $error("m_up B taken with the port clock gated");

  up_r_gated_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_up_rvalid && m_up_rready |-> gate_enable[GATE_PORT])
  else $error("m_up R taken with the port clock gated");

  // a valid opens every clock from the next cycle, unless the bridge is stopped
  wake_opens_gates_a :
  assert property (@(posedge clk) disable iff (!rst_n) input_valid |=> !qacceptn || (&gate_enable && walker_gate_enable))
  else $error("clock gate closed in the cycle after an input valid: enables %b, walker %b", gate_enable,
              walker_gate_enable);

  // the testbench as controller: qreqn rises only after an accept or a deny
  controller_rule_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qreqn) |-> $past(!qacceptn || qdeny))
  else $error("testbench raised qreqn before qacceptn fell or qdeny rose");

  stopped_c :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn));

  denied_c :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qdeny));

  wake_while_stopped_c :
  cover property (@(posedge clk) disable iff (!rst_n) !qacceptn && input_valid);

  // wakes, each from one port alone while the clock of the unit behind it is closed
  logic lite_valid;
  logic inbound_valid;
  logic [4:0] port_valid;

  assign lite_valid = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid;
  assign inbound_valid = s_axi_awvalid || s_axi_wvalid || s_axi_arvalid;
  assign port_valid = {lite_valid, inbound_valid, ats_inv_valid, ats_tcpl_valid, ats_prgrsp_valid};

  wake_lite_c :
  cover property (@(posedge clk) disable iff (!rst_n) qacceptn && !gate_enable[GATE_REGS] && port_valid == 5'b10000);

  wake_inbound_c :
  cover property (@(posedge clk) disable iff (!rst_n) qacceptn && !gate_enable[GATE_INB] && port_valid == 5'b01000);

  wake_inv_c :
  cover property (@(posedge clk) disable iff (!rst_n) qacceptn && !gate_enable[GATE_ATS] && port_valid == 5'b00100);

  wake_tcpl_c :
  cover property (@(posedge clk) disable iff (!rst_n) qacceptn && !gate_enable[GATE_ATC] && port_valid == 5'b00010);

  wake_prgrsp_c :
  cover property (@(posedge clk) disable iff (!rst_n) qacceptn && !gate_enable[GATE_ATS] && port_valid == 5'b00001);

  // quiesce requests racing a doorbell or an invalidation, in each order and in the same cycle
  logic doorbell_valid;

  assign doorbell_valid = s_axil_awvalid && s_axil_awaddr >= vgd_pkg::DOORBELL_BASE
      && s_axil_awaddr < vgd_pkg::DOORBELL_BASE + 16'(4 * vgd_pkg::NUM_RINGS);

  doorbell_then_quiesce_c :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(qreqn) && $past(doorbell_valid));

  doorbell_with_quiesce_c :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(qreqn) && $rose(doorbell_valid));

  quiesce_then_doorbell_c :
  cover property (@(posedge clk) disable iff (!rst_n) $past(!qreqn) && !qreqn && $rose(doorbell_valid));

  inv_then_quiesce_c :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(qreqn) && $past(ats_inv_valid));

  inv_with_quiesce_c :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(qreqn) && $rose(ats_inv_valid));

  quiesce_then_inv_c :
  cover property (@(posedge clk) disable iff (!rst_n) $past(!qreqn) && !qreqn && $rose(ats_inv_valid));

endmodule
