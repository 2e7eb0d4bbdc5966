module vgd_sgl
  import vgd_pkg::*;
  import vgd_sgl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.sgl       cfg,
    vgd_sgl_if.walker    walk,
    vgd_xlate_if.client  xlate,
    vgd_stream_if.source release_mem,
    vgd_stream_if.source release_up,
    vgd_axi_rd_if.master mem_rd,
    vgd_axi_rd_if.master up_rd,

    output logic idle
);
  // reset, registered at the unit boundary
  logic unit_rst_n;
  logic running;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      .running(running)
  );

  // slot registers
  logic [SGL_SLOTS-1:0] used;
  logic [SGL_SLOTS-1:0] finished;
  logic [DRIVE_W-1:0] drive[SGL_SLOTS];
  logic [PASID_W-1:0] pasid[SGL_SLOTS];
  logic write[SGL_SLOTS];
  logic [3:0] lba_shift[SGL_SLOTS];

  // reading side
  read_state_e read_state[SGL_SLOTS];
  logic [63:0] read_va[SGL_SLOTS];
  logic [SGL_SEG_BYTES_W-1:0] read_bytes[SGL_SLOTS];
  logic read_segment_last[SGL_SLOTS];
  logic [REQ_BYTES_W-1:0] read_remaining[SGL_SLOTS];
  logic [SGL_SLOTS-1:0] fresh;
  logic [SGL_SLOTS-1:0] read_half;
  logic [SGL_SLOTS-1:0] lookup_open;
  logic [SGL_SLOTS-1:0] read_open;
  logic [SGL_SLOTS-1:0] lookup_half;

  // buffer halves
  half_state_e half_state[SGL_SLOTS][HALVES];
  half_t half[SGL_SLOTS][HALVES];

  // decoding side
  logic [SGL_SLOTS-1:0] decode_half;
  logic [DESC_INDEX_W-1:0] decode_index[SGL_SLOTS];
  logic [SGL_SLOTS-1:0] decode_fresh;
  logic [SGL_SLOTS-1:0] past_end;
  logic [SGL_SLOTS-1:0] decode_end;
  logic [REQ_BYTES_W-1:0] decode_remaining[SGL_SLOTS];
  logic [SGL_SLOTS-1:0] decode_busy;

  // elements waiting for a take
  logic [SGL_SLOTS-1:0] order_valid;
  sgl_elem_t order_elem[SGL_SLOTS];
  logic [SGL_SLOTS-1:0] ahead_valid;
  logic [63:0] ahead_addr[SGL_SLOTS];
  logic [SGL_SEG_BYTES_W-1:0] ahead_bytes[SGL_SLOTS];
  logic ahead_last[SGL_SLOTS];

  // beat geometry at the read position
  logic [DESC_INDEX_W-1:0] geometry_first[SGL_SLOTS];
  logic [DESC_INDEX_W:0] geometry_count[SGL_SLOTS];
  logic geometry_end[SGL_SLOTS];

  for (genvar s = 0; s < SGL_SLOTS; s++) begin : g_geometry
    logic [8:0] left;
    logic [DESC_INDEX_W:0] room;
    assign left = read_bytes[s][SGL_SEG_BYTES_W-1:4];
    assign geometry_first[s] = read_va[s][BEAT_SHIFT-1:4];
    assign room = (DESC_INDEX_W + 1)'(DESC_PER_BEAT) - {1'b0, geometry_first[s]};
    assign geometry_end[s] = left <= 9'(room);
    assign geometry_count[s] = geometry_end[s] ? (DESC_INDEX_W + 1)'(left) : room;
  end

  // lookups and reads
  logic [SGL_SLOTS-1:0] lookup_request;
  logic lookup_go;
  logic [SGL_SLOTS-1:0] lookup_grant;
  logic [SGL_SLOT_W-1:0] lookup_slot;
  logic answer_valid;
  logic [SGL_SLOT_W-1:0] answer_slot;
  xlate_result_e answer_result;
  logic answer_up;
  logic read_busy;

  for (genvar s = 0; s < SGL_SLOTS; s++) begin : g_lookup_request
    assign lookup_request[s] = used[s] && !finished[s] && read_state[s] == READ_READY
        && half_state[s][read_half[s]] == HALF_FREE;
  end

  vgd_sgl_read u_read (
      .clk(clk),
      .rst_n(unit_rst_n),
      .hbm_base(cfg.hbm_base),
      .hbm_limit(cfg.hbm_limit),
      .request(lookup_request),
      .lookup_go(lookup_go),
      .lookup_grant(lookup_grant),
      .lookup_slot(lookup_slot),
      .lookup_vpn(read_va[lookup_slot][63:PAGE_SHIFT]),
      .lookup_pasid(pasid[lookup_slot]),
      .lookup_fresh(fresh[lookup_slot]),
      .xlate_req_valid(xlate.req_valid),
      .xlate_req_ready(xlate.req_ready),
      .xlate_req(xlate.req),
      .xlate_rsp_valid(xlate.rsp_valid),
      .xlate_rsp(xlate.rsp),
      .answer_valid(answer_valid),
      .answer_slot(answer_slot),
      .answer_result(answer_result),
      .answer_up(answer_up),
      .answer_vpn(read_va[answer_slot][63:PAGE_SHIFT]),
      .answer_line(read_va[answer_slot][PAGE_SHIFT-1:BEAT_SHIFT]),
      .answer_half(lookup_half[answer_slot]),
      .answer_discard(finished[answer_slot]),
      .mem_ar_valid(mem_rd.ar_valid),
      .mem_ar_ready(mem_rd.ar_ready),
      .mem_ar_id(mem_rd.ar_id),
      .mem_ar_addr(mem_rd.ar_addr),
      .mem_r_valid(mem_rd.r_valid),
      .mem_r_id(mem_rd.r_id),
      .up_ar_valid(up_rd.ar_valid),
      .up_ar_ready(up_rd.ar_ready),
      .up_ar_id(up_rd.ar_id),
      .up_ar_addr(up_rd.ar_addr),
      .up_r_valid(up_rd.r_valid),
      .up_r_id(up_rd.r_id),
      .release_mem_valid(release_mem.valid),
      .release_mem_ready(release_mem.ready),
      .release_mem_epoch(release_mem.data),
      .release_up_valid(release_up.valid),
      .release_up_ready(release_up.ready),
      .release_up_epoch(release_up.data),
      .busy(read_busy)
  );

  assign mem_rd.ar_len  = '0;
  assign mem_rd.ar_size = SIZE_W'(BEAT_SHIFT);
  assign mem_rd.ar_user = '0;
  assign up_rd.ar_len   = '0;
  assign up_rd.ar_size  = SIZE_W'(BEAT_SHIFT);
  assign up_rd.ar_user  = AT_TRANSLATED;

  // beat buffer, one bank per port because both may return a beat in the same cycle
  logic buffer_read;
  logic [BUFFER_ADDR_W-1:0] buffer_addr;
  logic [DATA_W-1:0] buffer_mem_data;
  logic [DATA_W-1:0] buffer_up_data;

  vgd_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(DATA_W)
  ) u_buffer_mem (
      .clk(clk),
      .write(mem_rd.r_valid),
      .write_addr(mem_rd.r_id),
      .write_data(mem_rd.r_data),
      .read(buffer_read),
      .read_addr(buffer_addr),
      .read_data(buffer_mem_data)
  );

  vgd_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(DATA_W)
  ) u_buffer_up (
      .clk(clk),
      .write(up_rd.r_valid),
      .write_addr(up_rd.r_id),
      .write_data(up_rd.r_data),
      .read(buffer_read),
      .read_addr(buffer_addr),
      .read_data(buffer_up_data)
  );

  // beat scans, one per port
  localparam int unsigned SCANS = 2;
  logic beat_valid[SCANS];
  logic [SGL_SLOT_W-1:0] beat_slot[SCANS];
  logic beat_half[SCANS];
  logic scan_valid[SCANS];
  logic [SGL_SLOT_W-1:0] remaining_slot[SCANS];
  logic [SGL_SLOT_W-1:0] scan_slot[SCANS];
  logic scan_half[SCANS];
  logic scan_error[SCANS];
  logic scan_ok[SCANS];
  logic scan_segment_end[SCANS];
  logic [REQ_BYTES_W-1:0] scan_remaining[SCANS];
  logic scan_left[SCANS];
  logic scan_ahead[SCANS];
  logic [63:0] scan_segment_addr[SCANS];
  logic [SGL_SEG_BYTES_W-1:0] scan_segment_bytes[SCANS];
  logic scan_segment_last[SCANS];
  logic scan_busy[SCANS];

  assign beat_valid[0] = mem_rd.r_valid;
  assign beat_slot[0]  = mem_rd.r_id[CLIENT_ID_W-1:1];
  assign beat_half[0]  = mem_rd.r_id[0];
  assign beat_valid[1] = up_rd.r_valid;
  assign beat_slot[1]  = up_rd.r_id[CLIENT_ID_W-1:1];
  assign beat_half[1]  = up_rd.r_id[0];

  for (genvar p = 0; p < SCANS; p++) begin : g_scan
    vgd_sgl_scan u_scan (
        .clk(clk),
        .rst_n(unit_rst_n),
        .beat_valid(beat_valid[p]),
        .beat_slot(beat_slot[p]),
        .beat_half(beat_half[p]),
        .beat_data(p == 0 ? mem_rd.r_data : up_rd.r_data),
        .beat_resp(p == 0 ? mem_rd.r_resp : up_rd.r_resp),
        .beat_geometry(half[beat_slot[p]][beat_half[p]]),
        .beat_write(write[beat_slot[p]]),
        .beat_lba_shift(lba_shift[beat_slot[p]]),
        .remaining_slot(remaining_slot[p]),
        .remaining_before(read_remaining[remaining_slot[p]]),
        .done_valid(scan_valid[p]),
        .done_slot(scan_slot[p]),
        .done_half(scan_half[p]),
        .done_error(scan_error[p]),
        .done_ok(scan_ok[p]),
        .done_segment_end(scan_segment_end[p]),
        .done_remaining(scan_remaining[p]),
        .done_left(scan_left[p]),
        .done_ahead(scan_ahead[p]),
        .done_segment_addr(scan_segment_addr[p]),
        .done_segment_bytes(scan_segment_bytes[p]),
        .done_segment_last(scan_segment_last[p]),
        .busy(scan_busy[p])
    );
  end

  // in-order decode
  logic [SGL_SLOTS-1:0] decode_request;
  logic done_valid;
  logic [SGL_SLOT_W-1:0] done_slot;
  logic done_elem_valid;
  sgl_elem_t done_elem;
  logic done_end;
  logic done_free_half;
  logic done_past_end;
  logic [DESC_INDEX_W-1:0] done_index;
  logic [REQ_BYTES_W-1:0] done_remaining;
  decode_fields_t decode_fields[SGL_SLOTS];

  for (genvar s = 0; s < SGL_SLOTS; s++) begin : g_decode_request
    assign decode_request[s] = used[s] && !finished[s] && !decode_end[s] && !order_valid[s] && !decode_busy[s]
        && half_state[s][decode_half[s]] == HALF_FULL;
  end

  // The decode reads these a cycle after its pick. They hold meanwhile, because the slot is busy, and
  // the address of a NOT_PRESENT half moves only after a resume, which follows the take of its element.
  for (genvar s = 0; s < SGL_SLOTS; s++) begin : g_decode_fields
    half_t next_half;
    assign next_half = half[s][decode_half[s]];
    assign decode_fields[s] = '{
            half_index: decode_half[s],
            half: next_half,
            index: decode_fresh[s] ? next_half.first : decode_index[s],
            past_end: past_end[s],
            remaining: decode_remaining[s],
            write: write[s],
            lba_shift: lba_shift[s],
            va: read_va[s]
        };
  end

  vgd_sgl_decode u_decode (
      .clk(clk),
      .rst_n(unit_rst_n),
      .request(decode_request),
      .busy(decode_busy),
      .slot_fields(decode_fields),
      .buffer_read(buffer_read),
      .buffer_addr(buffer_addr),
      .buffer_mem_data(buffer_mem_data),
      .buffer_up_data(buffer_up_data),
      .done_valid(done_valid),
      .done_slot(done_slot),
      .done_elem_valid(done_elem_valid),
      .done_elem(done_elem),
      .done_end(done_end),
      .done_free_half(done_free_half),
      .done_past_end(done_past_end),
      .done_index(done_index),
      .done_remaining(done_remaining)
  );

  // slot updates
  logic [SGL_SLOTS-1:0] release_slot;
  logic [SGL_SLOTS-1:0] used_next;
  logic [SGL_SLOTS-1:0] order_next;
  logic [SGL_SLOTS-1:0] ahead_next;

  for (genvar s = 0; s < SGL_SLOTS; s++) begin : g_slot
    logic start_here;
    logic segment_here;
    logic take_here;
    logic resume_here;
    logic finish_here;
    logic lookup_here;
    logic answer_here;
    logic decode_here;
    logic scan_here[SCANS];

    assign start_here = walk.start_valid && walk.start.slot == SGL_SLOT_W'(s);
    assign segment_here = walk.segment_valid && walk.segment.slot == SGL_SLOT_W'(s);
    assign take_here = walk.take_valid && walk.take_slot == SGL_SLOT_W'(s);
    assign resume_here = walk.resume_valid && walk.resume_slot == SGL_SLOT_W'(s);
    assign finish_here = walk.finish_valid && walk.finish_slot == SGL_SLOT_W'(s);
    // the pick's one-hot grant, to keep its index encoder and a compare out of the slot's updates
    assign lookup_here = lookup_go && lookup_grant[s];
    assign answer_here = answer_valid && answer_slot == SGL_SLOT_W'(s);
    assign decode_here = done_valid && done_slot == SGL_SLOT_W'(s) && !finished[s];
    for (genvar p = 0; p < SCANS; p++) begin : g_scan_here
      assign scan_here[p] = scan_valid[p] && scan_slot[p] == SGL_SLOT_W'(s);
    end

    assign release_slot[s] = used[s] && finished[s] && !lookup_open[s] && !read_open[s] && !decode_busy[s];
    assign used_next[s] = start_here || (used[s] && !release_slot[s]);

    // the element registers; a finish clears them, and nothing refills a finished slot
    always_comb begin
      order_next[s] = order_valid[s];
      ahead_next[s] = ahead_valid[s];
      if (take_here) begin
        if (ahead_valid[s]) ahead_next[s] = 1'b0;
        else order_next[s] = 1'b0;
      end
      if (decode_here && done_elem_valid) order_next[s] = 1'b1;
      for (int p = 0; p < SCANS; p++) begin
        if (scan_here[p] && scan_ahead[p] && !finished[s]) ahead_next[s] = 1'b1;
      end
      if (finish_here || finished[s] || start_here) begin
        order_next[s] = 1'b0;
        ahead_next[s] = 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!unit_rst_n) begin
        used[s] <= 1'b0;
        finished[s] <= 1'b0;
        read_state[s] <= READ_STOP;
        fresh[s] <= 1'b0;
        read_half[s] <= 1'b0;
        lookup_open[s] <= 1'b0;
        read_open[s] <= 1'b0;
        lookup_half[s] <= 1'b0;
        for (int h = 0; h < HALVES; h++) half_state[s][h] <= HALF_FREE;
        decode_half[s] <= 1'b0;
        decode_fresh[s] <= 1'b1;
        past_end[s] <= 1'b0;
        decode_end[s] <= 1'b1;
        order_valid[s] <= 1'b0;
        ahead_valid[s] <= 1'b0;
      end else begin
        used[s] <= used_next[s];
        order_valid[s] <= order_next[s];
        ahead_valid[s] <= ahead_next[s];

        if (start_here) begin
          finished[s] <= 1'b0;
          read_state[s] <= READ_WAIT_SEGMENT;
          fresh[s] <= 1'b0;
          read_half[s] <= 1'b0;
          for (int h = 0; h < HALVES; h++) half_state[s][h] <= HALF_FREE;
          decode_half[s] <= 1'b0;
          decode_fresh[s] <= 1'b1;
          past_end[s] <= 1'b0;
          decode_end[s] <= 1'b0;
        end

        if (segment_here && !finished[s]) read_state[s] <= READ_READY;

        if (resume_here && !finished[s]) begin
          read_state[s] <= READ_READY;
          fresh[s] <= 1'b1;
        end

        if (lookup_here) begin
          read_state[s] <= READ_BUSY;
          fresh[s] <= 1'b0;
          lookup_open[s] <= 1'b1;
          lookup_half[s] <= read_half[s];
          read_half[s] <= !read_half[s];
          half_state[s][read_half[s]] <= HALF_BUSY;
        end

        if (answer_here) begin
          lookup_open[s] <= 1'b0;
          if (!finished[s]) begin
            unique case (answer_result)
              XLATE_HIT: read_open[s] <= 1'b1;
              XLATE_NOT_PRESENT: begin
                read_state[s] <= READ_WAIT_RESUME;
                half_state[s][lookup_half[s]] <= HALF_FULL;
              end
              default: begin
                read_state[s] <= READ_STOP;
                half_state[s][lookup_half[s]] <= HALF_FULL;
              end
            endcase
          end
        end

        for (int p = 0; p < SCANS; p++) begin
          if (scan_here[p]) begin
            read_open[s] <= 1'b0;
            if (!finished[s]) begin
              half_state[s][scan_half[p]] <= HALF_FULL;
              if (scan_error[p] || !scan_ok[p] || !scan_left[p]) read_state[s] <= READ_STOP;
              else if (!scan_segment_end[p]) read_state[s] <= READ_READY;
              else if (scan_ahead[p]) read_state[s] <= READ_WAIT_SEGMENT;
              else read_state[s] <= READ_STOP;
            end
          end
        end

        if (decode_here) begin
          decode_end[s] <= done_end;
          past_end[s] <= done_past_end;
          decode_index[s] <= done_index;
          decode_fresh[s] <= done_free_half;
          if (done_free_half) begin
            half_state[s][decode_half[s]] <= HALF_FREE;
            decode_half[s] <= !decode_half[s];
          end
        end

        if (finish_here) begin
          finished[s]   <= 1'b1;
          read_state[s] <= READ_STOP;
          decode_end[s] <= 1'b1;
        end
      end
    end

    // slot fields without reset
    always_ff @(posedge clk) begin
      if (start_here) begin
        drive[s] <= walk.start.drive;
        pasid[s] <= walk.start.pasid;
        write[s] <= walk.start.write;
        lba_shift[s] <= walk.start.lba_shift;
        read_remaining[s] <= walk.start.length;
        decode_remaining[s] <= walk.start.length;
      end

      if (segment_here) begin
        read_va[s] <= walk.segment.va;
        read_bytes[s] <= walk.segment.bytes;
        read_segment_last[s] <= walk.segment.last;
      end

      if (lookup_here) begin
        half[s][read_half[s]] <= '{
            content: CONTENT_BEAT,
            first: geometry_first[s],
            last: DESC_INDEX_W'(geometry_first[s] + DESC_INDEX_W'(geometry_count[s] - 1'b1)),
            segment_end: geometry_end[s],
            segment_last: read_segment_last[s],
            ahead: 1'b0,
            from_up: 1'b0
        };
      end

      // the cursor moves once the read is issued; a beat not present is read again after resume
      if (answer_here && !finished[s]) begin
        unique case (answer_result)
          XLATE_HIT: begin
            read_va[s] <= {read_va[s][63:BEAT_SHIFT] + 1'b1, BEAT_SHIFT'(0)};
            read_bytes[s] <= read_bytes[s] - SGL_SEG_BYTES_W'({geometry_count[s], 4'h0});
            half[s][lookup_half[s]].from_up <= answer_up;
          end
          XLATE_NOT_PRESENT: half[s][lookup_half[s]].content <= CONTENT_NOT_PRESENT;
          default: half[s][lookup_half[s]].content <= CONTENT_FAULT;
        endcase
      end

      for (int p = 0; p < SCANS; p++) begin
        if (scan_here[p] && !finished[s]) begin
          read_remaining[s] <= scan_remaining[p];
          if (scan_error[p]) half[s][scan_half[p]].content <= CONTENT_READ_ERROR;
          half[s][scan_half[p]].ahead <= scan_ahead[p];
          if (scan_ahead[p]) begin
            ahead_addr[s]  <= scan_segment_addr[p];
            ahead_bytes[s] <= scan_segment_bytes[p];
            ahead_last[s]  <= scan_segment_last[p];
          end
        end
      end

      if (decode_here) begin
        decode_remaining[s] <= done_remaining;
        if (done_elem_valid) order_elem[s] <= done_elem;
      end
    end
  end

  // element of a take, the Segment presented ahead first
  always_ff @(posedge clk) begin
    if (!unit_rst_n) walk.elem_valid <= 1'b0;
    else walk.elem_valid <= walk.take_valid;
  end

  always_ff @(posedge clk) begin
    if (walk.take_valid) begin
      if (ahead_valid[walk.take_slot]) begin
        walk.elem <= '{
            slot: walk.take_slot,
            kind: SGL_ELEM_SEGMENT,
            addr: ahead_addr[walk.take_slot],
            length: 32'(ahead_bytes[walk.take_slot]),
            last: ahead_last[walk.take_slot],
            status: '0,
            detail: '0
        };
      end else begin
        walk.elem <= order_elem[walk.take_slot];
      end
    end
  end

  // walker state toward the splitter
  logic [DRIVE_COUNT_W-1:0] drive_count[NUM_DRIVES];
  logic [DRIVE_COUNT_W-1:0] drive_next [NUM_DRIVES];

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      walk.slot_free  <= '0;
      walk.elem_ready <= '0;
      walk.drive_full <= '0;
      for (int d = 0; d < NUM_DRIVES; d++) drive_count[d] <= '0;
    end else begin
      walk.slot_free  <= running ? ~used_next : '0;
      walk.elem_ready <= order_next | ahead_next;
      for (int d = 0; d < NUM_DRIVES; d++) begin
        drive_count[d] <= drive_next[d];
        walk.drive_full[d] <= drive_next[d] >= DRIVE_COUNT_W'(SGL_DRIVE_SLOTS);
      end
    end
  end

  // several slots of a drive can drain in one cycle
  for (genvar d = 0; d < NUM_DRIVES; d++) begin : g_drive
    logic [SGL_SLOTS-1:0] leaving;
    logic arriving;

    for (genvar s = 0; s < SGL_SLOTS; s++) begin : g_leaving
      assign leaving[s] = release_slot[s] && drive[s] == DRIVE_W'(d);
    end

    assign arriving = walk.start_valid && walk.start.drive == DRIVE_W'(d);
    assign drive_next[d] = drive_count[d] + DRIVE_COUNT_W'(arriving) - DRIVE_COUNT_W'($countones(leaving));
  end

  // power manager idle
  logic work_now;
  logic work_last;

  assign work_now = used != '0 || read_busy || decode_busy != '0 || scan_busy[0] || scan_busy[1]
      || walk.start_valid || walk.segment_valid || walk.take_valid || walk.resume_valid || walk.finish_valid
      || walk.elem_valid || xlate.rsp_valid || mem_rd.r_valid || up_rd.r_valid;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      work_last <= 1'b1;
      idle <= 1'b0;
    end else begin
      work_last <= work_now;
      idle <= !work_now && !work_last;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{mem_rd.r_last, up_rd.r_last};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
