module vgd_formal_sgl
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

    input logic [63:12] hbm_base,
    input logic [63:12] hbm_limit,

    // splitter pulses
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

    output logic                  elem_valid,
    output sgl_elem_t             elem,
    output logic [ SGL_SLOTS-1:0] slot_free,
    output logic [NUM_DRIVES-1:0] drive_full,
    output logic [ SGL_SLOTS-1:0] elem_ready,

    // lookups
    output logic       xlate_req_valid,
    input  logic       xlate_req_ready,
    output xlate_req_t xlate_req,
    input  logic       xlate_rsp_valid,
    input  xlate_rsp_t xlate_rsp,

    // reads; a descriptor is a kind, a length and the low address bits, the rest is zero
    // except the tag, which names the walk, the beat and the descriptor
    output logic                                mem_ar_valid,
    input  logic                                mem_ar_ready,
    output logic [             CLIENT_ID_W-1:0] mem_ar_id,
    input  logic                                mem_r_valid,
    input  logic [             CLIENT_ID_W-1:0] mem_r_id,
    input  logic [                         1:0] mem_r_resp,
    input  logic [DESC_PER_BEAT-1:0][      2:0] mem_r_kind,
    input  logic [DESC_PER_BEAT-1:0][     11:0] mem_r_length,
    input  logic [DESC_PER_BEAT-1:0][     11:0] mem_r_addr,
    output logic                                up_ar_valid,
    input  logic                                up_ar_ready,
    output logic [             CLIENT_ID_W-1:0] up_ar_id,
    input  logic                                up_r_valid,
    input  logic [             CLIENT_ID_W-1:0] up_r_id,
    input  logic [                         1:0] up_r_resp,
    input  logic [DESC_PER_BEAT-1:0][      2:0] up_r_kind,
    input  logic [DESC_PER_BEAT-1:0][     11:0] up_r_length,
    input  logic [DESC_PER_BEAT-1:0][     11:0] up_r_addr,

    input logic release_mem_ready,
    input logic release_up_ready,

    output logic idle,

    // model of the walks, built from the ports
    output logic [SGL_SLOTS-1:0]                 live,
    output logic [SGL_SLOTS-1:0]                 started,
    output logic [SGL_SLOTS-1:0][   DRIVE_W-1:0] walk_drive,
    output logic [SGL_SLOTS-1:0][REQ_BYTES_W-1:0] walk_length,
    output logic [SGL_SLOTS-1:0]                 walk_generation,
    output logic [SGL_SLOTS-1:0]                 segment_owed,
    output logic [SGL_SLOTS-1:0]                 resume_owed,
    output logic [SGL_SLOTS-1:0][   COUNT_W-1:0] lookups,
    output logic [      IDS-1:0][   COUNT_W-1:0] mem_reads,
    output logic [      IDS-1:0][   COUNT_W-1:0] up_reads,
    output logic [SGL_SLOTS-1:0][    BEAT_W-1:0] beats,
    output logic [      IDS-1:0][     LIST_TAG_W-1:0] mem_tag,
    output logic [      IDS-1:0][     LIST_TAG_W-1:0] up_tag,
    output logic                                 shown,
    output logic [NUM_DRIVES-1:0][   HELD_W-1:0] held,
    output logic                                 took,
    output logic [SGL_SLOT_W-1:0]                took_slot,
    output logic                                 took_live,
    output logic [SGL_SLOTS-1:0]                 ended,
    output logic [SGL_SLOTS-1:0][     SUM_W-1:0] total,
    output logic [SGL_SLOTS-1:0]                 data_seen,
    output logic [SGL_SLOTS-1:0][POSITION_W-1:0] data_position,
    output logic [SGL_SLOTS-1:0]                 order_seen,
    output logic [SGL_SLOTS-1:0][POSITION_W-1:0] order_position
);
  vgd_cfg_if cfg ();
  vgd_sgl_if walk ();
  vgd_xlate_if xlate ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_mem ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_up ();
  vgd_axi_rd_if #(.ID_W(CLIENT_ID_W), .USER_W(1)) mem_rd ();
  vgd_axi_rd_if #(.ID_W(CLIENT_ID_W), .USER_W(UP_USER_W)) up_rd ();

  logic [DATA_W-1:0] mem_r_data;
  logic [DATA_W-1:0] up_r_data;

  // descriptors of the returned beats
  function automatic logic [DATA_W-1:0] beat_data(logic [DESC_PER_BEAT-1:0][2:0] kind,
                                                 logic [DESC_PER_BEAT-1:0][11:0] length,
                                                 logic [DESC_PER_BEAT-1:0][11:0] addr,
                                                 logic [LIST_TAG_W-1:0] tag);
    logic [DATA_W-1:0] data;
    desc_t desc;
    data = '0;
    for (int k = 0; k < DESC_PER_BEAT; k++) begin
      desc = '0;
      desc.kind = 4'(kind[k]);
      desc.length = 32'(length[k]);
      desc.addr = {16'h0, 8'(tag[LIST_TAG_W-1:DESC_INDEX_W]), 8'(k), 20'h0, addr[k]};
      data[k*ENTRY_W+:ENTRY_W] = desc;
    end
    return data;
  endfunction

  assign mem_r_data = beat_data(mem_r_kind, mem_r_length, mem_r_addr, mem_tag[mem_r_id]);
  assign up_r_data  = beat_data(up_r_kind, up_r_length, up_r_addr, up_tag[up_r_id]);

  always_comb begin
    cfg.hbm_base = hbm_base;
    cfg.hbm_limit = hbm_limit;

    walk.start_valid = start_valid;
    walk.start = start;
    walk.segment_valid = segment_valid;
    walk.segment = segment;
    walk.take_valid = take_valid;
    walk.take_slot = take_slot;
    walk.resume_valid = resume_valid;
    walk.resume_slot = resume_slot;
    walk.finish_valid = finish_valid;
    walk.finish_slot = finish_slot;
    elem_valid = walk.elem_valid;
    elem = walk.elem;
    slot_free = walk.slot_free;
    drive_full = walk.drive_full;
    elem_ready = walk.elem_ready;

    xlate.req_ready = xlate_req_ready;
    xlate.rsp_valid = xlate_rsp_valid;
    xlate.rsp = xlate_rsp;
    xlate_req_valid = xlate.req_valid;
    xlate_req = xlate.req;

    release_mem.ready = release_mem_ready;
    release_up.ready = release_up_ready;

    mem_rd.ar_ready = mem_ar_ready;
    mem_rd.r_valid = mem_r_valid;
    mem_rd.r_id = mem_r_id;
    mem_rd.r_data = mem_r_data;
    mem_rd.r_resp = mem_r_resp;
    mem_rd.r_last = 1'b1;
    mem_ar_valid = mem_rd.ar_valid;
    mem_ar_id = mem_rd.ar_id;

    up_rd.ar_ready = up_ar_ready;
    up_rd.r_valid = up_r_valid;
    up_rd.r_id = up_r_id;
    up_rd.r_data = up_r_data;
    up_rd.r_resp = up_r_resp;
    up_rd.r_last = 1'b1;
    up_ar_valid = up_rd.ar_valid;
    up_ar_id = up_rd.ar_id;
  end

  vgd_sgl u_sgl (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .walk(walk),
      .xlate(xlate),
      .release_mem(release_mem),
      .release_up(release_up),
      .mem_rd(mem_rd),
      .up_rd(up_rd),
      .idle(idle)
  );

  // the model leaves reset with the unit's registered reset
  logic unit_rst_n;
  logic lookup_fire;
  logic mem_ar_fire;
  logic up_ar_fire;
  logic [SGL_SLOT_W-1:0] lookup_slot;
  logic [SGL_SLOT_W-1:0] answer_slot;
  logic [SGL_SLOT_W-1:0] mem_ar_slot;
  logic [SGL_SLOT_W-1:0] up_ar_slot;

  assign unit_rst_n = u_sgl.unit_rst_n;
  assign lookup_fire = xlate_req_valid && xlate_req_ready;
  assign mem_ar_fire = mem_ar_valid && mem_ar_ready;
  assign up_ar_fire = up_ar_valid && up_ar_ready;
  assign lookup_slot = SGL_SLOT_W'(xlate_req.id);
  assign answer_slot = SGL_SLOT_W'(xlate_rsp.id);
  assign mem_ar_slot = mem_ar_id[CLIENT_ID_W-1:1];
  assign up_ar_slot = up_ar_id[CLIENT_ID_W-1:1];

  // element just presented, and where its descriptor sat in the list
  logic elem_block;
  logic [LIST_TAG_W-1:0] elem_tag;
  logic [POSITION_W-1:0] elem_position;
  logic [SUM_W-1:0] elem_total;

  assign elem_block = elem.kind == SGL_ELEM_DATA || elem.kind == SGL_ELEM_BUCKET;
  assign elem_tag = {elem.addr[40+:LIST_TAG_W-DESC_INDEX_W], elem.addr[32+:DESC_INDEX_W]};
  assign elem_position = elem_tag[POSITION_W-1:0];
  assign elem_total = total[elem.slot] + SUM_W'(elem.length);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      live <= '0;
      started <= '0;
      walk_generation <= '0;
      segment_owed <= '0;
      resume_owed <= '0;
      lookups <= '0;
      mem_reads <= '0;
      up_reads <= '0;
      beats <= '0;
      took <= 1'b0;
      took_live <= 1'b0;
      ended <= '0;
      total <= '0;
      data_seen <= '0;
      order_seen <= '0;
    end else begin
      took <= take_valid;
      took_slot <= take_slot;
      took_live <= live[take_slot];

      if (lookup_fire) lookups[lookup_slot] <= lookups[lookup_slot] + 1'b1;
      if (xlate_rsp_valid) lookups[answer_slot] <= lookups[answer_slot] - 1'b1;
      if (lookup_fire && xlate_rsp_valid && lookup_slot == answer_slot) lookups[lookup_slot] <= lookups[lookup_slot];

      if (mem_ar_fire) mem_reads[mem_ar_id] <= mem_reads[mem_ar_id] + 1'b1;
      if (mem_r_valid) mem_reads[mem_r_id] <= mem_reads[mem_r_id] - 1'b1;
      if (mem_ar_fire && mem_r_valid && mem_ar_id == mem_r_id) mem_reads[mem_ar_id] <= mem_reads[mem_ar_id];
      if (up_ar_fire) up_reads[up_ar_id] <= up_reads[up_ar_id] + 1'b1;
      if (up_r_valid) up_reads[up_r_id] <= up_reads[up_r_id] - 1'b1;
      if (up_ar_fire && up_r_valid && up_ar_id == up_r_id) up_reads[up_ar_id] <= up_reads[up_ar_id];

      for (int s = 0; s < SGL_SLOTS; s++) begin
        beats[s] <= beats[s] + BEAT_W'(mem_ar_fire && mem_ar_slot == SGL_SLOT_W'(s))
            + BEAT_W'(up_ar_fire && up_ar_slot == SGL_SLOT_W'(s));
      end

      if (elem_valid) begin
        if (elem.kind == SGL_ELEM_SEGMENT && live[elem.slot]) segment_owed[elem.slot] <= 1'b1;
        if (elem.kind == SGL_ELEM_NOT_PRESENT && live[elem.slot]) resume_owed[elem.slot] <= 1'b1;
        if (elem.kind == SGL_ELEM_SEGMENT) begin
          order_seen[elem.slot] <= 1'b1;
          order_position[elem.slot] <= elem_position;
        end
        if (elem_block) total[elem.slot] <= elem_total;
        if (elem.kind == SGL_ELEM_ERROR || (elem_block && elem.last)) ended[elem.slot] <= 1'b1;
        if (elem.kind == SGL_ELEM_DATA) begin
          data_seen[elem.slot] <= 1'b1;
          data_position[elem.slot] <= elem_position;
          if (!order_seen[elem.slot] || elem_position > order_position[elem.slot]) begin
            order_seen[elem.slot] <= 1'b1;
            order_position[elem.slot] <= elem_position;
          end
        end
      end
      if (segment_valid) segment_owed[segment.slot] <= 1'b0;
      if (resume_valid) resume_owed[resume_slot] <= 1'b0;

      if (start_valid) begin
        live[start.slot] <= 1'b1;
        started[start.slot] <= 1'b1;
        walk_generation[start.slot] <= !walk_generation[start.slot];
        segment_owed[start.slot] <= 1'b1;
        resume_owed[start.slot] <= 1'b0;
        beats[start.slot] <= '0;
        ended[start.slot] <= 1'b0;
        total[start.slot] <= '0;
        data_seen[start.slot] <= 1'b0;
        order_seen[start.slot] <= 1'b0;
      end
      if (finish_valid) begin
        live[finish_slot] <= 1'b0;
        segment_owed[finish_slot] <= 1'b0;
        resume_owed[finish_slot] <= 1'b0;
      end
    end
  end

  // the walk, beat and descriptor of each read, kept until its data returns
  always_ff @(posedge clk) begin
    if (start_valid) begin
      walk_drive[start.slot]  <= start.drive;
      walk_length[start.slot] <= start.length;
    end
    if (mem_ar_fire) mem_tag[mem_ar_id] <= {walk_generation[mem_ar_slot], beats[mem_ar_slot], DESC_INDEX_W'(0)};
    if (up_ar_fire) up_tag[up_ar_id] <= {walk_generation[up_ar_slot], beats[up_ar_slot], DESC_INDEX_W'(0)};
  end

  // slots the walker shows as taken, per drive
  always_ff @(posedge clk) begin
    if (!unit_rst_n) shown <= 1'b0;
    else shown <= u_sgl.running;
  end

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      held[d] = '0;
      for (int s = 0; s < SGL_SLOTS; s++) begin
        if (started[s] && !slot_free[s] && walk_drive[s] == DRIVE_W'(d)) held[d] = held[d] + 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n && !unit_rst_n);
  end

`ifdef SGL_MIRROR
  // the beat buffers hold only what the ports can write, so their read data is taken from a
  // narrow copy of each entry
  typedef struct packed {
    logic [DESC_PER_BEAT-1:0][2:0] kind;
    logic [DESC_PER_BEAT-1:0][11:0] length;
    logic [DESC_PER_BEAT-1:0][11:0] addr;
    logic [LIST_TAG_W-1:0] tag;
  } entry_t;

  entry_t mem_entry[IDS];
  entry_t up_entry[IDS];
  entry_t mem_entry_read;
  entry_t up_entry_read;

  always_ff @(posedge clk) begin
    if (mem_r_valid) mem_entry[mem_r_id] <= '{mem_r_kind, mem_r_length, mem_r_addr, mem_tag[mem_r_id]};
    if (up_r_valid) up_entry[up_r_id] <= '{up_r_kind, up_r_length, up_r_addr, up_tag[up_r_id]};
    if (u_sgl.buffer_read) begin
      mem_entry_read <= mem_entry[u_sgl.buffer_addr];
      up_entry_read  <= up_entry[u_sgl.buffer_addr];
    end
  end

  always_comb begin
    assume (u_sgl.buffer_mem_data == beat_data(mem_entry_read.kind, mem_entry_read.length, mem_entry_read.addr,
                                               mem_entry_read.tag));
    assume (u_sgl.buffer_up_data == beat_data(up_entry_read.kind, up_entry_read.length, up_entry_read.addr,
                                              up_entry_read.tag));
  end
`endif

  // walker interface rules for the splitter, and answers only to what was asked
  logic segment_rule;
  logic [12:0] segment_end;

  assign segment_end = {1'b0, segment.va[11:0]} + segment.bytes;

  // a request is whole blocks, at least one
  logic start_rule;
  logic [14:0] block_mask;

  assign block_mask = 15'((16'd1 << start.lba_shift) - 16'd1);
  assign start_rule = start.length != '0 && (start.length[14:0] & block_mask) == '0;
  assign segment_rule = segment.va[3:0] == '0 && segment.bytes[3:0] == '0 && segment.bytes != '0
      && segment_end <= 13'd4096;

  always_comb begin
    if (!unit_rst_n) begin
      assume (!start_valid && !segment_valid && !take_valid && !resume_valid && !finish_valid);
      assume (!xlate_rsp_valid && !mem_r_valid && !up_r_valid);
    end
    if (start_valid) assume (slot_free[start.slot] && !drive_full[start.drive] && start_rule);
    if (segment_valid) assume (segment_owed[segment.slot] && segment_rule);
    if (take_valid) assume (elem_ready[take_slot]);
    if (resume_valid) assume (resume_owed[resume_slot]);
    if (finish_valid) assume (live[finish_slot]);
    if (xlate_rsp_valid) assume (32'(xlate_rsp.id) < SGL_SLOTS && lookups[answer_slot] != '0);
    if (mem_r_valid) assume (mem_reads[mem_r_id] != '0);
    if (up_r_valid) assume (up_reads[up_r_id] != '0);
    // walks of fewer than 2^BEAT_W beats, so that the beat numbers in the tags do not wrap
    if (mem_ar_valid && beats[mem_ar_slot] == '1) assume (!mem_ar_ready);
    if (up_ar_valid && beats[up_ar_slot] == '1) assume (!up_ar_ready);
  end

  // the walker's slot registers against the model, so that the proof closes by induction
  localparam int unsigned STAGES = 4;
  localparam int unsigned DECODE_STAGES = 4;
  localparam int unsigned PLACES_W = 6;

  logic [DRIVE_COUNT_W-1:0] owned[NUM_DRIVES];
  logic decode_valid[DECODE_STAGES];
  logic [SGL_SLOT_W-1:0] decode_slot[DECODE_STAGES];
  logic [SGL_SLOTS-1:0] decode_mask[DECODE_STAGES];
  logic [SGL_SLOT_W-1:0] read_slot;
  logic [SGL_SLOT_W-1:0] select_slot;
  logic [SGL_SLOT_W-1:0] result_slot;

  // decode stages: fetch, read, select, result
  assign decode_valid = '{
          u_sgl.u_decode.fetch_valid,
          u_sgl.u_decode.read_valid,
          u_sgl.u_decode.select_valid,
          u_sgl.u_decode.result_valid
      };
  assign decode_slot = '{
          u_sgl.u_decode.fetch_slot,
          u_sgl.u_decode.read_pass.slot,
          u_sgl.u_decode.select_pass.slot,
          u_sgl.u_decode.done_slot
      };
  assign decode_mask = '{
          u_sgl.u_decode.fetch_mask,
          u_sgl.u_decode.read_mask,
          u_sgl.u_decode.select_mask,
          u_sgl.u_decode.result_mask
      };
  assign read_slot = decode_slot[1];
  assign select_slot = decode_slot[2];
  assign result_slot = decode_slot[3];

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      owned[d] = '0;
      for (int s = 0; s < SGL_SLOTS; s++) begin
        if (u_sgl.used[s] && u_sgl.drive[s] == DRIVE_W'(d)) owned[d] = owned[d] + 1'b1;
      end
    end
  end

  always_comb begin
    if (initialized && unit_rst_n) begin
`ifdef SGL_INVARIANTS
      assert (!shown || u_sgl.running);
      if (!shown) assert (started == '0);
      assert (slot_free == (shown ? ~u_sgl.used : '0));
      assert (elem_ready == (u_sgl.order_valid | u_sgl.ahead_valid));
      assert (elem_valid == took);
      if (took) assert (took_live);
      if (xlate_req_valid) assert (32'(xlate_req.id) < SGL_SLOTS);
      if (u_sgl.u_read.rsp_valid) assert (32'(u_sgl.u_read.rsp.id) < SGL_SLOTS);
      for (int d = 0; d < NUM_DRIVES; d++) begin
        assert (u_sgl.drive_count[d] == owned[d]);
        assert (u_sgl.drive_count[d] <= DRIVE_COUNT_W'(SGL_DRIVE_SLOTS));
        assert (drive_full[d] == (owned[d] >= DRIVE_COUNT_W'(SGL_DRIVE_SLOTS)));
      end

      // a decode in flight reads the full half at its slot's decode position, which stays put
      assert (u_sgl.u_decode.done_elem.slot == u_sgl.u_decode.done_slot);
      assert (u_sgl.u_decode.done_elem.kind != SGL_ELEM_SEGMENT && u_sgl.u_decode.done_elem.kind <= SGL_ELEM_ERROR);
      for (int k = 0; k < DECODE_STAGES; k++) begin
        assert (decode_mask[k] == SGL_SLOTS'(decode_valid[k]) << decode_slot[k]);
        for (int j = k + 1; j < DECODE_STAGES; j++) begin
          if (decode_valid[k] && decode_valid[j]) assert (decode_slot[k] != decode_slot[j]);
        end
        if (decode_valid[k]) begin
          assert (!u_sgl.order_valid[decode_slot[k]]);
          assert (u_sgl.half_state[decode_slot[k]][u_sgl.decode_half[decode_slot[k]]] == HALF_FULL);
        end
      end

      // every copy of the registered grant selects the same slot's fields
      if (u_sgl.u_decode.fetch_valid) begin
        for (int c = 0; c < u_sgl.u_decode.FETCH_COPIES; c++) begin
          assert (u_sgl.u_decode.fetch_grant[c] == u_sgl.u_decode.fetch_mask);
        end
      end
      if (u_sgl.u_decode.read_valid) begin
        assert (u_sgl.u_decode.read_pass.half == u_sgl.half[read_slot][u_sgl.decode_half[read_slot]]);
      end
      if (u_sgl.u_decode.select_valid) begin
        assert (u_sgl.u_decode.select_pass.half == u_sgl.half[select_slot][u_sgl.decode_half[select_slot]]);
      end
      if (u_sgl.u_decode.result_valid) begin
        if (u_sgl.u_decode.done_elem_valid && u_sgl.u_decode.done_elem.kind == SGL_ELEM_NOT_PRESENT) begin
          assert (u_sgl.half[result_slot][u_sgl.decode_half[result_slot]].content == CONTENT_NOT_PRESENT);
          assert (u_sgl.u_decode.done_free_half && !u_sgl.u_decode.done_end);
        end
      end

      for (int s = 0; s < SGL_SLOTS; s++) begin
        logic [PLACES_W-1:0] lookup_places;
        logic [PLACES_W-1:0] read_places;
        logic [PLACES_W-1:0] not_present;
        logic [PLACES_W-1:0] ahead;
        assert (live[s] == (u_sgl.used[s] && !u_sgl.finished[s]));
        if (!started[s]) assert (!u_sgl.used[s]);
        if (started[s]) assert (walk_drive[s] == u_sgl.drive[s]);
        if (u_sgl.order_valid[s] || u_sgl.ahead_valid[s]) assert (u_sgl.used[s] && !u_sgl.finished[s]);
        if (u_sgl.decode_busy[s]) assert (u_sgl.used[s]);

        // each lookup and read of a slot in exactly one place
        lookup_places = PLACES_W'(xlate_req_valid && SGL_SLOT_W'(xlate_req.id) == SGL_SLOT_W'(s))
            + PLACES_W'(lookups[s]) + PLACES_W'(u_sgl.u_read.rsp_valid
            && SGL_SLOT_W'(u_sgl.u_read.rsp.id) == SGL_SLOT_W'(s));
        read_places = PLACES_W'(u_sgl.u_read.pending[0][s]) + PLACES_W'(u_sgl.u_read.pending[1][s])
            + PLACES_W'(u_sgl.u_read.chosen_valid[0] && u_sgl.u_read.chosen_slot[0] == SGL_SLOT_W'(s))
            + PLACES_W'(u_sgl.u_read.chosen_valid[1] && u_sgl.u_read.chosen_slot[1] == SGL_SLOT_W'(s))
            + PLACES_W'(mem_ar_valid && mem_ar_slot == SGL_SLOT_W'(s))
            + PLACES_W'(up_ar_valid && up_ar_slot == SGL_SLOT_W'(s));
        for (int h = 0; h < HALVES; h++) begin
          read_places = read_places + PLACES_W'(mem_reads[s*HALVES+h]) + PLACES_W'(up_reads[s*HALVES+h]);
        end
        for (int k = 0; k < STAGES; k++) begin
          read_places = read_places
              + PLACES_W'(u_sgl.g_scan[0].u_scan.stage_valid[k] && u_sgl.g_scan[0].u_scan.stage[k].slot == SGL_SLOT_W'(s))
              + PLACES_W'(u_sgl.g_scan[1].u_scan.stage_valid[k] && u_sgl.g_scan[1].u_scan.stage[k].slot == SGL_SLOT_W'(s));
        end
        assert (lookup_places <= 1 && read_places <= 1);
        assert (u_sgl.lookup_open[s] == (lookup_places != '0));
        assert (u_sgl.read_open[s] == (read_places != '0));
        assert (!(u_sgl.lookup_open[s] && u_sgl.read_open[s]));

        // and targets the half reserved at its lookup
        if (u_sgl.lookup_open[s] || u_sgl.read_open[s]) begin
          assert (u_sgl.half_state[s][u_sgl.lookup_half[s]] == HALF_BUSY);
        end
        if (u_sgl.u_read.pending[0][s] || u_sgl.u_read.pending[1][s]) assert (u_sgl.u_read.half[s] == u_sgl.lookup_half[s]);
        for (int p = 0; p < 2; p++) begin
          if (u_sgl.u_read.chosen_valid[p] && u_sgl.u_read.chosen_slot[p] == SGL_SLOT_W'(s)) begin
            assert (u_sgl.u_read.half[s] == u_sgl.lookup_half[s]);
          end
        end
        if (mem_ar_valid && mem_ar_slot == SGL_SLOT_W'(s)) assert (mem_ar_id[0] == u_sgl.lookup_half[s]);
        if (up_ar_valid && up_ar_slot == SGL_SLOT_W'(s)) assert (up_ar_id[0] == u_sgl.lookup_half[s]);
        assert (mem_reads[s*HALVES+32'(!u_sgl.lookup_half[s])] == '0 && up_reads[s*HALVES+32'(!u_sgl.lookup_half[s])] == '0);
        for (int k = 0; k < STAGES; k++) begin
          if (u_sgl.g_scan[0].u_scan.stage_valid[k] && u_sgl.g_scan[0].u_scan.stage[k].slot == SGL_SLOT_W'(s)) begin
            assert (u_sgl.g_scan[0].u_scan.stage[k].half == u_sgl.lookup_half[s]);
          end
          if (u_sgl.g_scan[1].u_scan.stage_valid[k] && u_sgl.g_scan[1].u_scan.stage[k].slot == SGL_SLOT_W'(s)) begin
            assert (u_sgl.g_scan[1].u_scan.stage[k].half == u_sgl.lookup_half[s]);
          end
        end
        if (u_sgl.lookup_open[s] || u_sgl.read_open[s]) assert (u_sgl.used[s]);

        // the read state of a slot against its open lookup or read and the pulses it waits for
        if (u_sgl.finished[s]) assert (u_sgl.read_state[s] == READ_STOP);
        if (segment_owed[s] || resume_owed[s]) assert (live[s]);
        if ((u_sgl.lookup_open[s] || u_sgl.read_open[s]) && !u_sgl.finished[s]) assert (u_sgl.read_state[s] == READ_BUSY);
        if (segment_owed[s] || u_sgl.ahead_valid[s] || (elem_valid && elem.slot == SGL_SLOT_W'(s)
            && elem.kind == SGL_ELEM_SEGMENT)) begin
          assert (u_sgl.read_state[s] == READ_WAIT_SEGMENT || u_sgl.read_state[s] == READ_STOP);
          assert (!u_sgl.lookup_open[s] && !u_sgl.read_open[s]);
        end

        for (int h = 0; h < HALVES; h++) begin
          if (u_sgl.half_state[s][h] == HALF_BUSY) assert (u_sgl.half[s][h].content == CONTENT_BEAT);
        end

        // a page found not present is one token: its half, its element, then the resume owed
        not_present = '0;
        for (int h = 0; h < HALVES; h++) begin
          not_present = not_present + PLACES_W'(u_sgl.half_state[s][h] == HALF_FULL
              && u_sgl.half[s][h].content == CONTENT_NOT_PRESENT);
        end
        not_present = not_present + PLACES_W'(resume_owed[s])
            + PLACES_W'(u_sgl.order_valid[s] && u_sgl.order_elem[s].kind == SGL_ELEM_NOT_PRESENT)
            + PLACES_W'(elem_valid && elem.slot == SGL_SLOT_W'(s) && elem.kind == SGL_ELEM_NOT_PRESENT);
        assert (not_present <= 1);
        if (not_present != '0 && !u_sgl.finished[s]) assert (u_sgl.read_state[s] == READ_WAIT_RESUME);
        if (u_sgl.order_valid[s]) begin
          assert (u_sgl.order_elem[s].slot == SGL_SLOT_W'(s));
          assert (u_sgl.order_elem[s].kind != SGL_ELEM_SEGMENT && u_sgl.order_elem[s].kind <= SGL_ELEM_ERROR);
        end

        // so is a Segment presented ahead
        ahead = PLACES_W'(segment_owed[s]) + PLACES_W'(u_sgl.ahead_valid[s])
            + PLACES_W'(elem_valid && elem.slot == SGL_SLOT_W'(s) && elem.kind == SGL_ELEM_SEGMENT);
        assert (ahead <= 1);
      end
`endif
    end
  end

  // a free slot has no walk, lookup or read; only live walks show elements; drives stay at their cap
  always_comb begin
    if (initialized && unit_rst_n) begin
`ifdef PROP_SGL_OWNERSHIP
      for (int s = 0; s < SGL_SLOTS; s++) begin
        if (shown && slot_free[s]) begin
          assert (!live[s] && lookups[s] == '0);
          for (int h = 0; h < HALVES; h++) assert (mem_reads[s*HALVES+h] == '0 && up_reads[s*HALVES+h] == '0);
        end
        if (elem_ready[s]) assert (live[s]);
      end
      if (elem_valid) assert (took_live);
      if (shown) begin
        for (int d = 0; d < NUM_DRIVES; d++) begin
          assert (held[d] <= HELD_W'(SGL_DRIVE_SLOTS));
          assert (drive_full[d] == (held[d] == HELD_W'(SGL_DRIVE_SLOTS)));
        end
      end
`endif
    end
  end

  // one element per take, in list order, none after the last or an error, within the length
  always_comb begin
    if (initialized && unit_rst_n) begin
`ifdef PROP_SGL_ORDER
      assert (elem_valid == took);
      for (int s = 0; s < SGL_SLOTS; s++) begin
        if (elem_ready[s]) assert (!ended[s]);
      end
      if (elem_valid) begin
        assert (elem.slot == took_slot && !ended[elem.slot]);
        assert (elem.kind <= SGL_ELEM_ERROR);
        if (elem.kind == SGL_ELEM_DATA) begin
          assert (elem_tag[LIST_TAG_W-1] == walk_generation[elem.slot]);
          if (data_seen[elem.slot]) assert (elem_position > data_position[elem.slot]);
        end
        if (elem.kind == SGL_ELEM_SEGMENT) begin
          assert (elem_tag[LIST_TAG_W-1] == walk_generation[elem.slot]);
          if (order_seen[elem.slot]) assert (elem_position > order_position[elem.slot]);
        end
      end
`endif
    end
  end
  // the Data Block and Bit Bucket lengths of a walk add up to its request length at its last element
  always_comb begin
    if (initialized && unit_rst_n) begin
`ifdef PROP_SGL_LENGTH
      if (elem_valid && elem_block) begin
        assert (elem.length != '0);
        assert (elem_total <= SUM_W'(walk_length[elem.slot]));
        assert (elem.last == (elem_total == SUM_W'(walk_length[elem.slot])));
      end
`endif
    end
  end

  // how deep the bounded jobs must reach
`ifdef SGL_COVER
  always_comb begin
    if (initialized && unit_rst_n) begin
      cover (elem_valid && elem.kind == SGL_ELEM_NOT_PRESENT);
      cover (elem_valid && elem.kind == SGL_ELEM_ERROR);
      cover (elem_valid && elem.kind == SGL_ELEM_DATA);
      cover (elem_valid && elem.kind == SGL_ELEM_DATA && data_seen[elem.slot]);
      cover (elem_valid && elem.kind == SGL_ELEM_SEGMENT);
      cover (elem_valid && elem.kind == SGL_ELEM_DATA && elem.last);
      cover (start_valid && started[start.slot]);
    end
  end
`endif
`endif
endmodule
