module vgd_ats
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.ats       cfg,
    vgd_inv_if.ats       inv,
    vgd_stream_if.sink   page_req,
    vgd_stream_if.source page_rsp,
    vgd_stream_if.sink   record_page_req,
    vgd_stream_if.source record_page_rsp,
    vgd_stats_if.ats     stats,

    input  logic     ats_inv_valid,
    output logic     ats_inv_ready,
    input  ats_inv_t ats_inv,

    output logic                 ats_invcpl_valid,
    input  logic                 ats_invcpl_ready,
    output logic [INV_SLOTS-1:0] ats_invcpl_itags,

    output logic     ats_prq_valid,
    input  logic     ats_prq_ready,
    output ats_prq_t ats_prq,

    input  logic        ats_prgrsp_valid,
    output logic        ats_prgrsp_ready,
    input  ats_prgrsp_t ats_prgrsp,

    output logic idle
);
  logic unit_rst_n;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      /* verilator lint_off PINCONNECTEMPTY */
      .running()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic prg_timeout;
  logic prg_drop;
  logic inv_pending;
  logic prq_pending;

  vgd_ats_inv u_inv (
      .clk(clk),
      .rst_n(unit_rst_n),
      .inv(inv),
      .ats_inv_valid(ats_inv_valid),
      .ats_inv_ready(ats_inv_ready),
      .ats_inv(ats_inv),
      .ats_invcpl_valid(ats_invcpl_valid),
      .ats_invcpl_ready(ats_invcpl_ready),
      .ats_invcpl_itags(ats_invcpl_itags),
      .pending(inv_pending)
  );

  vgd_ats_prq u_prq (
      .clk(clk),
      .rst_n(unit_rst_n),
      .prg_credits(cfg.prg_credits),
      .prg_timeout(cfg.prg_timeout),
      .page_req(page_req),
      .page_rsp(page_rsp),
      .record_page_req(record_page_req),
      .record_page_rsp(record_page_rsp),
      .ats_prq_valid(ats_prq_valid),
      .ats_prq_ready(ats_prq_ready),
      .ats_prq(ats_prq),
      .ats_prgrsp_valid(ats_prgrsp_valid),
      .ats_prgrsp_ready(ats_prgrsp_ready),
      .ats_prgrsp(ats_prgrsp),
      .timeout_event(prg_timeout),
      .drop_event(prg_drop),
      .pending(prq_pending)
  );

  assign stats.prg_timeout = prg_timeout;
  assign stats.prg_drop = prg_drop;

  // power manager idle
  // page-request timers run only while a group is outstanding
  logic work_now;
  logic work_last;

  assign work_now = inv_pending || prq_pending || ats_inv_valid || inv.work_valid || inv.advance ||
      inv.work_done || ats_invcpl_valid || page_req.valid || page_rsp.valid || record_page_req.valid ||
      record_page_rsp.valid || ats_prq_valid || ats_prgrsp_valid || prg_timeout || prg_drop;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      work_last <= 1'b1;
      idle <= 1'b0;
    end else begin
      work_last <= work_now;
      idle <= !work_now && !work_last;
    end
  end
endmodule
