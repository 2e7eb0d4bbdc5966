module vgd_split_fifo #(
    parameter int unsigned WIDTH = 10,
    parameter int unsigned DEPTH = 1024
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,

    output logic             out_valid,
    output logic [WIDTH-1:0] out_data,
    input  logic             pop,

    output logic pending,
    output logic full
);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W:0] stored;
  logic [PTR_W:0] stored_pushed;
  logic [PTR_W:0] stored_kept;
  logic fetch;
  logic fetched;
  logic [WIDTH-1:0] read_data;

  // the head is fetched ahead into out_data, so a pop is followed by one empty cycle
  assign fetch = (stored != '0) && !fetched && (!out_valid || pop);
  assign pending = (stored != '0) || fetched;
  assign full = (32'(stored) + 32'(fetched) + 32'(out_valid)) >= DEPTH;

  // push settles late in the engine's cycle, so both sums are formed ahead and push picks one
  assign stored_pushed = fetch ? stored : stored + 1'b1;
  assign stored_kept = fetch ? stored - 1'b1 : stored;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      fetched <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (fetch) read_ptr <= read_ptr + 1'b1;
      stored  <= push ? stored_pushed : stored_kept;
      fetched <= fetch;
      if (fetched) out_valid <= 1'b1;
      else if (pop) out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetched) out_data <= read_data;
  end

  vgd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .write(push),
      .write_addr(write_ptr),
      .write_data(push_data),
      .read(fetch),
      .read_addr(read_ptr),
      .read_data(read_data)
  );
endmodule
