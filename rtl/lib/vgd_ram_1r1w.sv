module vgd_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [        WIDTH-1:0] read_data
);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned MACRO_LIMIT = 4096;
  localparam int unsigned NUM_KINDS = 3;

  // macro kinds: depth and width of each register-file macro of the PDK, chosen for the fewest
  // macros and then the fewest bits
  localparam int unsigned KIND_DEPTH[NUM_KINDS] = '{64, 128, 32};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{64, 64, 46};

  function automatic int unsigned pick_kind();
    int unsigned best = 0;
    longint unsigned best_tiles = 64'hffff_ffff_ffff_ffff;
    longint unsigned best_bits = 64'hffff_ffff_ffff_ffff;
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      longint unsigned kind_depth = longint'(KIND_DEPTH[k]);
      longint unsigned kind_width = longint'(KIND_WIDTH[k]);
      longint unsigned rows = (longint'(DEPTH) + kind_depth - 1) / kind_depth;
      longint unsigned columns = (longint'(WIDTH) + kind_width - 1) / kind_width;
      longint unsigned tiles = rows * columns;
      longint unsigned bits = tiles * kind_depth * kind_width;
      if (tiles < best_tiles || (tiles == best_tiles && bits < best_bits)) begin
        best = k;
        best_tiles = tiles;
        best_bits = bits;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = (DEPTH * WIDTH) > MACRO_LIMIT;
  localparam int unsigned KIND = pick_kind();
  localparam int unsigned MACRO_DEPTH = KIND_DEPTH[KIND];
  localparam int unsigned MACRO_WIDTH = KIND_WIDTH[KIND];
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (write) storage[write_addr] <= write_data;
    end

    // a read of the address being written returns the old contents
    always_ff @(posedge clk) begin
      if (read) read_data <= storage[read_addr];
    end
  end else begin : g_macros
    logic [PADDED_W-1:0] padded_write;
    logic [PADDED_W-1:0] row_read[ROWS];
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;

    assign padded_write = PADDED_W'(write_data);
    if (ADDR_W >= MACRO_ADDR_W) begin : g_wide_addr
      assign macro_write_addr = write_addr[MACRO_ADDR_W-1:0];
      assign macro_read_addr  = read_addr[MACRO_ADDR_W-1:0];
    end else begin : g_narrow_addr
      assign macro_write_addr = MACRO_ADDR_W'(write_addr);
      assign macro_read_addr  = MACRO_ADDR_W'(read_addr);
    end
    if (ROWS > 1) begin : g_row
      logic [ROW_W-1:0] last_read_row;

      assign write_row = ROW_W'(write_addr[ADDR_W-1:MACRO_ADDR_W]);
      assign read_row  = ROW_W'(read_addr[ADDR_W-1:MACRO_ADDR_W]);

      // row of the last read selects the output
      always_ff @(posedge clk) begin
        if (read) last_read_row <= read_row;
      end

      // a row number past the last row comes only from an address past DEPTH, which is never read
      assign read_data = (32'(last_read_row) < ROWS) ? WIDTH'(row_read[last_read_row]) : '0;
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
      assign read_data = WIDTH'(row_read[0]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic write_select;
      logic read_select;
      assign write_select = write && (write_row == ROW_W'(r));
      assign read_select  = read && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        logic [MACRO_WIDTH-1:0] slice_write;
        logic [MACRO_WIDTH-1:0] slice_read;
        assign slice_write = padded_write[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_read[r][c*MACRO_WIDTH+:MACRO_WIDTH] = slice_read;

        if (KIND == 0) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(read_select),
              .wen_in(write_select),
              .raddr_in(macro_read_addr),
              .waddr_in(macro_write_addr),
              .wdata_in(slice_write),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rdata_out(slice_read)
          );
        end else if (KIND == 1) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(read_select),
              .wen_in(write_select),
              .raddr_in(macro_read_addr),
              .waddr_in(macro_write_addr),
              .wdata_in(slice_write),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rdata_out(slice_read)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(read_select),
              .wen_in(write_select),
              .raddr_in(macro_read_addr),
              .waddr_in(macro_write_addr),
              .wdata_in(slice_write),
              .wmask_in({MACRO_WIDTH{1'b1}}),
              .rdata_out(slice_read)
          );
        end
      end
    end
  end
endmodule
