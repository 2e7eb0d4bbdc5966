module vgd_pwr
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0,
    parameter int unsigned UNITS = WRITE_PATH ? 12 : 11,
    // rows are receivers and columns senders, unit 0 (regs) in the low bit; the write path,
    // unit 11, exists in the read-write build only
    parameter logic [UNITS-1:0][UNITS-1:0] FEEDS = WRITE_PATH ? (UNITS * UNITS)'({
      12'b000101001101,  // wrp
      12'b000100001101,  // sgl
      12'b000010000101,  // rcv
      12'b110011100010,  // port
      12'b001101011111,  // cpl
      12'b101110101101,  // inb
      12'b001111000101,  // sub
      12'b000010001101,  // ats
      12'b110011010101,  // atc
      12'b011010111011,  // split
      12'b001110000001,  // ring
      12'b001011010010  // regs
    }) : (UNITS * UNITS)'({
      11'b00100001101,  // sgl
      11'b00010000101,  // rcv
      11'b10011100010,  // port
      11'b01101011111,  // cpl
      11'b01110101101,  // inb
      11'b01111000101,  // sub
      11'b00010001101,  // ats
      11'b10011010101,  // atc
      11'b11010111011,  // split
      11'b01110000001,  // ring
      11'b01011010010  // regs
    })
) (
    input logic clk,
    input logic rst_n,

    input logic             flush_on_quiesce,
    input logic [     15:0] hysteresis,
    input logic [UNITS-1:0] unit_idle,
    input logic             up_port_idle,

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
    input  logic             atc_flush_done,

    input  logic unit_s_axil_awready,
    input  logic unit_s_axil_wready,
    input  logic unit_s_axil_arready,
    input  logic unit_s_axi_awready,
    input  logic unit_s_axi_wready,
    input  logic unit_s_axi_arready,
    input  logic unit_ats_tcpl_ready,
    input  logic unit_ats_inv_ready,
    input  logic unit_ats_prgrsp_ready,
    input  logic unit_m_mem_bready,
    input  logic unit_m_mem_rready,
    input  logic unit_m_up_bready,
    input  logic unit_m_up_rready,
    output logic s_axil_awready,
    output logic s_axil_wready,
    output logic s_axil_arready,
    output logic s_axi_awready,
    output logic s_axi_wready,
    output logic s_axi_arready,
    output logic ats_tcpl_ready,
    output logic ats_inv_ready,
    output logic ats_prgrsp_ready,
    output logic m_mem_bready,
    output logic m_mem_rready,
    output logic m_up_bready,
    output logic m_up_rready
);
  logic unit_rst_n;
  logic running;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      .running(running)
  );

  // unit order
  localparam int unsigned UNIT_REGS = 0;
  localparam int unsigned UNIT_ATC = 3;
  localparam int unsigned UNIT_ATS = 4;
  localparam int unsigned UNIT_INB = 6;
  localparam int unsigned UNIT_PORT = 8;
  localparam int unsigned UNIT_SGL = 10;

  if (UNITS <= UNIT_SGL) begin : g_units_check
    $error("vgd_pwr needs every unit of the unit order");
  end

  logic [UNITS-1:0] idle;
  logic             any_wake;
  logic [UNITS-1:0] woken;
  logic [UNITS-1:0] relaying;
  logic [UNITS-1:0] quiet;
  logic [UNITS-1:0] expired;
  logic [UNITS-1:0] enable_next;
  logic             stop_next;
  logic             flush_next;

  // both master ports share one gate
  always_comb begin
    idle = unit_idle;
    idle[UNIT_PORT] = unit_idle[UNIT_PORT] && up_port_idle;
  end

  // any port valid opens every gate from the next edge
  assign any_wake = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || s_axi_awvalid ||
      s_axi_wvalid || s_axi_arvalid || ats_inv_valid || ats_tcpl_valid || ats_prgrsp_valid;
  assign woken = any_wake ? '1 : '0;

  // hysteresis per unit
  // a clocked sender with a busy sender of its own keeps its receivers awake, because it can take
  // a transfer and pass it on before a registered enable follows
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    assign relaying[unit] = unit_enable[unit] && (idle & FEEDS[unit]) != FEEDS[unit];
    assign quiet[unit] = idle[unit] && (idle & FEEDS[unit]) == FEEDS[unit] &&
        (relaying & FEEDS[unit]) == '0 && !woken[unit];

    vgd_pwr_hold u_hold (
        .clk(clk),
        .rst_n(unit_rst_n),
        .quiet(quiet[unit]),
        .restart(stopped),
        .hysteresis(hysteresis),
        .expired(expired[unit])
    );
  end

  // q-channel
  vgd_pwr_qchan u_qchan (
      .clk(clk),
      .rst_n(unit_rst_n),
      .flush_on_quiesce(flush_on_quiesce),
      .all_idle(&idle),
      .any_wake(any_wake),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .stopped(stopped),
      .stop_next(stop_next),
      .flush_next(flush_next),
      .atc_flush(atc_flush),
      .atc_flush_done(atc_flush_done)
  );

  // gate enables and qactive
  always_comb begin
    enable_next = ~expired;
    if (flush_next) enable_next[UNIT_ATC] = 1'b1;
    if (stop_next) enable_next = '0;
  end

  // reset opens every gate from its first edge, so the gated units see the later edges of
  // their synchronous reset
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      unit_enable <= '1;
      qactive     <= 1'b1;
    end else begin
      unit_enable <= enable_next;
      qactive     <= any_wake || !(&idle);
    end
  end

  // input readies, low while the unit behind the port is gated, and until the first cycle
  // after reset, because the gates are open in reset
  assign s_axil_awready = unit_s_axil_awready && unit_enable[UNIT_REGS] && running;
  assign s_axil_wready = unit_s_axil_wready && unit_enable[UNIT_REGS] && running;
  assign s_axil_arready = unit_s_axil_arready && unit_enable[UNIT_REGS] && running;
  assign s_axi_awready = unit_s_axi_awready && unit_enable[UNIT_INB] && running;
  assign s_axi_wready = unit_s_axi_wready && unit_enable[UNIT_INB] && running;
  assign s_axi_arready = unit_s_axi_arready && unit_enable[UNIT_INB] && running;
  assign ats_tcpl_ready = unit_ats_tcpl_ready && unit_enable[UNIT_ATC] && running;
  assign ats_inv_ready = unit_ats_inv_ready && unit_enable[UNIT_ATS] && running;
  assign ats_prgrsp_ready = unit_ats_prgrsp_ready && unit_enable[UNIT_ATS] && running;
  assign m_mem_bready = unit_m_mem_bready && unit_enable[UNIT_PORT] && running;
  assign m_mem_rready = unit_m_mem_rready && unit_enable[UNIT_PORT] && running;
  assign m_up_bready = unit_m_up_bready && unit_enable[UNIT_PORT] && running;
  assign m_up_rready = unit_m_up_rready && unit_enable[UNIT_PORT] && running;
endmodule
