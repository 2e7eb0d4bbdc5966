// the walker's pick is proven with the arbiter's properties
`ifdef PROP_PICK_GRANT
`define PROP_ARB_GRANT
`endif
`ifdef PROP_PICK_WAIT
`define PROP_ARB_WAIT
`endif

module vgd_formal_arbiter #(
    parameter  int unsigned WIDTH    = 4,
    parameter  bit          SGL_PICK = 1'b0,
    localparam int unsigned INDEX_W  = (WIDTH > 1) ? $clog2(WIDTH) : 1,
    localparam int unsigned WAIT_W   = $clog2(WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic [  WIDTH-1:0] request,
    input  logic               advance,
    output logic [  WIDTH-1:0] grant,
    output logic [INDEX_W-1:0] grant_index,
    output logic               grant_valid,

    // grants taken by other requesters while each request is held
    output logic [WIDTH-1:0][WAIT_W-1:0] waited
);
  logic taken;

  if (SGL_PICK) begin : g_pick
    vgd_sgl_pick #(
        .WIDTH(WIDTH)
    ) u_pick (
        .clk(clk),
        .rst_n(rst_n),
        .request(request),
        .advance(advance),
        .grant(grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );
  end else begin : g_arbiter
    vgd_rr_arbiter #(
        .WIDTH(WIDTH)
    ) u_arbiter (
        .clk(clk),
        .rst_n(rst_n),
        .request(request),
        .advance(advance),
        .grant(grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );
  end

  assign taken = advance && grant_valid;

  // counts saturate at WIDTH so that a miss cannot wrap back into range
  for (genvar r = 0; r < WIDTH; r++) begin : g_wait
    always_ff @(posedge clk) begin
      if (!rst_n || !request[r] || (taken && grant[r])) begin
        waited[r] <= '0;
      end else if (taken && waited[r] != WAIT_W'(WIDTH)) begin
        waited[r] <= waited[r] + 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // one grant, to a requester, at grant_index
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_ARB_GRANT
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~request) == '0);
      assert (grant_valid == (request != '0));
      assert ((grant != '0) == grant_valid);
      assert (!grant_valid || grant[grant_index]);
`endif
    end
  end

  // a held request waits for at most WIDTH - 1 other grants
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_ARB_WAIT
      for (int r = 0; r < WIDTH; r++) begin
        assert (waited[r] < WAIT_W'(WIDTH));
      end
`endif
    end
  end
`endif
endmodule
