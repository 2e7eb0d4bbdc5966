module vgd_pwr
  import vgd_pkg::*;
#(
    parameter int unsigned UNITS = 10,
    // rows are receivers and columns senders, unit 0 (regs) in the low bit
    parameter logic [UNITS-1:0][UNITS-1:0] FEEDS = {
      10'b0010000101,  // rcv
      10'b0011100010,  // port
      10'b1101001111,  // cpl
      10'b1110101101,  // inb
      10'b1111000101,  // sub
      10'b0000001101,  // ats
      10'b0011010101,  // atc
      10'b1010111011,  // split
      10'b1110000001,  // ring
      10'b1011010010  // regs
    }
) (
    input logic clk,
    input logic rst_n,

    input logic             flush_on_quiesce,
    input logic [     15:0] hysteresis,
    input logic [UNITS-1:0] unit_idle,

    input logic s_axil_awvalid,
    input logic s_axil_wvalid,
    input logic s_axil_arvalid,
    input logic s_axi_awvalid,
    input logic s_axi_wvalid,
    input logic s_axi_arvalid,
    input logic ats_inv_valid,
    input logic ats_tcpl_valid,
    input logic ats_prgrsp_valid,

    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,

    output logic [UNITS-1:0] unit_enable,
    output logic             stopped,
    output logic             atc_flush,
    input  logic             atc_flush_done
);
  // unit order
  localparam int unsigned UNIT_REGS = 0;
  localparam int unsigned UNIT_ATC = 3;
  localparam int unsigned UNIT_ATS = 4;
  localparam int unsigned UNIT_INB = 6;
  localparam int unsigned UNIT_RCV = 9;

  function automatic logic [UNITS-1:0] fed_by_regs();
    for (int unsigned unit = 0; unit < UNITS; unit++) fed_by_regs[unit] = FEEDS[unit][UNIT_REGS];
  endfunction

  // units each wake concerns
  localparam logic [UNITS-1:0] LITE_UNITS = fed_by_regs() | UNITS'(1) << UNIT_REGS;
  localparam logic [UNITS-1:0] INBOUND_UNITS = UNITS'(1) << UNIT_INB;
  localparam logic [UNITS-1:0] ATS_UNITS = UNITS'(1) << UNIT_ATC | UNITS'(1) << UNIT_ATS;

  if (UNITS <= UNIT_RCV) begin : g_units_check
    $error("vgd_pwr needs every unit of the unit order");
  end

  logic             wake_lite;
  logic             wake_inbound;
  logic             wake_ats;
  logic             any_wake;
  logic [UNITS-1:0] woken;
  logic [UNITS-1:0] quiet;
  logic [UNITS-1:0] expired;
  logic             flushing;

  // wake inputs
  assign wake_lite = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid;
  assign wake_inbound = s_axi_awvalid || s_axi_wvalid || s_axi_arvalid;
  assign wake_ats = ats_inv_valid || ats_tcpl_valid || ats_prgrsp_valid;
  assign any_wake = wake_lite || wake_inbound || wake_ats;
  assign woken = (wake_lite ? LITE_UNITS : '0) | (wake_inbound ? INBOUND_UNITS : '0) |
      (wake_ats ? ATS_UNITS : '0);

  assign qactive = any_wake || !(&unit_idle);

  // hysteresis per unit
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    assign quiet[unit] = unit_idle[unit] && (unit_idle & FEEDS[unit]) == FEEDS[unit] && !woken[unit];

    vgd_pwr_hold u_hold (
        .clk(clk),
        .rst_n(rst_n),
        .quiet(quiet[unit]),
        .restart(stopped),
        .hysteresis(hysteresis),
        .expired(expired[unit])
    );
  end

  // q-channel
  vgd_pwr_qchan u_qchan (
      .clk(clk),
      .rst_n(rst_n),
      .flush_on_quiesce(flush_on_quiesce),
      .all_idle(&unit_idle),
      .any_wake(any_wake),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .stopped(stopped),
      .flushing(flushing),
      .atc_flush(atc_flush),
      .atc_flush_done(atc_flush_done)
  );

  // gate enables
  // reset opens every gate without waiting for a clock edge, because the gated units reset
  // synchronously and the flops here are unknown until the first edge
  always_comb begin
    unit_enable = ~expired;
    if (flushing) unit_enable[UNIT_ATC] = 1'b1;
    if (stopped) unit_enable = '0;
    if (!rst_n) unit_enable = '1;
  end
endmodule
