module tb_pwr_top #(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic        flush_on_quiesce,
    input logic [15:0] hysteresis,
    input logic [11:0] unit_idle,
    input logic        up_port_idle,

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

    output logic [11:0] unit_enable,
    output logic       stopped,
    output logic       atc_flush,
    input  logic       atc_flush_done,

    input  logic [12:0] ready_in,
    output logic [12:0] ready_out
);
  // the read-only build has eleven units, the read-write build twelve
  localparam int unsigned UNITS = WRITE_PATH ? 12 : 11;

  if (!WRITE_PATH) begin : g_no_write_path
    assign unit_enable[11] = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_idle;
    assign unused_idle = unit_idle[11];
    /* verilator lint_on UNUSEDSIGNAL */
  end

  vgd_pwr #(
      .WRITE_PATH(WRITE_PATH)
  ) u_pwr (
      .clk(clk),
      .rst_n(rst_n),
      .flush_on_quiesce(flush_on_quiesce),
      .hysteresis(hysteresis),
      .unit_idle(unit_idle[UNITS-1:0]),
      .up_port_idle(up_port_idle),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_arvalid(s_axi_arvalid),
      .ats_inv_valid(ats_inv_valid),
      .ats_tcpl_valid(ats_tcpl_valid),
      .ats_prgrsp_valid(ats_prgrsp_valid),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .unit_enable(unit_enable[UNITS-1:0]),
      .stopped(stopped),
      .atc_flush(atc_flush),
      .atc_flush_done(atc_flush_done),
      .unit_s_axil_awready(ready_in[0]),
      .unit_s_axil_wready(ready_in[1]),
      .unit_s_axil_arready(ready_in[2]),
      .unit_s_axi_awready(ready_in[3]),
      .unit_s_axi_wready(ready_in[4]),
      .unit_s_axi_arready(ready_in[5]),
      .unit_ats_tcpl_ready(ready_in[6]),
      .unit_ats_inv_ready(ready_in[7]),
      .unit_ats_prgrsp_ready(ready_in[8]),
      .unit_m_mem_bready(ready_in[9]),
      .unit_m_mem_rready(ready_in[10]),
      .unit_m_up_bready(ready_in[11]),
      .unit_m_up_rready(ready_in[12]),
      .s_axil_awready(ready_out[0]),
      .s_axil_wready(ready_out[1]),
      .s_axil_arready(ready_out[2]),
      .s_axi_awready(ready_out[3]),
      .s_axi_wready(ready_out[4]),
      .s_axi_arready(ready_out[5]),
      .ats_tcpl_ready(ready_out[6]),
      .ats_inv_ready(ready_out[7]),
      .ats_prgrsp_ready(ready_out[8]),
      .m_mem_bready(ready_out[9]),
      .m_mem_rready(ready_out[10]),
      .m_up_bready(ready_out[11]),
      .m_up_rready(ready_out[12])
  );
endmodule
