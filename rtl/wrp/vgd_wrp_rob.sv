module vgd_wrp_rob
  import vgd_pkg::*;
#(
    parameter int unsigned BEATS = 128,
    localparam int unsigned INDEX_W = $clog2(BEATS)
) (
    input  logic               clk,
    input  logic               rst_n,
    // allocation in AR order, one read of len + 1 beats; beat k of it sits at index + k (mod BEATS)
    input  logic               alloc_valid,
    output logic               alloc_ready,
    input  logic [ S_ID_W-1:0] alloc_id,
    input  logic [        1:0] alloc_len,
    input  logic               alloc_refused,
    output logic [INDEX_W-1:0] alloc_index,
    // beat results; port 0 memory R, port 1 upstream R, port 2 beats without data (zero data)
    input  logic               fill_valid [3],
    input  logic [INDEX_W-1:0] fill_index [3],
    input  logic [ DATA_W-1:0] fill_data  [2],
    input  logic [        1:0] fill_resp  [3],
    // beats to the inbound router in allocation order
    output logic               beat_valid,
    input  logic               beat_ready,
    output wrp_beat_t          beat,
    output logic               empty
);
  localparam int unsigned COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned READ_BEATS = 4;
  localparam int unsigned FILL_PORTS = 3;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [1:0] {
    SOURCE_MEM  = 2'd0,
    SOURCE_UP   = 2'd1,
    SOURCE_NONE = 2'd2
  } source_e;

  if (BEATS < READ_BEATS) begin : g_too_small
    $error("vgd_wrp_rob: BEATS must hold one read of four beats");
  end

  function automatic logic [INDEX_W-1:0] index_add(logic [INDEX_W-1:0] index,
                                                   logic [2:0] step);
    logic [INDEX_W:0] sum;
    sum = {1'b0, index} + (INDEX_W + 1)'(step);
    if (sum >= (INDEX_W + 1)'(BEATS)) sum = sum - (INDEX_W + 1)'(BEATS);
    return sum[INDEX_W-1:0];
  endfunction

  // per-beat state
  logic [BEATS-1:0] filled;
  source_e source[BEATS];
  logic [1:0] resp[BEATS];
  logic [S_ID_W-1:0] id[BEATS];
  logic last[BEATS];
  logic refused[BEATS];

  // fill register
  logic pending_valid[FILL_PORTS];
  logic [INDEX_W-1:0] pending_index[FILL_PORTS];
  logic [1:0] pending_resp[FILL_PORTS];

  // allocation
  logic [INDEX_W-1:0] tail;
  logic [COUNT_W-1:0] used;
  logic [READ_BEATS-1:0] room;
  logic [INDEX_W-1:0] alloc_slot[READ_BEATS];
  logic [READ_BEATS-1:0] alloc_beats;
  logic alloc_fire;
  logic beat_fire;
  logic [COUNT_W-1:0] used_next;

  // read stage
  logic [INDEX_W-1:0] read_ptr;
  logic [BEATS-1:0] read_select;
  logic read_space;
  logic read_issue;
  logic read_valid;
  source_e read_source;
  logic [S_ID_W-1:0] read_id;
  logic [1:0] read_resp;
  logic read_last;
  logic read_refused;
  logic [DATA_W-1:0] bank_data[2];
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_push_ready;
  logic out_valid;
  wrp_beat_t out_push;

  assign alloc_index = tail;
  assign alloc_ready = room[alloc_len];
  assign alloc_fire = alloc_valid && alloc_ready;
  assign beat_fire = beat_valid && beat_ready;
  assign empty = (used == '0);
  assign beat_valid = out_valid;

  for (genvar k = 0; k < READ_BEATS; k++) begin : g_alloc_slot
    assign alloc_slot[k] = index_add(tail, 3'(k));
  end

  always_comb begin
    case (alloc_len)
      2'd0: alloc_beats = 4'b0001;
      2'd1: alloc_beats = 4'b0011;
      2'd2: alloc_beats = 4'b0111;
      default: alloc_beats = 4'b1111;
    endcase
  end

  always_comb begin
    used_next = used;
    if (alloc_fire) used_next = used_next + COUNT_W'(alloc_len) + 1'b1;
    if (beat_fire) used_next = used_next - 1'b1;
  end

  // room[k]: at least k + 1 beats free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
      used <= '0;
      room <= '1;
    end else begin
      if (alloc_fire) tail <= index_add(tail, {1'b0, alloc_len} + 3'd1);
      used <= used_next;
      for (int unsigned k = 0; k < READ_BEATS; k++) begin
        room[k] <= ({1'b0, used_next} + (COUNT_W + 1)'(k) + 1'b1) <= (COUNT_W + 1)'(BEATS);
      end
    end
  end

  // the fill index comes from the returned ID late in the cycle, so the beat flags are set from
  // this register a cycle after the fill, while the banks are written in the fill cycle
  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < FILL_PORTS; p++) begin
      if (!rst_n) begin
        pending_valid[p] <= 1'b0;
      end else begin
        pending_valid[p] <= fill_valid[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < FILL_PORTS; p++) begin
      if (fill_valid[p]) begin
        pending_index[p] <= fill_index[p];
        pending_resp[p] <= fill_resp[p];
      end
    end
  end

  // allocation fields and beat flags
  for (genvar e = 0; e < BEATS; e++) begin : g_beat
    logic [READ_BEATS-1:0] alloc_hit;
    logic [FILL_PORTS-1:0] fill_hit;

    for (genvar k = 0; k < READ_BEATS; k++) begin : g_alloc_hit
      assign alloc_hit[k] = alloc_fire && alloc_beats[k] && (alloc_slot[k] == INDEX_W'(e));
    end

    for (genvar p = 0; p < FILL_PORTS; p++) begin : g_fill_hit
      assign fill_hit[p] = pending_valid[p] && (pending_index[p] == INDEX_W'(e));
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        filled[e] <= 1'b0;
      end else if (fill_hit != '0) begin
        filled[e] <= 1'b1;
      end else if (read_issue && read_select[e]) begin
        filled[e] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned k = 0; k < READ_BEATS; k++) begin
        if (alloc_hit[k]) begin
          id[e] <= alloc_id;
          last[e] <= (2'(k) == alloc_len);
          refused[e] <= alloc_refused;
        end
      end
      for (int unsigned p = 0; p < FILL_PORTS; p++) begin
        if (fill_hit[p]) begin
          source[e] <= source_e'(p);
          resp[e] <= pending_resp[p];
        end
      end
    end
  end

  // data banks, one per data fill port
  for (genvar b = 0; b < 2; b++) begin : g_bank
    vgd_ram_1r1w #(
        .DEPTH(BEATS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk(clk),
        .write(fill_valid[b]),
        .write_addr(fill_index[b]),
        .write_data(fill_data[b]),
        .read(read_space && !empty),
        .read_addr(read_ptr),
        .read_data(bank_data[b])
    );
  end

  // the read runs one cycle ahead of the output fifo, so a slot is kept for every read in flight
  assign read_space = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(read_valid)
      < (OUT_COUNT_W + 1)'(OUT_DEPTH);

  // the banks and beat fields are read at read_ptr in every cycle with space, to keep the read_ptr
  // mux off the macro enables; only the filled flag, picked by the one-hot read_select, gates the issue
  assign read_issue = read_space && ((filled & read_select) != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      read_select <= BEATS'(1);
      read_valid <= 1'b0;
    end else begin
      if (read_issue) begin
        read_ptr <= index_add(read_ptr, 3'd1);
        read_select <= {read_select[BEATS-2:0], read_select[BEATS-1]};
      end
      read_valid <= read_issue;
    end
  end

  always_ff @(posedge clk) begin
    read_source <= source[read_ptr];
    read_id <= id[read_ptr];
    read_resp <= resp[read_ptr];
    read_last <= last[read_ptr];
    read_refused <= refused[read_ptr];
  end

  // output fifo
  always_comb begin
    out_push.id = read_id;
    out_push.resp = read_resp;
    out_push.last = read_last;
    out_push.refused = read_refused;
    case (read_source)
      SOURCE_MEM: out_push.data = bank_data[0];
      SOURCE_UP: out_push.data = bank_data[1];
      default: out_push.data = '0;
    endcase
  end

  vgd_fifo #(
      .WIDTH($bits(wrp_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_valid),
      .push_ready(out_push_ready),
      .push_data(out_push),
      .pop_valid(out_valid),
      .pop_ready(beat_ready),
      .pop_data(beat),
      .count(out_count)
  );

  // the read credit keeps a fifo slot for every read, so push_ready is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
