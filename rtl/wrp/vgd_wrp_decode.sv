module vgd_wrp_decode
  import vgd_pkg::*;
  import vgd_wrp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic       tag_write_valid,
    input tag_write_t tag_write,

    input  logic      read_valid,
    output logic      read_ready,
    input  wrp_read_t read,

    // reorder buffer allocation
    output logic                   alloc_valid,
    input  logic                   alloc_ready,
    output logic [     S_ID_W-1:0] alloc_id,
    output logic [            1:0] alloc_len,
    output logic                   alloc_refused,
    input  logic [ROB_INDEX_W-1:0] alloc_index,

    // pieces to translate
    output logic   piece_valid,
    input  logic   piece_ready,
    output piece_t piece,

    // beats without data, refused or discarded
    input  logic                   empty_allow,
    output logic                   empty_valid,
    output logic [ROB_INDEX_W-1:0] empty_index,
    output logic [            1:0] empty_resp,

    output logic idle
);
  localparam int unsigned COPY_W = $bits(command_copy_t);
  localparam int unsigned RANGE_W = WINDOW_SHIFT + 1;

  // tag table copy
  command_copy_t copy_write;
  command_copy_t copy_read;
  logic read_take;

  assign copy_write.opcode = tag_write.entry.opcode;
  assign copy_write.va = tag_write.entry.va;
  assign copy_write.length = tag_write.entry.length;
  assign copy_write.pasid = tag_write.entry.pasid;
  assign copy_write.page_size = tag_write.entry.page_size;
  assign copy_write.generation = tag_write.entry.generation;

  assign read_take = read_valid && read_ready;

  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(COPY_W)
  ) u_table (
      .clk(clk),
      .write(tag_write_valid),
      .write_addr(tag_write.tag),
      .write_data(copy_write),
      .read(read_take),
      .read_addr(read.tag),
      .read_data(copy_read)
  );

  // check stage
  logic check_valid;
  wrp_read_t check;
  logic bypass_hit;
  command_copy_t bypass_entry;
  command_copy_t command;
  logic check_go;

  // a table write in the cycle of the read is seen by the read
  always_ff @(posedge clk) begin
    if (!rst_n) check_valid <= 1'b0;
    else if (read_take) check_valid <= 1'b1;
    else if (check_go) check_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      check <= read;
      bypass_hit <= tag_write_valid && tag_write.tag == read.tag;
      bypass_entry <= copy_write;
    end
  end

  assign command = bypass_hit ? bypass_entry : copy_read;

  logic aligned;
  logic is_write;
  logic [RANGE_W-1:0] range_first;
  logic [RANGE_W-1:0] range_end;
  logic [RANGE_W-1:0] burst_end;
  logic in_range;
  logic refused;

  // burst inside [va, va + length) of the window
  assign aligned = check.offset[BEAT_SHIFT-1:0] == '0;
  assign is_write = command.opcode == OPCODE_WRITE;
  assign range_first = RANGE_W'(command.va[WINDOW_SHIFT-1:0]);
  assign range_end = range_first + RANGE_W'(command.length);
  assign burst_end = RANGE_W'(check.offset) + ((RANGE_W'(check.len) + 1'b1) << BEAT_SHIFT);
  assign in_range = (RANGE_W'(check.offset) >= range_first) && (burst_end <= range_end);
  assign refused = !aligned || !is_write || !in_range;

  // piece generator, one beat per cycle
  logic gen_valid;
  logic [ROB_INDEX_W-1:0] gen_index;
  logic [1:0] gen_len;
  logic [1:0] gen_beat;
  logic gen_empty;
  logic [1:0] gen_resp;
  wrp_read_t gen_read;
  command_copy_t gen_command;
  logic gen_step;
  logic gen_done;
  logic gen_free;

  assign gen_step = gen_valid && (gen_empty ? empty_allow : piece_ready);
  assign gen_done = gen_step && gen_beat == gen_len;
  assign gen_free = !gen_valid || gen_done;

  assign alloc_valid = check_valid && gen_free;
  assign alloc_id = check.id;
  assign alloc_len = check.len;
  assign alloc_refused = refused;
  assign check_go = alloc_valid && alloc_ready;

  assign read_ready = running && (!check_valid || check_go);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_valid <= 1'b0;
      gen_beat  <= '0;
    end else if (check_go) begin
      gen_valid <= 1'b1;
      gen_beat  <= '0;
    end else if (gen_done) begin
      gen_valid <= 1'b0;
    end else if (gen_step) begin
      gen_beat <= gen_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (check_go) begin
      gen_index <= alloc_index;
      gen_len <= check.len;
      gen_empty <= refused || check.discard;
      gen_resp <= refused ? RESP_SLVERR : RESP_OKAY;
      gen_read <= check;
      gen_command <= command;
    end
  end

  // piece address
  logic [WINDOW_SHIFT-BEAT_SHIFT-1:0] piece_line;

  assign piece_line = gen_read.offset[WINDOW_SHIFT-1:BEAT_SHIFT] + (WINDOW_SHIFT - BEAT_SHIFT)'(gen_beat);

  assign piece_valid = gen_valid && !gen_empty;
  assign piece.beat.index = gen_index + ROB_INDEX_W'(gen_beat);
  assign piece.beat.cid.generation = gen_command.generation;
  assign piece.beat.cid.tag = gen_read.tag;
  assign piece.stream = gen_read.stream;
  assign piece.pasid = gen_command.pasid;
  assign piece.vpn = {gen_command.va[ADDR_W-1:WINDOW_SHIFT], piece_line[WINDOW_SHIFT-BEAT_SHIFT-1:LINE_W]};
  assign piece.page_size = gen_command.page_size;
  assign piece.line = piece_line[LINE_W-1:0];

  assign empty_valid = gen_valid && gen_empty && empty_allow;
  assign empty_index = gen_index + ROB_INDEX_W'(gen_beat);
  assign empty_resp = gen_resp;

  assign idle = !check_valid && !gen_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{gen_read.id, gen_read.len, gen_read.discard, gen_read.offset[BEAT_SHIFT-1:0],
                           gen_command.opcode, gen_command.length, gen_command.va[WINDOW_SHIFT-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
