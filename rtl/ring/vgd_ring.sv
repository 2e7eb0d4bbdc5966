module vgd_ring
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.ring_unit  cfg,
    vgd_ring_ctrl_if.ring ring_ctrl,
    vgd_axi_rd_if.master  mem_rd,
    vgd_stream_if.source  request,
    vgd_stream_if.source  open,
    vgd_stream_if.sink    release_rid,
    vgd_stream_if.sink    halt,
    vgd_contain_if.intake contain,

    output logic idle
);
  logic unit_rst_n;
  logic running;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      .running(running)
  );

  localparam int unsigned BUFFERS = 2 * DESC_READS;
  localparam int unsigned BUFFER_W = $clog2(BUFFERS);
  localparam int unsigned BEATS_PER_BATCH = DESC_BATCH / 2;
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_BATCH);
  localparam int unsigned ROWS = BUFFERS * BEATS_PER_BATCH;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned BATCH_W = $clog2(DESC_BATCH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned READS_W = $clog2(DESC_READS + 1);

  // ring state
  logic [RING_IDX_W-1:0] head[NUM_RINGS];
  logic [RING_IDX_W-1:0] tail[NUM_RINGS];
  logic [RING_IDX_W-1:0] fetch_ptr[NUM_RINGS];
  logic halted[NUM_RINGS];
  logic [7:0] halt_cause[NUM_RINGS];
  logic [OUTSTANDING_W-1:0] outstanding[NUM_RINGS];
  logic [NUM_RINGS-1:0] eligible;
  logic [NUM_RINGS-1:0] halt_pending;

  // events of this cycle
  logic cpl_halt;
  logic release_fire;
  logic error_halt;
  logic [RING_W-1:0] error_ring;
  logic align_halt;
  logic consume;
  logic issue_fire;
  logic [NUM_RINGS-1:0] rewind_base;
  logic grant_rewind;
  logic [NUM_RINGS-1:0] rewind;
  logic [NUM_RINGS-1:0] halt_set;

  // rid pool
  logic init_done;
  logic rid_valid;
  logic rid_take;
  logic [RID_W-1:0] rid_next;
  logic [RID_W:0] rid_free_count;

  vgd_ring_rid_pool u_rid_pool (
      .clk(clk),
      .rst_n(unit_rst_n),
      .init_done(init_done),
      .take_valid(rid_valid),
      .take(rid_take),
      .take_rid(rid_next),
      .give(release_fire),
      .give_rid(release_rid.data.rid),
      .free_count(rid_free_count)
  );

  assign halt.ready = running;
  assign release_rid.ready = init_done;
  assign cpl_halt = halt.valid && halt.ready;
  assign release_fire = release_rid.valid && release_rid.ready;

  // fetch arbitration and batch reads
  logic grant_valid;
  logic [RING_W-1:0] grant_ring;
  logic fetch_busy;
  logic issue_killed;
  logic [BATCH_W-1:0] issue_count;
  logic issue_odd;
  logic [RING_IDX_W-1:0] issue_first;
  logic ar_valid;
  logic [ADDR_W-1:0] ar_addr;
  logic [LEN_W-1:0] ar_len;

  // buffer slots, allocated and retired in order
  logic buffer_busy[BUFFERS];
  logic [RING_W-1:0] buffer_ring[BUFFERS];
  logic [RING_IDX_W-1:0] buffer_first[BUFFERS];
  logic [BATCH_W-1:0] buffer_count[BUFFERS];
  logic buffer_odd[BUFFERS];
  logic [BEAT_W-1:0] buffer_beats[BUFFERS];
  logic buffer_done[BUFFERS];
  logic buffer_error[BUFFERS];
  logic buffer_drop[BUFFERS];
  logic [BUFFER_W-1:0] alloc_ptr;
  logic [BUFFER_W-1:0] retire_ptr;
  logic [BUFFER_W:0] buffers_used;
  logic [BUFFER_W:0] buffers_held;
  logic retire_freed;
  logic buffer_free;
  logic [READS_W-1:0] reads_open;
  logic read_ended;

  // the count drops a cycle after the slot is freed to keep the retire decode off its input. the freed
  // slot is subtracted here, so the free test is exact.
  assign buffers_used = buffers_held - (BUFFER_W + 1)'(retire_freed);

  // a slot stays held after its last beat until its descriptors are checked, so the slots alone would
  // let eight reads out. the read count keeps it to DESC_READS.
  assign buffer_free  = buffers_used != (BUFFER_W + 1)'(BUFFERS) && reads_open != READS_W'(DESC_READS);

  vgd_ring_fetch u_fetch (
      .clk(clk),
      .rst_n(unit_rst_n),
      .cfg(cfg),
      .eligible(eligible),
      .grant_head(head[grant_ring]),
      .grant_tail(tail[grant_ring]),
      .grant_fetch_ptr(fetch_ptr[grant_ring]),
      .grant_outstanding(outstanding[grant_ring]),
      .grant_rewind(grant_rewind),
      .grant_valid(grant_valid),
      .grant_ring(grant_ring),
      .busy(fetch_busy),
      .buffer_free(buffer_free),
      .issue_killed(issue_killed),
      .issue_count(issue_count),
      .issue_odd(issue_odd),
      .issue_first(issue_first),
      .ar_valid(ar_valid),
      .ar_ready(mem_rd.ar_ready),
      .ar_addr(ar_addr),
      .ar_len(ar_len)
  );

  assign issue_fire = ar_valid && mem_rd.ar_ready;
  assign read_ended = mem_rd.r_valid && mem_rd.r_last;

  // reads from AR to last beat
  always_ff @(posedge clk) begin
    if (!unit_rst_n) reads_open <= '0;
    else if (issue_fire && !read_ended) reads_open <= reads_open + 1'b1;
    else if (read_ended && !issue_fire) reads_open <= reads_open - 1'b1;
  end

  assign mem_rd.ar_valid = ar_valid;
  assign mem_rd.ar_id = CLIENT_ID_W'(alloc_ptr);
  assign mem_rd.ar_addr = ar_addr;
  assign mem_rd.ar_len = ar_len;
  assign mem_rd.ar_size = SIZE_W'(BEAT_SHIFT);
  assign mem_rd.ar_user = '0;

  // descriptor buffer, one row per beat
  logic [BUFFER_W-1:0] beat_buffer;
  logic beat_write;
  logic [ROW_W-1:0] beat_row;
  logic row_read;
  logic [ROW_W-1:0] read_row;
  logic [DATA_W-1:0] row_data;

  assign beat_buffer = mem_rd.r_id[BUFFER_W-1:0];
  assign beat_write = mem_rd.r_valid;
  assign beat_row = {beat_buffer, buffer_beats[beat_buffer]};

  vgd_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(DATA_W)
  ) u_buffer (
      .clk(clk),
      .write(beat_write),
      .write_addr(beat_row),
      .write_data(mem_rd.r_data),
      .read(row_read),
      .read_addr(read_row),
      .read_data(row_data)
  );

  // retire side: stream descriptors of the oldest buffer into the check pipeline
  logic [BATCH_W-1:0] stream_pos;
  logic [BATCH_W-1:0] stream_offset;
  logic [RING_W-1:0] retire_ring;
  logic [BATCH_W-1:0] retire_last;
  logic retire_ready;
  logic retire_rewind;
  logic retire_drop;
  logic retire_free;
  logic pipe_empty;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [2:0] pipe_count;
  logic stream_issue;
  logic p1_valid;
  logic [RING_W-1:0] p1_ring;
  logic [RING_IDX_W-1:0] p1_index;
  logic p1_half;
  logic p2_valid;
  logic [RING_W-1:0] p2_ring;
  logic [RING_IDX_W-1:0] p2_index;
  descriptor_t p2_desc;
  logic [PASID_W-1:0] p2_ring_pasid;
  logic p2_irq_enable;
  logic p2_drive_enable;
  logic p2_drive_contained;
  logic p2_drive_phase;
  logic [31:0] p2_ns_count;
  logic [3:0] p2_lba_shift;
  logic p3_valid;
  logic [RING_W-1:0] p3_ring;
  logic [RING_IDX_W-1:0] p3_index;
  descriptor_t p3_desc;
  logic [PASID_W-1:0] p3_ring_pasid;
  logic p3_irq_enable;
  detail_e p3_detail;
  logic p3_cpl_misaligned;
  logic p3_contained;
  logic p3_phase;
  logic check_contained;
  detail_e check_detail;
  logic check_cpl_misaligned;
  descriptor_t p1_desc;

  assign pipe_count = 3'(p1_valid) + 3'(p2_valid) + 3'(p3_valid);
  assign pipe_empty = pipe_count == '0;
  // retire_ring and retire_last copy the oldest slot's ring and last position a cycle early. a slot
  // allocated in that cycle is stale there for one cycle, which is harmless because it cannot be done yet.
  always_ff @(posedge clk) begin
    if (retire_free) begin
      retire_ring <= buffer_ring[retire_ptr+1'b1];
      retire_last <= buffer_count[retire_ptr+1'b1] - 1'b1;
    end else begin
      retire_ring <= buffer_ring[retire_ptr];
      retire_last <= buffer_count[retire_ptr] - 1'b1;
    end
  end

  assign retire_ready = buffer_busy[retire_ptr] && buffer_done[retire_ptr];
  assign retire_rewind = !cfg.ring[retire_ring].enable || halted[retire_ring] ||
      (cpl_halt && halt.data.ring == retire_ring) ||
      (ring_ctrl.head_write_valid && ring_ctrl.head_write_ring == retire_ring);
  assign retire_drop = buffer_drop[retire_ptr] || retire_rewind;
  assign stream_offset = BATCH_W'(buffer_odd[retire_ptr]) + stream_pos;
  assign stream_issue = retire_ready && !retire_drop && !buffer_error[retire_ptr] &&
      (3'(out_count) + pipe_count) < 3'(OUT_DEPTH);
  assign error_halt = retire_ready && !retire_drop && buffer_error[retire_ptr] && pipe_empty;
  assign error_ring = retire_ring;
  assign retire_free = retire_ready && (retire_drop || error_halt ||
      (stream_issue && stream_pos == retire_last));
  assign row_read = stream_issue;
  assign read_row = {retire_ptr, stream_offset[BEAT_W:1]};

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      stream_pos <= '0;
    end else if (retire_free) begin
      stream_pos <= '0;
    end else if (stream_issue) begin
      stream_pos <= stream_pos + 1'b1;
    end
  end

  // buffer bookkeeping
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      alloc_ptr <= '0;
      retire_ptr <= '0;
      buffers_held <= '0;
      retire_freed <= 1'b0;
      for (int b = 0; b < BUFFERS; b++) buffer_busy[b] <= 1'b0;
    end else begin
      retire_freed <= retire_free;
      if (issue_fire && !retire_freed) buffers_held <= buffers_held + 1'b1;
      if (retire_freed && !issue_fire) buffers_held <= buffers_held - 1'b1;
      if (issue_fire) begin
        alloc_ptr <= alloc_ptr + 1'b1;
        buffer_busy[alloc_ptr] <= 1'b1;
      end
      if (retire_free) begin
        retire_ptr <= retire_ptr + 1'b1;
        buffer_busy[retire_ptr] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (buffer_busy[b] && (rewind_base[buffer_ring[b]] || (error_halt && error_ring == buffer_ring[b]) ||
                             (align_halt && p3_ring == buffer_ring[b]))) begin
        buffer_drop[b] <= 1'b1;
      end
    end
    if (beat_write) begin
      buffer_beats[beat_buffer] <= buffer_beats[beat_buffer] + 1'b1;
      if (mem_rd.r_resp != RESP_OKAY) buffer_error[beat_buffer] <= 1'b1;
      if (mem_rd.r_last) buffer_done[beat_buffer] <= 1'b1;
    end
    if (issue_fire) begin
      buffer_ring[alloc_ptr]  <= grant_ring;
      buffer_first[alloc_ptr] <= issue_first;
      buffer_count[alloc_ptr] <= issue_count;
      buffer_odd[alloc_ptr]   <= issue_odd;
      buffer_beats[alloc_ptr] <= '0;
      buffer_done[alloc_ptr]  <= 1'b0;
      buffer_error[alloc_ptr] <= 1'b0;
      buffer_drop[alloc_ptr]  <= issue_killed || rewind[grant_ring];
    end
  end

  // check pipeline: row read, operand select, checks, accept
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      // stream_issue already excludes the other rewinds of its own ring
      p1_valid <= stream_issue && !(align_halt && p3_ring == retire_ring);
      p2_valid <= p1_valid && !rewind_base[p1_ring] && !(error_halt && error_ring == p1_ring) &&
          !(align_halt && p3_ring == p1_ring);
      p3_valid <= p2_valid && !rewind_base[p2_ring] && !(error_halt && error_ring == p2_ring) &&
          !(align_halt && p3_ring == p2_ring);
    end
  end

  assign p1_desc = p1_half ? row_data[DATA_W-1:DESC_W] : row_data[DESC_W-1:0];

  always_ff @(posedge clk) begin
    p1_ring <= retire_ring;
    p1_index <= buffer_first[retire_ptr] + RING_IDX_W'(stream_pos);
    p1_half <= stream_offset[0];

    p2_ring <= p1_ring;
    p2_index <= p1_index;
    p2_desc <= p1_desc;
    p2_ring_pasid <= cfg.ring[p1_ring].pasid;
    p2_irq_enable <= cfg.ring_irq_enable[p1_ring];
    p2_drive_enable <= cfg.drive_enable[p1_desc.drive[DRIVE_W-1:0]];
    p2_drive_contained <= contain.contained[p1_desc.drive[DRIVE_W-1:0]];
    p2_drive_phase <= contain.phase[p1_desc.drive[DRIVE_W-1:0]];
    p2_ns_count <= cfg.drive_ns_count[p1_desc.drive[DRIVE_W-1:0]];
    p2_lba_shift <= cfg.drive_lba_shift[p1_desc.drive[DRIVE_W-1:0]];

    p3_ring <= p2_ring;
    p3_index <= p2_index;
    p3_desc <= p2_desc;
    p3_ring_pasid <= p2_ring_pasid;
    p3_irq_enable <= p2_irq_enable;
    p3_detail <= check_detail;
    p3_contained <= check_contained;
    p3_phase <= p2_drive_phase;
    p3_cpl_misaligned <= check_cpl_misaligned;
  end

  vgd_ring_check #(
      .WRITE_PATH(WRITE_PATH)
  ) u_check (
      .desc(p2_desc),
      .ring_pasid(p2_ring_pasid),
      .drive_enable(p2_drive_enable),
      .drive_contained(p2_drive_contained),
      .drive_ns_count(p2_ns_count),
      .drive_lba_shift(p2_lba_shift),
      .detail(check_detail),
      .contained(check_contained),
      .cpl_misaligned(check_cpl_misaligned)
  );

  logic p3_rewind;

  // a misaligned completion address halts the ring ahead of every validation result. error_halt needs an
  // empty pipeline, so it never meets p3_valid and is left out here to keep it off the counter paths.
  assign p3_rewind = !cfg.ring[p3_ring].enable || halted[p3_ring] || (cpl_halt && halt.data.ring == p3_ring) ||
      (ring_ctrl.head_write_valid && ring_ctrl.head_write_ring == p3_ring);
  assign align_halt = p3_valid && !p3_rewind && p3_cpl_misaligned;
  assign consume = p3_valid && !p3_rewind && !p3_cpl_misaligned;

  // rewind: in-flight descriptors of the ring are dropped and fetched again from the head. a disabled or
  // halted ring rewinds every cycle, which also cancels a fetch sized from a stale candidate vector.
  always_comb begin
    rewind_base = '0;
    for (int r = 0; r < NUM_RINGS; r++) rewind_base[r] = !cfg.ring[r].enable || halted[r];
    if (cpl_halt) rewind_base[halt.data.ring] = 1'b1;
    if (ring_ctrl.head_write_valid) rewind_base[ring_ctrl.head_write_ring] = 1'b1;
  end

  always_comb begin
    rewind = rewind_base;
    if (error_halt) rewind[error_ring] = 1'b1;
    if (align_halt) rewind[p3_ring] = 1'b1;
  end

  assign grant_rewind = rewind_base[grant_ring] || (error_halt && error_ring == grant_ring) ||
      (align_halt && p3_ring == grant_ring);

  always_comb begin
    halt_set = '0;
    if (cpl_halt) halt_set[halt.data.ring] = 1'b1;
    if (error_halt) halt_set[error_ring] = 1'b1;
    if (align_halt) halt_set[p3_ring] = 1'b1;
  end

  // per-ring indices, halt state and outstanding requests
  logic [NUM_RINGS-1:0] outstanding_up;
  logic [NUM_RINGS-1:0] outstanding_down;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      outstanding_up[r]   = consume && p3_ring == RING_W'(r);
      outstanding_down[r] = release_fire && release_rid.data.ring == RING_W'(r);
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        head[r] <= '0;
        tail[r] <= '0;
        fetch_ptr[r] <= '0;
        halted[r] <= 1'b0;
        halt_cause[r] <= HALT_NONE;
        outstanding[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_ctrl.head_write_valid && ring_ctrl.head_write_ring == RING_W'(r)) begin
          head[r] <= ring_ctrl.head_write_value;
          tail[r] <= ring_ctrl.head_write_value;
          fetch_ptr[r] <= ring_ctrl.head_write_value;
        end else begin
          if (ring_ctrl.doorbell_valid && ring_ctrl.doorbell_ring == RING_W'(r)) begin
            tail[r] <= ring_ctrl.doorbell_tail;
          end
          if (consume && p3_ring == RING_W'(r)) head[r] <= head[r] + 1'b1;
          if (rewind[r]) begin
            fetch_ptr[r] <= head[r];
          end else if (issue_fire && !issue_killed && grant_ring == RING_W'(r)) begin
            fetch_ptr[r] <= fetch_ptr[r] + RING_IDX_W'(issue_count);
          end
        end

        if (ring_ctrl.halt_clear_valid && ring_ctrl.halt_clear_ring == RING_W'(r)) begin
          halted[r] <= 1'b0;
          halt_cause[r] <= HALT_NONE;
        end
        if (halt_set[r]) begin
          halted[r] <= 1'b1;
          if (!halted[r] || (ring_ctrl.halt_clear_valid && ring_ctrl.halt_clear_ring == RING_W'(r))) begin
            if (cpl_halt && halt.data.ring == RING_W'(r)) halt_cause[r] <= halt.data.cause;
            else if (error_halt && error_ring == RING_W'(r)) halt_cause[r] <= HALT_FETCH_ERROR;
            else halt_cause[r] <= HALT_CPL_ALIGN;
          end
        end

        if (outstanding_up[r] && !outstanding_down[r]) outstanding[r] <= outstanding[r] + 1'b1;
        if (outstanding_down[r] && !outstanding_up[r]) outstanding[r] <= outstanding[r] - 1'b1;
      end
    end
  end

  // arbitration candidates, one cycle behind the state
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      eligible <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        logic [RING_IDX_W-1:0] inflight;
        logic [  RING_IDX_W:0] held;
        inflight = fetch_ptr[r] - head[r];
        held = (RING_IDX_W + 1)'(outstanding[r]) + (RING_IDX_W + 1)'(inflight);
        eligible[r] <= cfg.enable && init_done && cfg.ring[r].enable && !halted[r] &&
            (tail[r] != fetch_ptr[r]) && (held < (RING_IDX_W + 1)'(cfg.ring[r].credit));
      end
    end
  end

  // halt events to the registers, one ring per cycle
  logic [NUM_RINGS-1:0] halt_emit;

  always_comb begin
    halt_emit = '0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) begin
      if (halt_pending[r]) halt_emit = NUM_RINGS'(1) << r;
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      halt_pending <= '0;
      ring_ctrl.halt_event_valid <= 1'b0;
      ring_ctrl.halt_event_ring <= '0;
    end else begin
      halt_pending <= (halt_pending & ~halt_emit) | halt_set;
      ring_ctrl.halt_event_valid <= halt_emit != '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (halt_emit[r]) ring_ctrl.halt_event_ring <= RING_W'(r);
      end
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_state_out
    assign ring_ctrl.head[r] = head[r];
    assign ring_ctrl.tail[r] = tail[r];
    assign ring_ctrl.halted[r] = halted[r];
    assign ring_ctrl.halt_cause[r] = halt_cause[r];
    assign ring_ctrl.outstanding[r] = outstanding[r];
  end

  // accepted descriptors wait for a rid
  logic out_valid;
  logic out_push_ready;

  vgd_ring_out #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(unit_rst_n),
      .push(consume),
      .push_ready(out_push_ready),
      .push_ring(p3_ring),
      .push_desc(p3_desc),
      .push_pasid(p3_ring_pasid),
      .push_irq_enable(p3_irq_enable),
      .push_detail(p3_detail),
      .push_contained(p3_contained),
      .push_phase(p3_phase),
      .count(out_count),
      .pending(out_valid),
      .rid_valid(rid_valid),
      .rid_next(rid_next),
      .rid_take(rid_take),
      .open(open),
      .request(request)
  );

  // observed by the bound checker
  logic [BUFFERS-1:0] buffer_busy_vector;
  logic [BUFFERS-1:0] buffer_done_vector;
  logic release_underflow;
  logic retire_copy_stale;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer_vector
    assign buffer_busy_vector[b] = buffer_busy[b];
    assign buffer_done_vector[b] = buffer_done[b];
  end

  assign release_underflow = release_fire && outstanding[release_rid.data.ring] == '0;
  assign retire_copy_stale = retire_ready &&
      (retire_ring != buffer_ring[retire_ptr] || retire_last != buffer_count[retire_ptr] - 1'b1);

  logic unused_ring;
  assign unused_ring = ^{out_push_ready, stream_offset[BATCH_W-1], rid_free_count, p3_index, mem_rd.r_id, buffer_busy_vector,
                         buffer_done_vector, release_underflow, retire_copy_stale};

  // power manager idle
  // the idle flop needs two quiet cycles in a row, because eligibility follows a doorbell by one
  logic work_now;
  logic work_last;

  assign work_now = !init_done || (|eligible) || fetch_busy || grant_valid || ar_valid ||
      buffers_used != '0 || !pipe_empty || out_valid || request.valid || open.valid ||
      (|halt_pending) || ring_ctrl.halt_event_valid || ring_ctrl.doorbell_valid ||
      ring_ctrl.head_write_valid || ring_ctrl.halt_clear_valid || mem_rd.r_valid ||
      release_rid.valid || halt.valid;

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
