module vgd_split_store
  import vgd_pkg::*;
  import vgd_split_pkg::*;
(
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
    input  logic               lookup_read,
    input  logic [ENTRY_W-1:0] lookup_read_entry,
    output lookup_t            lookup_data,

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

  vgd_split_table #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH($bits(lookup_t))
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .write(lookup_write),
      .write_addr(lookup_write_entry),
      .write_data(lookup_write_data),
      .read(lookup_read),
      .read_addr(lookup_read_entry),
      .read_data(lookup_data)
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
