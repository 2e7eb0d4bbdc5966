module tb_wrp_rob_top
  import vgd_pkg::*;
#(
    parameter  int unsigned BEATS   = 128,
    localparam int unsigned INDEX_W = $clog2(BEATS)
) (
    input logic clk,
    input logic rst_n,

    input  logic               alloc_valid,
    output logic               alloc_ready,
    input  logic [ S_ID_W-1:0] alloc_id,
    input  logic [        1:0] alloc_len,
    input  logic               alloc_refused,
    output logic [INDEX_W-1:0] alloc_index,

    input logic [        2:0] fill_valid,
    input logic [INDEX_W-1:0] fill_index_0,
    input logic [INDEX_W-1:0] fill_index_1,
    input logic [INDEX_W-1:0] fill_index_2,
    input logic [ DATA_W-1:0] fill_data_0,
    input logic [ DATA_W-1:0] fill_data_1,
    input logic [        1:0] fill_resp_0,
    input logic [        1:0] fill_resp_1,
    input logic [        1:0] fill_resp_2,

    output logic              beat_valid,
    input  logic              beat_ready,
    output logic [S_ID_W-1:0] beat_id,
    output logic [DATA_W-1:0] beat_data,
    output logic [       1:0] beat_resp,
    output logic              beat_last,
    output logic              beat_refused,
    output logic              empty
);
  logic                    fill_valid_ports[3];
  logic      [INDEX_W-1:0] fill_index_ports[3];
  logic      [ DATA_W-1:0] fill_data_ports [2];
  logic      [        1:0] fill_resp_ports [3];
  wrp_beat_t               beat;

  assign fill_valid_ports[0] = fill_valid[0];
  assign fill_valid_ports[1] = fill_valid[1];
  assign fill_valid_ports[2] = fill_valid[2];
  assign fill_index_ports[0] = fill_index_0;
  assign fill_index_ports[1] = fill_index_1;
  assign fill_index_ports[2] = fill_index_2;
  assign fill_data_ports[0]  = fill_data_0;
  assign fill_data_ports[1]  = fill_data_1;
  assign fill_resp_ports[0]  = fill_resp_0;
  assign fill_resp_ports[1]  = fill_resp_1;
  assign fill_resp_ports[2]  = fill_resp_2;

  vgd_wrp_rob #(
      .BEATS(BEATS)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_id(alloc_id),
      .alloc_len(alloc_len),
      .alloc_refused(alloc_refused),
      .alloc_index(alloc_index),
      .fill_valid(fill_valid_ports),
      .fill_index(fill_index_ports),
      .fill_data(fill_data_ports),
      .fill_resp(fill_resp_ports),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat),
      .empty(empty)
  );

  assign beat_id      = beat.id;
  assign beat_data    = beat.data;
  assign beat_resp    = beat.resp;
  assign beat_last    = beat.last;
  assign beat_refused = beat.refused;
endmodule
