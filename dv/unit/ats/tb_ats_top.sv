module tb_ats_top
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PRG_W:0] prg_credits,
    input logic [   31:0] prg_timeout,

    output logic                  work_valid,
    input  logic                  work_ready,
    output logic [           1:0] work_kind,
    output logic [     SET_W-1:0] work_set,
    output logic                  work_pasid_valid,
    output logic [   PASID_W-1:0] work_pasid,
    output logic [     VPN_W-1:0] work_vpn,
    output logic [           5:0] work_size_log2,
    input  logic                  work_done,
    output logic                  advance,
    input  logic [   EPOCH_W-1:0] epoch,
    input  logic [NUM_EPOCHS-1:0] epoch_idle,

    input  logic               ats_inv_valid,
    output logic               ats_inv_ready,
    input  logic [ ITAG_W-1:0] ats_inv_itag,
    input  logic               ats_inv_pasid_valid,
    input  logic [PASID_W-1:0] ats_inv_pasid,
    input  logic               ats_inv_global,
    input  logic [  VPN_W-1:0] ats_inv_vpn,
    input  logic [        5:0] ats_inv_size_log2,

    output logic                 ats_invcpl_valid,
    input  logic                 ats_invcpl_ready,
    output logic [INV_SLOTS-1:0] ats_invcpl_itags,

    input  logic                    page_req_valid,
    output logic                    page_req_ready,
    input  logic [PRQ_WAITER_W-1:0] page_req_waiter,
    input  logic [     PASID_W-1:0] page_req_pasid,
    input  logic [       VPN_W-1:0] page_req_vpn,
    input  logic                    page_req_write,
    output logic                    page_rsp_valid,
    input  logic                    page_rsp_ready,
    output logic [PRQ_WAITER_W-1:0] page_rsp_waiter,
    output logic                    page_rsp_success,

    input  logic                    record_page_req_valid,
    output logic                    record_page_req_ready,
    input  logic [PRQ_WAITER_W-1:0] record_page_req_waiter,
    input  logic [     PASID_W-1:0] record_page_req_pasid,
    input  logic [       VPN_W-1:0] record_page_req_vpn,
    input  logic                    record_page_req_write,
    output logic                    record_page_rsp_valid,
    input  logic                    record_page_rsp_ready,
    output logic [PRQ_WAITER_W-1:0] record_page_rsp_waiter,
    output logic                    record_page_rsp_success,

    output logic               ats_prq_valid,
    input  logic               ats_prq_ready,
    output logic [  PRG_W-1:0] ats_prq_prg_index,
    output logic [PASID_W-1:0] ats_prq_pasid,
    output logic [  VPN_W-1:0] ats_prq_vpn,
    output logic               ats_prq_read,
    output logic               ats_prq_write,
    output logic               ats_prq_last,

    input  logic               ats_prgrsp_valid,
    output logic               ats_prgrsp_ready,
    input  logic [  PRG_W-1:0] ats_prgrsp_prg_index,
    input  logic [PASID_W-1:0] ats_prgrsp_pasid,
    input  logic [        3:0] ats_prgrsp_code,

    output logic stat_prg_timeout,
    output logic stat_prg_drop
);
  vgd_cfg_if cfg ();
  vgd_inv_if inv ();
  vgd_stats_if stats ();
  vgd_stream_if #(.T(page_req_t)) page_req ();
  vgd_stream_if #(.T(page_rsp_t)) page_rsp ();
  vgd_stream_if #(.T(page_req_t)) record_page_req ();
  vgd_stream_if #(.T(page_rsp_t)) record_page_rsp ();
  ats_inv_t ats_inv;
  ats_prq_t ats_prq;
  ats_prgrsp_t ats_prgrsp;

  assign cfg.prg_credits = prg_credits;
  assign cfg.prg_timeout = prg_timeout;

  assign work_valid = inv.work_valid;
  assign work_kind = inv.work.kind;
  assign work_set = inv.work.set;
  assign work_pasid_valid = inv.work.pasid_valid;
  assign work_pasid = inv.work.pasid;
  assign work_vpn = inv.work.vpn;
  assign work_size_log2 = inv.work.size_log2;
  assign inv.work_ready = work_ready;
  assign inv.work_done = work_done;
  assign advance = inv.advance;
  assign inv.epoch = epoch;
  assign inv.epoch_idle = epoch_idle;

  assign ats_inv.itag = ats_inv_itag;
  assign ats_inv.pasid_valid = ats_inv_pasid_valid;
  assign ats_inv.pasid = ats_inv_pasid;
  assign ats_inv.global_inv = ats_inv_global;
  assign ats_inv.vpn = ats_inv_vpn;
  assign ats_inv.size_log2 = ats_inv_size_log2;

  assign page_req.valid = page_req_valid;
  assign page_req.data.waiter = page_req_waiter;
  assign page_req.data.pasid = page_req_pasid;
  assign page_req.data.vpn = page_req_vpn;
  assign page_req.data.write = page_req_write;
  assign page_req_ready = page_req.ready;
  assign page_rsp_valid = page_rsp.valid;
  assign page_rsp_waiter = page_rsp.data.waiter;
  assign page_rsp_success = page_rsp.data.success;
  assign page_rsp.ready = page_rsp_ready;

  assign record_page_req.valid = record_page_req_valid;
  assign record_page_req.data.waiter = record_page_req_waiter;
  assign record_page_req.data.pasid = record_page_req_pasid;
  assign record_page_req.data.vpn = record_page_req_vpn;
  assign record_page_req.data.write = record_page_req_write;
  assign record_page_req_ready = record_page_req.ready;
  assign record_page_rsp_valid = record_page_rsp.valid;
  assign record_page_rsp_waiter = record_page_rsp.data.waiter;
  assign record_page_rsp_success = record_page_rsp.data.success;
  assign record_page_rsp.ready = record_page_rsp_ready;

  assign ats_prq_prg_index = ats_prq.prg_index;
  assign ats_prq_pasid = ats_prq.pasid;
  assign ats_prq_vpn = ats_prq.vpn;
  assign ats_prq_read = ats_prq.read;
  assign ats_prq_write = ats_prq.write;
  assign ats_prq_last = ats_prq.last;
  assign ats_prgrsp.prg_index = ats_prgrsp_prg_index;
  assign ats_prgrsp.pasid = ats_prgrsp_pasid;
  assign ats_prgrsp.code = ats_prgrsp_code;

  assign stat_prg_timeout = stats.prg_timeout;
  assign stat_prg_drop = stats.prg_drop;

  vgd_ats u_ats (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .inv(inv),
      .page_req(page_req),
      .page_rsp(page_rsp),
      .record_page_req(record_page_req),
      .record_page_rsp(record_page_rsp),
      .stats(stats),
      .ats_inv_valid(ats_inv_valid),
      .ats_inv_ready(ats_inv_ready),
      .ats_inv(ats_inv),
      .ats_invcpl_valid(ats_invcpl_valid),
      .ats_invcpl_ready(ats_invcpl_ready),
      .ats_invcpl_itags(ats_invcpl_itags),
      .ats_prq_valid(ats_prq_valid),
      .ats_prq_ready(ats_prq_ready),
      .ats_prq(ats_prq),
      .ats_prgrsp_valid(ats_prgrsp_valid),
      .ats_prgrsp_ready(ats_prgrsp_ready),
      .ats_prgrsp(ats_prgrsp)
  );
endmodule
