module vgd_sgl_decode
  import vgd_pkg::*;
  import vgd_sgl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slots with a full half at the decode position and no element waiting
    input  logic [SGL_SLOTS-1:0] request,
    output logic [SGL_SLOTS-1:0] busy,

    // slot fields, read in the cycle after the pick
    input decode_fields_t slot_fields[SGL_SLOTS],

    // beat buffer read
    output logic                     buffer_read,
    output logic [BUFFER_ADDR_W-1:0] buffer_addr,
    input  logic [       DATA_W-1:0] buffer_mem_data,
    input  logic [       DATA_W-1:0] buffer_up_data,

    // result of one descriptor
    output logic                         done_valid,
    output logic      [  SGL_SLOT_W-1:0] done_slot,
    output logic                         done_elem_valid,
    output sgl_elem_t                    done_elem,
    output logic                         done_end,
    output logic                         done_free_half,
    output logic                         done_past_end,
    output logic      [DESC_INDEX_W-1:0] done_index,
    output logic      [ REQ_BYTES_W-1:0] done_remaining
);
  localparam int unsigned FIELDS_W = $bits(decode_fields_t);
  localparam int unsigned FETCH_GROUP_W = 16;
  localparam int unsigned FETCH_COPIES = (FIELDS_W + FETCH_GROUP_W - 1) / FETCH_GROUP_W;

  typedef struct packed {
    logic [SGL_SLOT_W-1:0] slot;
    half_t half;
    logic [DESC_INDEX_W-1:0] index;
    logic past_end;
    logic [REQ_BYTES_W-1:0] remaining;
    logic write;
    logic [3:0] lba_shift;
    logic [63:0] va;
  } pass_t;

  // The pick is registered and the slot's fields are selected in the next cycle, to keep the round
  // robin and the 32-way select out of one cycle.
  logic pick_valid;
  logic [SGL_SLOTS-1:0] pick_grant;
  logic [SGL_SLOT_W-1:0] pick_slot;

  vgd_sgl_pick #(
      .WIDTH(SGL_SLOTS)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(1'b1),
      .grant(pick_grant),
      .grant_index(pick_slot),
      .grant_valid(pick_valid)
  );

  // Each group of sixteen field bits reads its own copy of the grant, to hold the fan-out of a select
  // near sixteen. The copies are kept, or synthesis would join them again.
  logic fetch_valid;
  logic [SGL_SLOT_W-1:0] fetch_slot;
  logic [SGL_SLOTS-1:0] fetch_mask;
  (* keep *) logic [SGL_SLOTS-1:0] fetch_grant[FETCH_COPIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      fetch_mask  <= '0;
    end else begin
      fetch_valid <= pick_valid;
      fetch_mask  <= pick_grant;
    end
  end

  always_ff @(posedge clk) begin
    fetch_slot <= pick_slot;
    for (int c = 0; c < FETCH_COPIES; c++) fetch_grant[c] <= pick_grant;
  end

  // fetch
  logic [FIELDS_W-1:0] fetch_bits;
  decode_fields_t fetch_fields;

  always_comb begin
    fetch_bits = '0;
    for (int s = 0; s < SGL_SLOTS; s++) begin
      for (int b = 0; b < FIELDS_W; b++) begin
        fetch_bits[b] = fetch_bits[b] | (fetch_grant[b/FETCH_GROUP_W][s] & slot_fields[s][b]);
      end
    end
  end

  assign fetch_fields = fetch_bits;
  assign buffer_read  = fetch_valid;
  assign buffer_addr  = {fetch_slot, fetch_fields.half_index};

  // read, select, result
  logic read_valid;
  logic select_valid;
  logic result_valid;
  logic [SGL_SLOTS-1:0] read_mask;
  logic [SGL_SLOTS-1:0] select_mask;
  logic [SGL_SLOTS-1:0] result_mask;
  pass_t read_pass;
  pass_t select_pass;
  desc_t select_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      select_valid <= 1'b0;
      result_valid <= 1'b0;
      read_mask    <= '0;
      select_mask  <= '0;
      result_mask  <= '0;
    end else begin
      read_valid   <= fetch_valid;
      select_valid <= read_valid;
      result_valid <= select_valid;
      read_mask    <= fetch_mask;
      select_mask  <= read_mask;
      result_mask  <= select_mask;
    end
  end

  always_ff @(posedge clk) begin
    read_pass <= '{
        slot: fetch_slot,
        half: fetch_fields.half,
        index: fetch_fields.index,
        past_end: fetch_fields.past_end,
        remaining: fetch_fields.remaining,
        write: fetch_fields.write,
        lba_shift: fetch_fields.lba_shift,
        va: fetch_fields.va
    };
    select_pass <= read_pass;
  end

  logic [DATA_W-1:0] read_data;

  assign read_data = read_pass.half.from_up ? buffer_up_data : buffer_mem_data;

  always_ff @(posedge clk) begin
    select_desc <= read_data[read_pass.index*ENTRY_W+:ENTRY_W];
  end

  // decode and cut
  logic closes;
  logic ok;
  logic reaches;
  sgl_elem_t elem;
  logic elem_valid;
  logic ends;
  logic free_half;
  logic past_end;
  logic [DESC_INDEX_W-1:0] next_index;
  logic [REQ_BYTES_W-1:0] remaining;

  assign closes = select_pass.half.segment_end && select_pass.index == select_pass.half.last;
  assign ok = desc_ok(
      select_desc, select_pass.write, select_pass.lba_shift, closes, select_pass.half.segment_last
  );
  assign reaches = {3'b000, select_pass.remaining} <= select_desc.length;

  always_comb begin
    elem = '0;
    elem.slot = select_pass.slot;
    elem_valid = 1'b0;
    ends = 1'b0;
    free_half = 1'b0;
    past_end = select_pass.past_end;
    next_index = select_pass.index;
    remaining = select_pass.remaining;

    if (select_pass.past_end) begin
      elem_valid = 1'b1;
      elem.kind = SGL_ELEM_ERROR;
      elem.status = STATUS_INVALID;
      elem.detail = DETAIL_SGL_LENGTH;
      ends = 1'b1;
    end else begin
      unique case (select_pass.half.content)
        CONTENT_NOT_PRESENT: begin
          elem_valid = 1'b1;
          elem.kind  = SGL_ELEM_NOT_PRESENT;
          elem.addr  = select_pass.va;
          free_half  = 1'b1;
        end
        CONTENT_FAULT: begin
          elem_valid = 1'b1;
          elem.kind = SGL_ELEM_ERROR;
          elem.status = STATUS_TRANSLATION_FAULT;
          ends = 1'b1;
        end
        CONTENT_READ_ERROR: begin
          elem_valid = 1'b1;
          elem.kind = SGL_ELEM_ERROR;
          elem.status = STATUS_SGL_ERROR;
          ends = 1'b1;
        end
        default: begin
          if (!ok) begin
            elem_valid = 1'b1;
            elem.kind = SGL_ELEM_ERROR;
            elem.status = STATUS_INVALID;
            elem.detail = DETAIL_SGL_FORMAT;
            ends = 1'b1;
          end else if (desc_block(select_desc) && select_desc.length != '0) begin
            elem_valid = 1'b1;
            elem.kind = (select_desc.kind == SGL_TYPE_DATA) ? SGL_ELEM_DATA : SGL_ELEM_BUCKET;
            elem.addr = (select_desc.kind == SGL_TYPE_DATA) ? select_desc.addr : '0;
            elem.length = reaches ? 32'(select_pass.remaining) : select_desc.length;
            elem.last = reaches;
            ends = reaches;
            remaining = reaches ? '0 : select_pass.remaining - REQ_BYTES_W'(select_desc.length);
          end

          // a Segment descriptor that passed its checks was presented from the scan
          if (!ends) begin
            if (select_pass.index != select_pass.half.last) next_index = select_pass.index + 1'b1;
            else if (select_pass.half.segment_end && !desc_segment(select_desc)) past_end = 1'b1;
            else free_half = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    done_slot <= select_pass.slot;
    done_elem_valid <= elem_valid;
    done_elem <= elem;
    done_end <= ends;
    done_free_half <= free_half;
    done_past_end <= past_end;
    done_index <= next_index;
    done_remaining <= remaining;
  end

  assign done_valid = result_valid;

  // slots in the pipeline
  assign busy = fetch_mask | read_mask | select_mask | result_mask;
endmodule
