module vgd_ring_rid_pool
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic init_done,

    output logic             take_valid,
    input  logic             take,
    output logic [RID_W-1:0] take_rid,

    input logic             give,
    input logic [RID_W-1:0] give_rid,

    output logic [RID_W:0] free_count
);
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  logic initializing;
  logic [RID_W-1:0] init_rid;
  logic [RID_W-1:0] read_ptr;
  logic [RID_W-1:0] write_ptr;
  logic [RID_W:0] stored;
  logic read_pending;
  logic read_issue;
  logic ram_write;
  logic [RID_W-1:0] ram_write_addr;
  logic [RID_W-1:0] ram_write_data;
  logic [RID_W-1:0] ram_read_data;
  logic [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic prefetch_push_ready;

  // free list in ram, filled with every rid after reset
  assign ram_write = initializing || give;
  assign ram_write_addr = initializing ? init_rid : write_ptr;
  assign ram_write_data = initializing ? init_rid : give_rid;
  assign read_issue = !initializing && stored != '0 &&
      (PREFETCH_COUNT_W'(read_pending) + prefetch_count) < PREFETCH_COUNT_W'(PREFETCH_DEPTH);

  vgd_ram_1r1w #(
      .DEPTH(NUM_RIDS),
      .WIDTH(RID_W)
  ) u_free_list (
      .clk(clk),
      .write(ram_write),
      .write_addr(ram_write_addr),
      .write_data(ram_write_data),
      .read(read_issue),
      .read_addr(read_ptr),
      .read_data(ram_read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      initializing <= 1'b1;
      init_rid <= '0;
      read_ptr <= '0;
      write_ptr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      if (initializing) begin
        init_rid <= init_rid + 1'b1;
        if (init_rid == RID_W'(NUM_RIDS - 1)) begin
          initializing <= 1'b0;
          stored <= (RID_W + 1)'(NUM_RIDS);
        end
      end else begin
        stored <= stored + (RID_W + 1)'(give) - (RID_W + 1)'(read_issue);
      end
      if (give && !initializing) write_ptr <= write_ptr + 1'b1;
      if (read_issue) read_ptr <= read_ptr + 1'b1;
      read_pending <= read_issue;
    end
  end

  // small queue in front of the ram so a rid is ready every cycle
  vgd_fifo #(
      .WIDTH(RID_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_pending),
      .push_ready(prefetch_push_ready),
      .push_data(ram_read_data),
      .pop_valid(take_valid),
      .pop_ready(take),
      .pop_data(take_rid),
      .count(prefetch_count)
  );

  assign init_done  = !initializing;
  assign free_count = stored + (RID_W + 1)'(prefetch_count) + (RID_W + 1)'(read_pending);

  logic unused_push_ready;
  assign unused_push_ready = prefetch_push_ready;
endmodule
