module vgd_atc_victim
  import vgd_pkg::*;
  import vgd_atc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // second stage
    input  logic [   SET_W-1:0] b_set,
    input  logic                b_inv,
    input  logic                b_global,
    input  logic [ATC_WAYS-1:0] inv_hit,
    input  logic                touch,
    input  logic [   WAY_W-1:0] touch_way,
    output logic [ATC_WAYS-1:0] b_row_valid,

    // fill write
    input  logic                                 fill_write_grant,
    input  logic                                 fill_drop,
    input  logic [                  SET_W-1:0]   fill_set,
    input  logic                                 fill_prefer_valid,
    input  logic [                  WAY_W-1:0]   fill_prefer_way,
    input  logic [ATC_SETS*ATC_WAYS-1:0]         pinned,
    input  logic                                 pin_valid,
    input  logic [                 SLOT_W-1:0]   pin_slot,
    input  logic [               ATC_WAYS-1:0]   fill_row_orphan,
    output logic                                 fill_install,
    output logic [                  WAY_W-1:0]   fill_way,
    output logic [ATC_SETS-1:0][ATC_WAYS-1:0]    valid
);
  logic [ATC_SETS-1:0][PLRU_W-1:0] plru;
  logic [ATC_WAYS-1:0] fill_row_valid;
  logic [ATC_WAYS-1:0] fill_row_pinned;
  logic [ATC_WAYS-1:0] fill_row_free;
  logic [ATC_WAYS-1:0] fill_row_eligible;
  logic fill_way_found;
  logic touch_late;
  logic [SET_W-1:0] touch_late_set;
  logic [WAY_W-1:0] touch_late_way;
  logic [ATC_SETS-1:0][ATC_WAYS-1:0] valid_q;
  logic install_late;
  logic [SET_W-1:0] install_late_set;
  logic [WAY_W-1:0] install_late_way;
  logic [PLRU_W-1:0] fill_plru;
  logic [ATC_WAYS-1:0] install_late_row;

  // An install sets its valid flag a cycle late to keep the victim choice off the flag update.
  // The flags seen by every reader include the late install, added after each row select so
  // the late set is not decoded into the whole array ahead of the row multiplexers.
  assign install_late_row = install_late ? (ATC_WAYS'(1) << install_late_way) : '0;

  always_comb begin
    valid = valid_q;
    valid[install_late_set] = valid_q[install_late_set] | install_late_row;
  end

  assign b_row_valid = valid_q[b_set] | ((install_late_set == b_set) ? install_late_row : '0);
  assign fill_row_valid = valid_q[fill_set] | ((install_late_set == fill_set) ? install_late_row : '0);

  // a walk's pin taken in this cycle is not yet in the summary; a probe's pin holds the install
  // back instead (see the lookup)
  always_comb begin
    fill_row_pinned = pinned[fill_set*ATC_WAYS+:ATC_WAYS];
    if (pin_valid && (pin_slot[SLOT_W-1:WAY_W] == fill_set)) fill_row_pinned[pin_slot[WAY_W-1:0]] = 1'b1;
  end

  // a way still waiting for its re-request keeps its old entry, so it is never a victim
  assign fill_row_free = ~fill_row_valid & ~fill_row_orphan;
  assign fill_row_eligible = fill_row_valid & ~fill_row_pinned;

  always_comb begin
    fill_way_found = 1'b1;
    fill_way = plru_victim(fill_plru, fill_row_eligible);
    if (fill_prefer_valid && fill_row_valid[fill_prefer_way]) begin
      fill_way = fill_prefer_way;
    end else if (|fill_row_free) begin
      for (int way = ATC_WAYS - 1; way >= 0; way--) begin
        if (fill_row_free[way]) fill_way = WAY_W'(way);
      end
    end else if (!(|fill_row_eligible)) begin
      fill_way_found = 1'b0;
    end
  end

  assign fill_install = fill_write_grant && !fill_drop && fill_way_found;

  // late install
  always_ff @(posedge clk) begin
    if (!rst_n) install_late <= 1'b0;
    else install_late <= fill_install;
  end

  always_ff @(posedge clk) begin
    install_late_set <= fill_set;
    install_late_way <= fill_way;
  end

  // valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (b_global) begin
      valid_q <= '0;
    end else begin
      if (install_late) valid_q[install_late_set][install_late_way] <= 1'b1;
      if (b_inv) valid_q[b_set] <= b_row_valid & ~inv_hit;
    end
  end

  // a hit touches the replacement state a cycle late to keep the tag compare off the update.
  // Only the victim choice can see the delay, valid and pin state are not delayed.
  always_ff @(posedge clk) begin
    if (!rst_n) touch_late <= 1'b0;
    else touch_late <= touch;
  end

  always_ff @(posedge clk) begin
    touch_late_set <= b_set;
    touch_late_way <= touch_way;
  end

  // The install touches its set a cycle late as well, ahead of a hit touched in the same cycle,
  // which keeps the order of the two touches.
  assign fill_plru = (install_late && (install_late_set == fill_set))
      ? plru_touch(plru[fill_set], install_late_way) : plru[fill_set];

  // replacement state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plru <= '0;
    end else begin
      for (int set = 0; set < ATC_SETS; set++) begin
        logic [PLRU_W-1:0] bits;
        bits = plru[set];
        if (install_late && (install_late_set == SET_W'(set))) bits = plru_touch(bits, install_late_way);
        if (touch_late && (touch_late_set == SET_W'(set))) bits = plru_touch(bits, touch_late_way);
        plru[set] <= bits;
      end
    end
  end
endmodule
