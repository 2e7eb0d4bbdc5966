module vgd_cpl_replay
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    push_valid,
    input replay_t push,

    output logic    replay_valid,
    input  logic    replay_ready,
    output replay_t replay,

    output logic overflow
);
  localparam int unsigned PTR_W = TAG_W + 1;

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic stored;
  logic fetch;
  logic fetch_valid;
  replay_t fetch_data;

  // a tag has at most one replay waiting, so one row per tag never fills
  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(replay_t))
  ) u_queue (
      .clk(clk),
      .write(push_valid),
      .write_addr(write_ptr[TAG_W-1:0]),
      .write_data(push),
      .read(fetch),
      .read_addr(read_ptr[TAG_W-1:0]),
      .read_data(fetch_data)
  );

  assign stored = (write_ptr != read_ptr);
  assign fetch = stored && !fetch_valid && !replay_valid;
  assign overflow = push_valid && write_ptr == {~read_ptr[PTR_W-1], read_ptr[TAG_W-1:0]};

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      fetch_valid <= 1'b0;
      replay_valid <= 1'b0;
    end else begin
      if (push_valid) write_ptr <= write_ptr + 1'b1;
      if (fetch) read_ptr <= read_ptr + 1'b1;
      fetch_valid <= fetch;
      if (fetch_valid) replay_valid <= 1'b1;
      else if (replay_ready) replay_valid <= 1'b0;
    end
  end

  // output register
  always_ff @(posedge clk) begin
    if (fetch_valid) replay <= fetch_data;
  end
endmodule
