module vgd_split_tags
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic ready,

    input  logic             free_valid,
    output logic             free_ready,
    input  logic [TAG_W-1:0] free_tag,

    output logic             main_valid,
    output logic             main_pending,
    output logic [TAG_W-1:0] main_tag,
    output logic [GEN_W-1:0] main_generation,
    output logic             control_valid,
    output logic [TAG_W-1:0] control_tag,
    output logic [GEN_W-1:0] control_generation,

    input logic take_main,
    input logic take_control,

    input logic             renew,
    input logic [TAG_W-1:0] renew_tag,
    input logic [GEN_W-1:0] renew_generation,

    output logic control_freed
);
  localparam int unsigned MAIN_TAGS = 32'(CONTROL_TAG_FIRST);
  localparam int unsigned CONTROL_TAGS = NUM_TAGS - MAIN_TAGS;
  localparam int unsigned CONTROL_W = $clog2(CONTROL_TAGS);

  logic [TAG_W:0] fill;
  logic filling;

  logic return_valid;
  logic [TAG_W-1:0] return_tag;
  logic [GEN_W-1:0] stored_generation;
  logic push;
  logic [GEN_W+TAG_W-1:0] push_data;
  logic [GEN_W+TAG_W-1:0] head;

  logic [CONTROL_TAGS-1:0] control_free;
  logic [GEN_W-1:0] control_gen[CONTROL_TAGS];
  logic [CONTROL_W-1:0] control_index;

  assign filling = fill < (TAG_W + 1)'(MAIN_TAGS);
  assign ready = !filling;
  assign free_ready = !filling;

  // free list fill after reset, then returned tags with the next generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
      return_valid <= 1'b0;
    end else begin
      if (filling) fill <= fill + 1'b1;
      return_valid <= free_valid && free_ready && free_tag < TAG_W'(MAIN_TAGS);
    end
  end

  always_ff @(posedge clk) begin
    if (free_valid && free_ready) return_tag <= free_tag;
  end

  assign push = filling || return_valid;
  assign push_data = filling ? {GEN_W'(0), fill[TAG_W-1:0]} : {stored_generation + 1'b1, return_tag};

  vgd_split_fifo #(
      .WIDTH(GEN_W + TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .out_valid(main_valid),
      .out_data(head),
      .pop(take_main),
      .pending(main_pending),
      /* verilator lint_off PINCONNECTEMPTY */
      // one entry per main tag, so the list cannot fill
      .full()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign main_tag = head[TAG_W-1:0];
  assign main_generation = head[GEN_W+TAG_W-1:TAG_W];

  // generation of every main tag as last given out
  // a replay renews the generation of a tag it keeps; it never meets a take in one cycle
  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(GEN_W)
  ) u_generation (
      .clk(clk),
      .write(take_main || (renew && renew_tag < TAG_W'(MAIN_TAGS))),
      .write_addr(renew ? renew_tag : main_tag),
      .write_data(renew ? renew_generation : main_generation),
      .read(free_valid && free_ready),
      .read_addr(free_tag),
      .read_data(stored_generation)
  );

  // control-chunk tags in flops
  always_comb begin
    control_index = '0;
    for (int i = CONTROL_TAGS - 1; i >= 0; i--) begin
      if (control_free[i]) control_index = CONTROL_W'(i);
    end
  end

  assign control_valid = !filling && (control_free != '0);
  assign control_tag = CONTROL_TAG_FIRST + TAG_W'(control_index);
  assign control_generation = control_gen[control_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      control_free  <= '1;
      control_freed <= 1'b0;
      for (int i = 0; i < CONTROL_TAGS; i++) control_gen[i] <= '0;
    end else begin
      control_freed <= free_valid && free_ready && free_tag >= TAG_W'(MAIN_TAGS);
      for (int i = 0; i < CONTROL_TAGS; i++) begin
        if (take_control && control_index == CONTROL_W'(i)) control_free[i] <= 1'b0;
        else if (free_valid && free_ready && free_tag == TAG_W'(MAIN_TAGS + i)) begin
          control_free[i] <= 1'b1;
          control_gen[i]  <= control_gen[i] + 1'b1;
        end
        if (renew && renew_tag == TAG_W'(MAIN_TAGS + i)) control_gen[i] <= renew_generation;
      end
    end
  end
endmodule
