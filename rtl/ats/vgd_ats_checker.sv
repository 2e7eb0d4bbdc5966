module vgd_ats_checker
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            work_valid,
    input logic            work_ready,
    input inv_work_t       work,
    input logic            work_done,
    input logic            advance,
    input logic      [3:0] owner_count,

    input logic                 ats_inv_valid,
    input logic                 ats_inv_ready,
    input logic [   ITAG_W-1:0] ats_inv_itag,
    input logic [INV_SLOTS-1:0] busy,
    input logic [INV_SLOTS-1:0] open_batch,
    input logic                 ats_invcpl_valid,
    input logic                 ats_invcpl_ready,
    input logic [INV_SLOTS-1:0] ats_invcpl_itags,

    input logic                              page_req_valid,
    input logic                              page_req_ready,
    input logic                              page_rsp_valid,
    input logic                              page_rsp_ready,
    input page_rsp_t                         page_rsp,
    input logic                              record_page_req_valid,
    input logic                              record_page_req_ready,
    input logic                              record_page_rsp_valid,
    input logic                              record_page_rsp_ready,
    input page_rsp_t                         record_page_rsp,
    input logic      [        PRG_SLOTS-1:0] from_record,
    input logic      [$clog2(PRG_SLOTS)-1:0] rsp_index,
    input logic      [$clog2(PRG_SLOTS)-1:0] record_rsp_index,
    input logic      [              PRG_W:0] prg_credits,
    input logic      [                  5:0] used,
    input logic      [                  5:0] credit_limit,
    input logic                              ats_prq_valid,
    input logic                              ats_prq_ready,
    input ats_prq_t                          ats_prq,
    input logic                              ats_prgrsp_ready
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

  // rst_n is the unit's registered reset, so a count above zero marks every cycle of reset up to
  // and including the cycle after it rises
  int unsigned reset_edges;
  initial reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  // handshakes hold
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) work_valid && !work_ready |=> work_valid && $stable(
      work
  ))
  else $error("invalidation work dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ats_invcpl_valid && !ats_invcpl_ready |=> ats_invcpl_valid && $stable(
      ats_invcpl_itags
  ))
  else $error("ats_invcpl dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ats_prq_valid && !ats_prq_ready |=> ats_prq_valid && $stable(
      ats_prq
  ))
  else $error("ats_prq dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) page_rsp_valid && !page_rsp_ready |=> page_rsp_valid && $stable(
      page_rsp
  ))
  else $error("page_rsp dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      record_page_rsp_valid && !record_page_rsp_ready |=> record_page_rsp_valid && $stable(
      record_page_rsp
  ))
  else $error("record_page_rsp dropped or changed before it was taken");

  // two page-request sources, one taken per cycle and neither passed over twice
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(page_req_ready && record_page_req_ready))
  else $error("both page-request sources ready in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      page_req_valid && page_req_ready && record_page_req_valid |=> !(page_req_valid && page_req_ready))
  else $error("a waiting record page request passed over twice");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      record_page_req_valid && record_page_req_ready && page_req_valid |=> !(record_page_req_valid && record_page_req_ready))
  else $error("a waiting splitter page request passed over twice");

  // each answer leaves on the channel of its group's source
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) page_rsp_valid |-> !from_record[rsp_index])
  else $error("answer of a record group on page_rsp");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      record_page_rsp_valid |-> from_record[record_rsp_index])
  else $error("answer of a splitter group on record_page_rsp");

  // itags
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ats_inv_valid && ats_inv_ready |-> !busy[ats_inv_itag])
  else $error("invalidation accepted for an itag still outstanding");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ats_invcpl_valid |-> ats_invcpl_itags != '0)
  else $error("empty invalidation completion");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ats_invcpl_valid |-> (ats_invcpl_itags & ~busy) == '0)
  else $error("completion of an itag that is not outstanding");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (open_batch & ~busy) == '0)
  else $error("applied slot without an outstanding itag");

  // epochs
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) advance |-> open_batch != '0)
  else $error("advance without applied work");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) work_done |-> owner_count != '0)
  else $error("work_done with no work item in the ATC");

  // page-request credits
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) used <= 6'(PRG_SLOTS))
  else $error("page-request groups above the slot count");

  // the limit follows PRG_CREDITS one cycle late
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && ((page_req_valid && page_req_ready) || (record_page_req_valid && record_page_req_ready)) && ($past(
      prg_credits
  ) != '0) |-> (PRG_W + 1)'(used) < $past(
      prg_credits
  ))
  else $error("page request accepted beyond PRG_CREDITS");

  // after reset
  assert property (@(posedge clk) reset_edges >= 1 |-> !work_valid && !advance && !ats_invcpl_valid && !ats_prq_valid)
  else $error("valid output high after a reset cycle");

  assert property (@(posedge clk) reset_edges >= 1 |-> !ats_inv_ready && !ats_prgrsp_ready && !page_req_ready && !page_rsp_valid)
  else $error("ready or valid output high after a reset cycle");

  assert property (@(posedge clk) reset_edges >= 1 |-> !record_page_req_ready && !record_page_rsp_valid)
  else $error("record page-request ready or answer valid high after a reset cycle");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(rst_n) |-> ats_inv_ready && ats_prgrsp_ready)
  else $error("ats_inv_ready or ats_prgrsp_ready low after the first cycle out of reset");

  // limits
  inv_all_slots_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy == '1);

  record_page_req_contended_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) page_req_valid && record_page_req_valid);

  prg_credits_used_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) page_req_valid && !page_req_ready && used >= credit_limit);
endmodule
