module vgd_formal_rid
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

    output logic [RID_W:0] free_count,

    // rid to follow, sampled in reset
    input logic [RID_W-1:0] watch_rid,

    // rids held by the ring, and the free rids ahead of the watched one
    output logic [NUM_RIDS-1:0] owned,
    output logic [   RID_W-1:0] watched,
    output logic [     RID_W:0] ahead,
    output logic [     RID_W:0] model_free
);
  logic take_fire;

  vgd_ring_rid_pool u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .take_valid(take_valid),
      .take(take),
      .take_rid(take_rid),
      .give(give),
      .give_rid(give_rid),
      .free_count(free_count)
  );

  assign take_fire = take && take_valid;

  // the pool is filled in rid order, and a given rid joins behind every free one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
      model_free <= (RID_W + 1)'(NUM_RIDS);
      watched <= watch_rid;
      ahead <= (RID_W + 1)'(watch_rid);
    end else begin
      if (take_fire) owned[take_rid] <= 1'b1;
      if (give) owned[give_rid] <= 1'b0;
      model_free <= model_free + (RID_W + 1)'(give) - (RID_W + 1)'(take_fire);
      if (give && give_rid == watched) ahead <= model_free - (RID_W + 1)'(take_fire);
      else if (take_fire && !owned[watched] && ahead != '0) ahead <= ahead - 1'b1;
    end
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // the ring takes only an offered rid and gives back only rids it holds
  always_comb begin
    if (rst_n) begin
      if (take) assume (take_valid);
      if (give) assume (owned[give_rid] && model_free != (RID_W + 1)'(NUM_RIDS));
    end
  end

  // the pool's registers against the model, so that the proof closes by induction
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH_DEPTH);

  logic [RID_W:0] queued;

  assign queued = (RID_W + 1)'(u_pool.u_prefetch.used) + (RID_W + 1)'(u_pool.read_pending);

  always_comb begin
    if (started && rst_n) begin
`ifdef RID_INVARIANTS
      assert (model_free <= (RID_W + 1)'(NUM_RIDS));
      assert (u_pool.stored <= (RID_W + 1)'(NUM_RIDS));
      assert (u_pool.write_ptr == u_pool.read_ptr + RID_W'(u_pool.stored));
      assert (queued <= (RID_W + 1)'(PREFETCH_DEPTH));
      assert (u_pool.u_prefetch.write_ptr == u_pool.u_prefetch.read_ptr + PREFETCH_W'(u_pool.u_prefetch.used));
      if (u_pool.initializing) begin
        assert (owned == '0);
        assert (model_free == (RID_W + 1)'(NUM_RIDS));
        assert (ahead == (RID_W + 1)'(watched));
        assert (u_pool.stored == '0 && u_pool.read_ptr == '0 && u_pool.write_ptr == '0);
        assert (queued == '0);
        for (int i = 0; i < NUM_RIDS; i++) begin
          if (RID_W'(i) < u_pool.init_rid) begin
            assert ((u_pool.u_free_list.g_flops.storage[i] == watched) == (RID_W'(i) == watched));
          end
        end
      end else begin
        assert (free_count == model_free);
        if (!owned[watched]) assert (ahead < model_free);
        for (int j = 0; j < PREFETCH_DEPTH; j++) begin
          if ((RID_W + 1)'(j) < (RID_W + 1)'(u_pool.u_prefetch.used)) begin
            assert ((u_pool.u_prefetch.storage[u_pool.u_prefetch.read_ptr + PREFETCH_W'(j)] == watched)
                == (!owned[watched] && ahead == (RID_W + 1)'(j)));
          end
        end
        if (u_pool.read_pending) begin
          assert ((u_pool.ram_read_data == watched)
              == (!owned[watched] && ahead == (RID_W + 1)'(u_pool.u_prefetch.used)));
        end
        for (int i = 0; i < NUM_RIDS; i++) begin
          logic [RID_W-1:0] offset;
          offset = RID_W'(i) - u_pool.read_ptr;
          if ((RID_W + 1)'(offset) < u_pool.stored) begin
            assert ((u_pool.u_free_list.g_flops.storage[i] == watched)
                == (!owned[watched] && ahead == queued + (RID_W + 1)'(offset)));
          end
        end
      end
`endif
    end
  end

  // a rid is given out only while free, in its turn
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_RID_OWNERSHIP
      if (take_fire && take_rid == watched) assert (!owned[watched] && ahead == '0);
      if (take_fire && !owned[watched] && ahead == '0) assert (take_rid == watched);
      if (init_done) assert (free_count == model_free);
`endif
    end
  end
`endif
endmodule
