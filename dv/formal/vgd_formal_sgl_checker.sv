module vgd_formal_sgl_checker
  import vgd_pkg::*;
  import vgd_sgl_pkg::*;
#(
    localparam int unsigned IDS = SGL_SLOTS * HALVES,
    localparam int unsigned COUNT_W = 2,
    localparam int unsigned BEAT_W = 4,
    localparam int unsigned POSITION_W = BEAT_W + DESC_INDEX_W,
    localparam int unsigned LIST_TAG_W = POSITION_W + 1,
    localparam int unsigned SUM_W = REQ_BYTES_W + 1,
    localparam int unsigned HELD_W = $clog2(SGL_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                          start_valid,
    input sgl_start_t                    start,
    input logic                          segment_valid,
    input sgl_segment_t                  segment,
    input logic                          take_valid,
    input logic         [SGL_SLOT_W-1:0] take_slot,
    input logic                          resume_valid,
    input logic         [SGL_SLOT_W-1:0] resume_slot,
    input logic                          finish_valid,
    input logic         [SGL_SLOT_W-1:0] finish_slot,
    input logic                          elem_valid,
    input sgl_elem_t                     elem,
    input logic         [ SGL_SLOTS-1:0] slot_free,
    input logic         [NUM_DRIVES-1:0] drive_full,
    input logic         [ SGL_SLOTS-1:0] elem_ready,
    input logic                          xlate_rsp_valid,
    input xlate_rsp_t                    xlate_rsp,
    input logic                          mem_r_valid,
    input logic         [CLIENT_ID_W-1:0] mem_r_id,
    input logic                          up_r_valid,
    input logic         [CLIENT_ID_W-1:0] up_r_id,

    input logic [ SGL_SLOTS-1:0]                  live,
    input logic [ SGL_SLOTS-1:0][REQ_BYTES_W-1:0] walk_length,
    input logic [ SGL_SLOTS-1:0]                  walk_generation,
    input logic [ SGL_SLOTS-1:0]                  segment_owed,
    input logic [ SGL_SLOTS-1:0]                  resume_owed,
    input logic [ SGL_SLOTS-1:0][    COUNT_W-1:0] lookups,
    input logic [       IDS-1:0][    COUNT_W-1:0] mem_reads,
    input logic [       IDS-1:0][    COUNT_W-1:0] up_reads,
    input logic                                   shown,
    input logic [NUM_DRIVES-1:0][     HELD_W-1:0] held,
    input logic                                   took,
    input logic [SGL_SLOT_W-1:0]                  took_slot,
    input logic                                   took_live,
    input logic [ SGL_SLOTS-1:0]                  ended,
    input logic [ SGL_SLOTS-1:0][      SUM_W-1:0] total,
    input logic [ SGL_SLOTS-1:0]                  data_seen,
    input logic [ SGL_SLOTS-1:0][ POSITION_W-1:0] data_position,
    input logic [ SGL_SLOTS-1:0]                  order_seen,
    input logic [ SGL_SLOTS-1:0][ POSITION_W-1:0] order_position
);
  logic [SGL_SLOTS-1:0] free_clean;
  logic [SGL_SLOTS-1:0] ready_live;
  logic [SGL_SLOTS-1:0] ready_open;
  logic [NUM_DRIVES-1:0] drive_kept;
  logic elem_block;
  logic [LIST_TAG_W-1:0] elem_tag;
  logic [POSITION_W-1:0] elem_position;
  logic [SUM_W-1:0] elem_total;

  always_comb begin
    for (int s = 0; s < SGL_SLOTS; s++) begin
      free_clean[s] = !live[s] && lookups[s] == '0;
      for (int h = 0; h < HALVES; h++) begin
        free_clean[s] = free_clean[s] && mem_reads[s*HALVES+h] == '0 && up_reads[s*HALVES+h] == '0;
      end
      free_clean[s] = free_clean[s] || !slot_free[s] || !shown;
      ready_live[s] = !elem_ready[s] || live[s];
      ready_open[s] = !elem_ready[s] || !ended[s];
    end
    for (int d = 0; d < NUM_DRIVES; d++) begin
      drive_kept[d] = !shown || (held[d] <= HELD_W'(SGL_DRIVE_SLOTS)
          && drive_full[d] == (held[d] == HELD_W'(SGL_DRIVE_SLOTS)));
    end
  end

  assign elem_block = elem.kind == SGL_ELEM_DATA || elem.kind == SGL_ELEM_BUCKET;
  assign elem_tag = {elem.addr[40+:LIST_TAG_W-DESC_INDEX_W], elem.addr[32+:DESC_INDEX_W]};
  assign elem_position = elem_tag[POSITION_W-1:0];
  assign elem_total = total[elem.slot] + SUM_W'(elem.length);

  // the splitter keeps to the walker interface, and answers come only to what was asked
  env_sgl_start :
  assume property (@(posedge clk) disable iff (!rst_n) start_valid
      |-> slot_free[start.slot] && !drive_full[start.drive] && start.length != '0
      && (start.length[14:0] & 15'((16'd1 << start.lba_shift) - 16'd1)) == '0);

  env_sgl_segment :
  assume property (@(posedge clk) disable iff (!rst_n) segment_valid |-> segment_owed[segment.slot]
      && segment.va[3:0] == '0 && segment.bytes[3:0] == '0 && segment.bytes != '0
      && {1'b0, segment.va[11:0]} + segment.bytes <= 13'd4096);

  env_sgl_take :
  assume property (@(posedge clk) disable iff (!rst_n) take_valid |-> elem_ready[take_slot]);

  env_sgl_resume :
  assume property (@(posedge clk) disable iff (!rst_n) resume_valid |-> resume_owed[resume_slot]);

  env_sgl_finish :
  assume property (@(posedge clk) disable iff (!rst_n) finish_valid |-> live[finish_slot]);

  env_sgl_answer :
  assume property (@(posedge clk) disable iff (!rst_n) xlate_rsp_valid
      |-> 32'(xlate_rsp.id) < SGL_SLOTS && lookups[SGL_SLOT_W'(xlate_rsp.id)] != '0);

  env_sgl_return :
  assume property (@(posedge clk) disable iff (!rst_n) (!mem_r_valid || mem_reads[mem_r_id] != '0)
      && (!up_r_valid || up_reads[up_r_id] != '0));

  // sgl_ownership
  sgl_ownership_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_clean == '1);

  sgl_ownership_live :
  assert property (@(posedge clk) disable iff (!rst_n) ready_live == '1 && (!elem_valid || took_live));

  sgl_ownership_drive :
  assert property (@(posedge clk) disable iff (!rst_n) drive_kept == '1);

  // sgl_order
  sgl_order_once :
  assert property (@(posedge clk) disable iff (!rst_n) elem_valid == took
      && (!elem_valid || elem.slot == took_slot));

  sgl_order_end :
  assert property (@(posedge clk) disable iff (!rst_n) ready_open == '1
      && (!elem_valid || (!ended[elem.slot] && elem.kind <= SGL_ELEM_ERROR)));

  sgl_order_data :
  assert property (@(posedge clk) disable iff (!rst_n) elem_valid && elem.kind == SGL_ELEM_DATA
      |-> elem_tag[LIST_TAG_W-1] == walk_generation[elem.slot]
      && (!data_seen[elem.slot] || elem_position > data_position[elem.slot]));

  sgl_order_segment :
  assert property (@(posedge clk) disable iff (!rst_n) elem_valid && elem.kind == SGL_ELEM_SEGMENT
      |-> elem_tag[LIST_TAG_W-1] == walk_generation[elem.slot]
      && (!order_seen[elem.slot] || elem_position > order_position[elem.slot]));

  // sgl_length
  sgl_length_sum :
  assert property (@(posedge clk) disable iff (!rst_n) elem_valid && elem_block
      |-> elem.length != '0 && elem_total <= SUM_W'(walk_length[elem.slot])
      && elem.last == (elem_total == SUM_W'(walk_length[elem.slot])));
endmodule
