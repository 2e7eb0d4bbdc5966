module vgd_axi_master_checker
  import vgd_pkg::*;
#(
    parameter int unsigned USER_W = 1,
    parameter bit HAS_USER = 1'b0,
    parameter string NAME = "master"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              awvalid,
    input logic              awready,
    input logic [M_ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [ LEN_W-1:0] awlen,
    input logic [SIZE_W-1:0] awsize,
    input logic [       1:0] awburst,
    input logic [USER_W-1:0] awuser,
    input logic              wvalid,
    input logic              wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic              wlast,
    input logic              bvalid,
    input logic              stopped,
    input logic              bready,
    input logic [M_ID_W-1:0] bid,
    input logic [       1:0] bresp,
    input logic              arvalid,
    input logic              arready,
    input logic [M_ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [ LEN_W-1:0] arlen,
    input logic [SIZE_W-1:0] arsize,
    input logic [       1:0] arburst,
    input logic [USER_W-1:0] aruser,
    input logic              rvalid,
    input logic              rready,
    input logic [M_ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast
);

  localparam int IDS = 1 << M_ID_W;
  localparam logic [4:0] READ_DEPTH = 5'd16;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [SIZE_W-1:0] SIZE_BEAT = SIZE_W'(BEAT_SHIFT);

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // channel stability
  vgd_handshake_checker #(
      .WIDTH(M_ID_W + ADDR_W + LEN_W + SIZE_W + 2 + USER_W),
      .NAME ({NAME, " AW"})
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (awvalid),
      .ready  (awready),
      .payload({awid, awaddr, awlen, awsize, awburst, awuser})
  );

  vgd_handshake_checker #(
      .WIDTH(DATA_W + STRB_W + 1),
      .NAME ({NAME, " W"})
  ) u_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wvalid),
      .ready  (wready),
      .payload({wdata, wstrb, wlast})
  );

  vgd_handshake_checker #(
      .WIDTH(M_ID_W + 2),
      .NAME ({NAME, " B"})
  ) u_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (bvalid),
      .ready  (bready),
      .payload({bid, bresp})
  );

  vgd_handshake_checker #(
      .WIDTH(M_ID_W + ADDR_W + LEN_W + SIZE_W + 2 + USER_W),
      .NAME ({NAME, " AR"})
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (arvalid),
      .ready  (arready),
      .payload({arid, araddr, arlen, arsize, arburst, aruser})
  );

  vgd_handshake_checker #(
      .WIDTH(M_ID_W + DATA_W + 2 + 1),
      .NAME ({NAME, " R"})
  ) u_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rvalid),
      .ready  (rready),
      .payload({rid, rdata, rresp, rlast})
  );

  // responses are never refused, from the first cycle out of reset
  response_ready_a :
  assert property (@(posedge clk) rst_n && !stopped |-> bready && rready)
  else $error("%s: bready or rready low out of reset", NAME);

  // burst form
  aw_incr_a :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awburst == BURST_INCR)
  else $error("%s: AW burst type %0d", NAME, awburst);

  ar_incr_a :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arburst == BURST_INCR)
  else $error("%s: AR burst type %0d", NAME, arburst);

  // the burst starts at the address aligned down to its beat size
  aw_4k_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> ({1'b0, awaddr[11:0]} & ~((13'd1 << awsize) - 13'd1)) + ((13'(awlen) + 13'd1) << awsize)
      <= 13'h1000)
  else $error("%s: AW burst at %h crosses 4 KiB", NAME, awaddr);

  ar_4k_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> ({1'b0, araddr[11:0]} & ~((13'd1 << arsize) - 13'd1)) + ((13'(arlen) + 13'd1) << arsize)
      <= 13'h1000)
  else $error("%s: AR burst at %h crosses 4 KiB", NAME, araddr);

  // sizes: full beats, or a single dword for an untranslated upstream write (doorbell)
  if (HAS_USER) begin : g_user
    aw_user_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        awvalid |-> awuser == AT_TRANSLATED || awuser == AT_UNTRANSLATED)
    else $error("%s: AWUSER %0d", NAME, awuser);

    aw_size_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        awvalid |-> (awuser == AT_TRANSLATED && awsize == SIZE_BEAT)
                 || (awuser == AT_UNTRANSLATED && awsize == 3'd2 && awlen == '0 && awaddr[1:0] == 2'b00))
    else $error("%s: AW size %0d len %0d with AWUSER %0d", NAME, awsize, awlen, awuser);

    doorbell_c :
    cover property (@(posedge clk) disable iff (!rst_n) aw_fire && awuser == AT_UNTRANSLATED);
  end else begin : g_no_user
    aw_size_a :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awsize == SIZE_BEAT)
    else $error("%s: AW size %0d", NAME, awsize);
  end

  ar_size_a :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arsize == SIZE_BEAT)
  else $error("%s: AR size %0d", NAME, arsize);

  // write bursts: AW lengths against W bursts, in order
  logic [7:0] aw_push;
  logic [7:0] w_push;
  logic [7:0] pair_pop;
  logic [8:0] aw_lengths[256];
  logic [8:0] w_lengths[256];
  logic [8:0] w_beats;
  logic [31:0] aw_total;
  logic [31:0] wlast_total;
  logic [31:0] b_total;
  logic pair_ready;

  assign pair_ready = aw_push != pair_pop && w_push != pair_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_push <= '0;
      w_push <= '0;
      pair_pop <= '0;
      w_beats <= '0;
      aw_total <= '0;
      wlast_total <= '0;
      b_total <= '0;
    end else begin
      if (aw_fire) begin
        aw_lengths[aw_push] <= 9'(awlen) + 9'd1;
        aw_push <= aw_push + 8'd1;
        aw_total <= aw_total + 32'd1;
      end
      if (w_fire) begin
        if (wlast) begin
          w_lengths[w_push] <= w_beats + 9'd1;
          w_push <= w_push + 8'd1;
          w_beats <= '0;
          wlast_total <= wlast_total + 32'd1;
        end else begin
          w_beats <= w_beats + 9'd1;
        end
      end
      if (pair_ready) pair_pop <= pair_pop + 8'd1;
      if (b_fire) b_total <= b_total + 32'd1;
    end
  end

  wlast_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n) pair_ready |-> aw_lengths[pair_pop] == w_lengths[pair_pop])
  else
    $error(
        "%s: W burst of %0d beats against AWLEN + 1 = %0d", NAME, w_lengths[pair_pop], aw_lengths[pair_pop]
    );

  w_overrun_a :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_beats < 9'd256)
  else $error("%s: W burst longer than 256 beats", NAME);

  // B only after both AW and the last W of some burst
  b_after_w_a :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_total < aw_total && b_total < wlast_total)
  else $error("%s: B before its burst's AW and last W", NAME);

  // per-ID outstanding writes and reads
  logic [15:0] writes_open[IDS];
  logic [LEN_W:0] read_lengths[IDS][READ_DEPTH];
  logic [3:0] read_head[IDS];
  logic [3:0] read_tail[IDS];
  logic [4:0] reads_open[IDS];
  logic [LEN_W:0] read_beats[IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        writes_open[id] <= '0;
        read_head[id]   <= '0;
        read_tail[id]   <= '0;
        reads_open[id]  <= '0;
        read_beats[id]  <= '0;
      end
    end else begin
      if (aw_fire && !(b_fire && bid == awid)) writes_open[awid] <= writes_open[awid] + 16'd1;
      if (b_fire && !(aw_fire && bid == awid) && writes_open[bid] != '0)
        writes_open[bid] <= writes_open[bid] - 16'd1;

      if (ar_fire) begin
        read_lengths[arid][read_tail[arid]] <= (LEN_W + 1)'(arlen) + 1'b1;
        read_tail[arid] <= read_tail[arid] + 4'd1;
      end
      if (ar_fire && !(r_fire && rlast && rid == arid)) reads_open[arid] <= reads_open[arid] + 5'd1;
      if (r_fire && rlast && !(ar_fire && rid == arid) && reads_open[rid] != '0)
        reads_open[rid] <= reads_open[rid] - 5'd1;
      if (r_fire) begin
        if (rlast) begin
          read_beats[rid] <= '0;
          read_head[rid]  <= read_head[rid] + 4'd1;
        end else begin
          read_beats[rid] <= read_beats[rid] + 1'b1;
        end
      end
    end
  end

  b_outstanding_a :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> writes_open[bid] != '0)
  else $error("%s: B for ID %0d with no write outstanding", NAME, bid);

  r_outstanding_a :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> reads_open[rid] != '0)
  else $error("%s: R for ID %0d with no read outstanding", NAME, rid);

  rlast_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && reads_open[rid] != '0 |-> rlast == (read_beats[rid] + 1'b1 == read_lengths[rid][read_head[rid]]))
  else $error("%s: RLAST %0d on beat %0d of ID %0d", NAME, rlast, read_beats[rid], rid);

  read_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> reads_open[arid] < READ_DEPTH)
  else $error("%s: more than %0d reads of ID %0d, beyond the checker's depth", NAME, READ_DEPTH, arid);

endmodule
