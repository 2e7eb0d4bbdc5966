module vgd_split_store
  import vgd_pkg::*;
  import vgd_split_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic             context_write,
    input  logic [RID_W-1:0] context_write_rid,
    input  context_t         context_write_data,
    input  logic             context_read,
    input  logic [RID_W-1:0] context_read_rid,
    output context_t         context_data,

    input  logic               lookup_write,
    input  logic [ENTRY_W-1:0] lookup_write_entry,
    input  lookup_t            lookup_write_data,
    input  logic               lookup_write_read_only,
    input  logic               lookup_read,
    input  logic [ENTRY_W-1:0] lookup_read_entry,
    output lookup_t            lookup_data,
    output logic               lookup_read_only,

    input  logic             range_write,
    input  logic [TAG_W-1:0] range_write_tag,
    input  range_t           range_write_data,
    input  logic             range_read,
    input  logic [TAG_W-1:0] range_read_tag,
    output range_t           range_data
);
  vgd_split_table #(
      .DEPTH(NUM_RIDS),
      .WIDTH($bits(context_t))
  ) u_context (
      .clk(clk),
      .rst_n(rst_n),
      .write(context_write),
      .write_addr(context_write_rid),
      .write_data(context_write_data),
      .read(context_read),
      .read_addr(context_read_rid),
      .read_data(context_data)
  );

  // the read-only bit of a WRITE command is stored in the read-write build only
  localparam int unsigned LOOKUP_W = $bits(lookup_t) + (WRITE_PATH ? 1 : 0);

  logic [LOOKUP_W-1:0] lookup_write_row;
  logic [LOOKUP_W-1:0] lookup_row;

  if (WRITE_PATH) begin : g_read_only_bit
    assign lookup_write_row = {lookup_write_read_only, lookup_write_data};
    assign lookup_data = lookup_row[$bits(lookup_t)-1:0];
    assign lookup_read_only = lookup_row[LOOKUP_W-1];
  end else begin : g_no_read_only_bit
    logic unused_read_only;
    assign unused_read_only = lookup_write_read_only;
    assign lookup_write_row = lookup_write_data;
    assign lookup_data = lookup_row;
    assign lookup_read_only = 1'b0;
  end

  vgd_split_table #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH(LOOKUP_W)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .write(lookup_write),
      .write_addr(lookup_write_entry),
      .write_data(lookup_write_row),
      .read(lookup_read),
      .read_addr(lookup_read_entry),
      .read_data(lookup_row)
  );

  vgd_split_table #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(range_t))
  ) u_range (
      .clk(clk),
      .rst_n(rst_n),
      .write(range_write),
      .write_addr(range_write_tag),
      .write_data(range_write_data),
      .read(range_read),
      .read_addr(range_read_tag),
      .read_data(range_data)
  );
endmodule
