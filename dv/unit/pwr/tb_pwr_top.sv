module tb_pwr_top (
    input logic clk,
    input logic rst_n,

    input logic        flush_on_quiesce,
    input logic [15:0] hysteresis,
    input logic [ 9:0] unit_idle,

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

    output logic [9:0] unit_enable,
    output logic       stopped,
    output logic       atc_flush,
    input  logic       atc_flush_done
);
  vgd_pwr u_pwr (
      .clk(clk),
      .rst_n(rst_n),
      .flush_on_quiesce(flush_on_quiesce),
      .hysteresis(hysteresis),
      .unit_idle(unit_idle),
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
      .unit_enable(unit_enable),
      .stopped(stopped),
      .atc_flush(atc_flush),
      .atc_flush_done(atc_flush_done)
  );
endmodule
