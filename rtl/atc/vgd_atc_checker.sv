module vgd_atc_checker
  import vgd_pkg::*;
#(
    parameter int unsigned COUNT_W = 16,
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                alloc_lost,
    input logic                fill_install,
    input logic [   WAY_W-1:0] fill_way,
    input logic [ATC_WAYS-1:0] fill_row_orphan,
    input logic [ATC_WAYS-1:0] fill_row_valid,
    input logic [ MISS_ID_W:0] free_count,
    input logic                pin_queue_overflow,
    input logic                pin_update_valid,
    input logic                pin_update_increment,
    input logic [   PIN_W-1:0] pin_update_old,

    input logic                               advance,
    input logic [   EPOCH_W-1:0]              epoch,
    input logic [NUM_EPOCHS-1:0]              epoch_idle,
    input logic [NUM_EPOCHS-1:0][COUNT_W-1:0] epoch_count,
    input logic [NUM_EPOCHS-1:0][COUNT_W-1:0] epoch_read_count,

    input logic                       ats_treq_valid,
    input logic                       ats_treq_ready,
    input ats_treq_t                  ats_treq,
    input logic                       work_valid,
    input logic                       work_ready,
    input inv_work_t                  work,
    input logic                       pre_req_ready,
    input logic                       record_req_ready,
    input logic                       walk_req_valid,
    input logic                       walk_req_ready,
    input xlate_req_t                 walk_req,
    input logic                       walk_rsp_valid,
    input xlate_rsp_t                 walk_rsp,
    input logic                       miss_ready,
    input logic                       fill_valid,
    input logic                       pre_rsp_valid,
    input logic                       record_rsp_valid,
    input logic                       lookup_hit,
    input logic                       lookup_valid,
    input logic      [NUM_DRIVES-1:0] utlb_conflict,

    input logic                          read_lookup_valid,
    input logic                          read_lookup_hit,
    input logic         [NUM_DRIVES-1:0] read_conflict,
    input logic                          read_miss_valid,
    input logic                          read_miss_ready,
    input read_miss_t                    read_miss,
    input logic                          read_answer_valid,
    input read_answer_t                  read_answer,

    input logic work_done,
    input logic tcpl_ready,
    input logic unpin_split_ready,
    input logic unpin_cpl_ready,
    input logic release_mem_ready,
    input logic release_up_ready,
    input logic release_record_ready,
    input logic release_read_mem_ready,
    input logic release_read_up_ready,
    input logic release_walk_mem_ready,
    input logic release_walk_up_ready,
    input logic flush_done
);

  // rst_n is the unit's registered reset; a cycle is in reset from the first edge that samples it
  // low up to and including the cycle after it rises. It and the register ahead of it start from
  // random values, so a single low sample at power-up can be followed by a high one, and the other
  // checks wait for two low samples in a row
  logic in_reset;
  logic reset_seen;
  initial begin
    in_reset   = 1'b0;
    reset_seen = 1'b0;
  end
  always @(posedge clk) begin
    in_reset <= !rst_n;
    if (!rst_n && in_reset) reset_seen <= 1'b1;
  end

  localparam logic [EPOCH_W-1:0] EPOCH_ONE = 1;

  // miss table
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !alloc_lost)
  else $error("miss dropped with the miss table full");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_count <= (MISS_ID_W + 1)'(MISS_ENTRIES))
  else $error("miss table free count out of range");

  miss_table_full_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_count == '0);

  // re-requests
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_install |-> !fill_row_orphan[fill_way])
  else $error("fill overwrote a way waiting for its re-request");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (fill_row_orphan & fill_row_valid) == '0)
  else $error("way waiting for its re-request reads valid");

  // pin counts
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pin_update_valid && !pin_update_increment |-> pin_update_old != '0)
  else $error("unpin of a slot with no pin");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pin_update_valid && pin_update_increment |-> pin_update_old != '1)
  else $error("pin count wraps");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !pin_queue_overflow)
  else $error("pin queue overflow");

  // epochs; an advance is asked for while the next epoch drains, and the epoch waits for it
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !epoch_idle[epoch+EPOCH_ONE] |=> epoch == $past(epoch))
  else $error("epoch advance into a busy epoch");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !advance |=> epoch == $past(epoch))
  else $error("epoch advance not asked for");

  for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_epoch
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) epoch_count[e] != '1)
    else $error("epoch counter wraps");

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) epoch_read_count[e] != '1)
    else $error("read epoch counter wraps");
  end

  // handshakes
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ats_treq_valid && !ats_treq_ready |=> ats_treq_valid && $stable(
      ats_treq
  ))
  else $error("translation request dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) work_valid && !work_ready |=> work_valid && $stable(
      work
  ))
  else $error("invalidation work dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_hit |-> lookup_valid)
  else $error("micro-TLB hit without a lookup");

  // micro-TLB answers
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_valid |-> utlb_conflict == '0)
  else $error("micro-TLB entry matched a lookup at a page it does not translate to");

  // write-path port
  localparam int unsigned READ_IDS = 2 ** RXLATE_ID_W;

  logic [READ_IDS-1:0] read_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_outstanding <= '0;
    end else begin
      if (read_answer_valid) read_outstanding[read_answer.id] <= 1'b0;
      if (read_miss_valid && read_miss_ready) read_outstanding[read_miss.id] <= 1'b1;
    end
  end

  if (WRITE_PATH) begin : g_read
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_lookup_hit |-> read_lookup_valid)
    else $error("write-path micro-TLB hit without a lookup");

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_lookup_valid |-> read_conflict == '0)
    else $error("write-path micro-TLB entry matched a lookup at a page it does not translate to");

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_answer_valid |-> read_outstanding[read_answer.id])
    else $error("write-path answer for an id without a miss");
  end else begin : g_no_read
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !read_lookup_hit && !read_miss_ready && !read_answer_valid)
    else $error("write-path output active in the read-only build");
  end

  // walker lookups, one per id
  localparam int unsigned WALK_IDS = 2 ** MISS_ID_W;

  logic [WALK_IDS-1:0] walk_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_outstanding <= '0;
    end else begin
      if (walk_rsp_valid) walk_outstanding[walk_rsp.id] <= 1'b0;
      if (walk_req_valid && walk_req_ready) walk_outstanding[walk_req.id] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) walk_rsp_valid |-> walk_outstanding[walk_rsp.id])
  else $error("walk answer for an id without a lookup");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      walk_rsp_valid |-> walk_rsp.result != XLATE_NOPIN)
  else $error("walk answer NOPIN");

  // valid and ready low in reset
  assert property (@(posedge clk) in_reset |-> !(ats_treq_valid || fill_valid || pre_rsp_valid ||
      record_rsp_valid || pre_req_ready || record_req_ready || miss_ready || work_ready || work_done ||
      tcpl_ready || unpin_split_ready || unpin_cpl_ready || release_mem_ready || release_up_ready ||
      release_record_ready || release_read_mem_ready || release_read_up_ready || read_miss_ready ||
      read_answer_valid || walk_req_ready || walk_rsp_valid || release_walk_mem_ready || release_walk_up_ready ||
      flush_done))
  else $error("valid or ready high in reset");

  // the completion port is closed in the first cycle after reset and open from the second
  logic [1:0] out_cycles;
  initial out_cycles = '0;
  always @(posedge clk) out_cycles <= in_reset ? 2'd0 : out_cycles == 2'd2 ? 2'd2 : out_cycles + 2'd1;

  assert property (@(posedge clk) reset_seen && !in_reset && out_cycles == 2'd0 |-> !tcpl_ready)
  else $error("ats_tcpl_ready high in the first cycle after reset");

  assert property (@(posedge clk) reset_seen && !in_reset && out_cycles != 2'd0 |-> tcpl_ready)
  else $error("ats_tcpl_ready low after the first cycle after reset");
endmodule
