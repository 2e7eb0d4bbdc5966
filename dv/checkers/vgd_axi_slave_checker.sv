module vgd_axi_slave_checker
  import vgd_pkg::*;
#(
    parameter string NAME = "s_axi"
) (
    input logic                clk,
    input logic                rst_n,
    input logic                awvalid,
    input logic                awready,
    input logic [  S_ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [   LEN_W-1:0] awlen,
    input logic [  SIZE_W-1:0] awsize,
    input logic [         1:0] awburst,
    input logic [S_USER_W-1:0] awuser,
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [  STRB_W-1:0] wstrb,
    input logic                wlast,
    input logic                bvalid,
    input logic                bready,
    input logic [  S_ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                arvalid,
    input logic                arready,
    input logic [  S_ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [   LEN_W-1:0] arlen,
    input logic [  SIZE_W-1:0] arsize,
    input logic [         1:0] arburst,
    input logic [S_USER_W-1:0] aruser,
    input logic                rvalid,
    input logic                rready,
    input logic [  S_ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast
);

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

  // channel stability, both directions
  vgd_handshake_checker #(
      .WIDTH(S_ID_W + ADDR_W + LEN_W + SIZE_W + 2 + S_USER_W),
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
      .WIDTH(S_ID_W + 2),
      .NAME ({NAME, " B"})
  ) u_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (bvalid),
      .ready  (bready),
      .payload({bid, bresp})
  );

  vgd_handshake_checker #(
      .WIDTH(S_ID_W + ADDR_W + LEN_W + SIZE_W + 2 + S_USER_W),
      .NAME ({NAME, " AR"})
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (arvalid),
      .ready  (arready),
      .payload({arid, araddr, arlen, arsize, arburst, aruser})
  );

  vgd_handshake_checker #(
      .WIDTH(S_ID_W + DATA_W + 2 + 1),
      .NAME ({NAME, " R"})
  ) u_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rvalid),
      .ready  (rready),
      .payload({rid, rdata, rresp, rlast})
  );

  // accepted bursts, in order
  logic [S_ID_W-1:0] aw_ids[256];
  logic [8:0] aw_lengths[256];
  logic [S_ID_W-1:0] ar_ids[256];
  logic [8:0] ar_lengths[256];
  logic [7:0] aw_push;
  logic [7:0] b_pop;
  logic [7:0] w_pop;
  logic [7:0] ar_push;
  logic [7:0] r_pop;
  logic [8:0] w_beats;
  logic [8:0] r_beats;
  logic [31:0] aw_total;
  logic [31:0] wlast_total;
  logic [31:0] b_total;
  logic [31:0] ar_total;
  logic [31:0] rlast_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_push <= '0;
      b_pop <= '0;
      w_pop <= '0;
      ar_push <= '0;
      r_pop <= '0;
      w_beats <= '0;
      r_beats <= '0;
      aw_total <= '0;
      wlast_total <= '0;
      b_total <= '0;
      ar_total <= '0;
      rlast_total <= '0;
    end else begin
      if (aw_fire) begin
        aw_ids[aw_push] <= awid;
        aw_lengths[aw_push] <= 9'(awlen) + 9'd1;
        aw_push <= aw_push + 8'd1;
        aw_total <= aw_total + 32'd1;
      end
      if (w_fire) begin
        w_beats <= wlast ? '0 : w_beats + 9'd1;
        if (wlast) begin
          w_pop <= w_pop + 8'd1;
          wlast_total <= wlast_total + 32'd1;
        end
      end
      if (b_fire) begin
        b_pop   <= b_pop + 8'd1;
        b_total <= b_total + 32'd1;
      end
      if (ar_fire) begin
        ar_ids[ar_push] <= arid;
        ar_lengths[ar_push] <= 9'(arlen) + 9'd1;
        ar_push <= ar_push + 8'd1;
        ar_total <= ar_total + 32'd1;
      end
      if (r_fire) begin
        r_beats <= rlast ? '0 : r_beats + 9'd1;
        if (rlast) begin
          r_pop <= r_pop + 8'd1;
          rlast_total <= rlast_total + 32'd1;
        end
      end
    end
  end

  // the drive's WLAST, checked once the burst's AW is known
  env_wlast_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && wlast_total < aw_total |-> wlast == (w_beats + 9'd1 == aw_lengths[w_pop]))
  else $error("%s: drive WLAST %0d on beat %0d of a %0d-beat burst", NAME, wlast, w_beats, aw_lengths[w_pop]);

  // one B per burst, after its last W, in AW order over all IDs
  b_after_w_a :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_total < aw_total && b_total < wlast_total)
  else $error("%s: B before its burst's AW and last W", NAME);

  b_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire && b_total < aw_total |-> bid == aw_ids[b_pop])
  else $error("%s: B for ID %0d, oldest open burst has ID %0d", NAME, bid, aw_ids[b_pop]);

  // read data in AR order, whole bursts, RLAST on the last beat
  r_after_ar_a :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rlast_total < ar_total)
  else $error("%s: R with no read outstanding", NAME);

  r_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rlast_total < ar_total |-> rid == ar_ids[r_pop])
  else $error("%s: R for ID %0d, oldest read has ID %0d", NAME, rid, ar_ids[r_pop]);

  rlast_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && rlast_total < ar_total |-> rlast == (r_beats + 9'd1 == ar_lengths[r_pop]))
  else $error("%s: RLAST %0d on beat %0d of a %0d-beat read", NAME, rlast, r_beats, ar_lengths[r_pop]);

  inbound_write_c :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && awlen == 8'd1);

  refused_write_c :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && bresp != RESP_OKAY);

endmodule
