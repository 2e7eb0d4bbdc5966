module vgd_rcv_age
  import vgd_pkg::*;
#(
    parameter int unsigned TIME_W = 33
) (
    input logic clk,

    input logic [TIME_W-1:0] now,
    input logic [TIME_W-1:0] stamp,
    input logic [      31:0] limit,

    output logic aged
);
  localparam int unsigned LOW_W = TIME_W / 2 + 1;
  localparam int unsigned HIGH_W = TIME_W - LOW_W;

  // the subtract and the compare are each split in two halves, one stage per step
  logic [LOW_W:0] low_diff;
  logic [LOW_W-1:0] a_low;
  logic a_borrow;
  logic [HIGH_W-1:0] a_now_high;
  logic [HIGH_W-1:0] a_stamp_high;
  logic [TIME_W-1:0] a_limit;

  logic [LOW_W-1:0] b_low;
  logic [HIGH_W-1:0] b_high;
  logic [TIME_W-1:0] b_limit;

  logic c_high_above;
  logic c_high_equal;
  logic c_low_reached;

  assign low_diff = {1'b0, now[LOW_W-1:0]} - {1'b0, stamp[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    a_low <= low_diff[LOW_W-1:0];
    a_borrow <= low_diff[LOW_W];
    a_now_high <= now[TIME_W-1:LOW_W];
    a_stamp_high <= stamp[TIME_W-1:LOW_W];
    a_limit <= TIME_W'(limit);

    b_low <= a_low;
    b_high <= a_now_high - a_stamp_high - HIGH_W'(a_borrow);
    b_limit <= a_limit;

    c_high_above <= b_high > b_limit[TIME_W-1:LOW_W];
    c_high_equal <= b_high == b_limit[TIME_W-1:LOW_W];
    c_low_reached <= b_low >= b_limit[LOW_W-1:0];
  end

  assign aged = c_high_above || (c_high_equal && c_low_reached);
endmodule
