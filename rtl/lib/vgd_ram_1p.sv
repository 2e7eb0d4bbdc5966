module vgd_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned MACRO_LIMIT = 4096;
  localparam int unsigned NUM_KINDS = 7;

  // macro kinds: depth and width of each one-port macro of the PDK, chosen for the fewest
  // macros and then the fewest bits
  localparam int unsigned KIND_DEPTH[NUM_KINDS] = '{256, 64, 256, 256, 256, 2048, 128};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{256, 256, 128, 64, 32, 39, 64};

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
      if (enable) begin
        if (write) storage[addr] <= write_data;
        else read_data <= storage[addr];
      end
    end
  end else begin : g_macros
    logic [PADDED_W-1:0] padded_write;
    logic [PADDED_W-1:0] row_read[ROWS];
    logic [ROW_W-1:0] row;
    logic [MACRO_ADDR_W-1:0] macro_addr;

    assign padded_write = PADDED_W'(write_data);
    if (ADDR_W >= MACRO_ADDR_W) begin : g_wide_addr
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_narrow_addr
      assign macro_addr = MACRO_ADDR_W'(addr);
    end
    if (ROWS > 1) begin : g_row
      logic [ROW_W-1:0] read_row;

      assign row = ROW_W'(addr[ADDR_W-1:MACRO_ADDR_W]);

      // row of the last read selects the output
      always_ff @(posedge clk) begin
        if (enable && !write) read_row <= row;
      end

      // a row number past the last row comes only from an address past DEPTH, which is never read
      assign read_data = (32'(read_row) < ROWS) ? WIDTH'(row_read[read_row]) : '0;
    end else begin : g_one_row
      assign row = '0;
      assign read_data = WIDTH'(row_read[0]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic select;
      assign select = enable && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        logic [MACRO_WIDTH-1:0] slice_write;
        logic [MACRO_WIDTH-1:0] slice_read;
        assign slice_write = padded_write[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_read[r][c*MACRO_WIDTH+:MACRO_WIDTH] = slice_read;

        if (KIND == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write),
              .addr_in(macro_addr),
              .wd_in(slice_write),
              .rd_out(slice_read)
          );
        end else if (KIND == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write),
              .addr_in(macro_addr),
              .wd_in(slice_write),
              .rd_out(slice_read)
          );
        end else if (KIND == 2) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write),
              .addr_in(macro_addr),
              .wd_in(slice_write),
              .rd_out(slice_read)
          );
        end else if (KIND == 3) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write),
              .addr_in(macro_addr),
              .wd_in(slice_write),
              .rd_out(slice_read)
          );
        end else if (KIND == 4) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write),
              .addr_in(macro_addr),
              .wd_in(slice_write),
              .rd_out(slice_read)
          );
        end else if (KIND == 5) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write),
              .addr_in(macro_addr),
              .wd_in(slice_write),
              .rd_out(slice_read)
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(select),
              .we_in(write),
              .addr_in(macro_addr),
              .wd_in(slice_write),
              .rd_out(slice_read)
          );
        end
      end
    end
  end
endmodule
