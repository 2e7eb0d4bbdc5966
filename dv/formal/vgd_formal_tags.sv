module vgd_formal_tags
  import vgd_pkg::*;
#(
    localparam int unsigned MAIN_TAGS = 32'(CONTROL_TAG_FIRST),
    localparam int unsigned CONTROL_TAGS = NUM_TAGS - MAIN_TAGS
) (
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

    output logic control_freed,

    // tag to follow, sampled in reset
    input logic [TAG_W-1:0] watch_tag,

    // tags held by the splitter, the free main tags ahead of the watched one, and its generations
    output logic [NUM_TAGS-1:0] owned,
    output logic [   TAG_W-1:0] watched,
    output logic                watched_main,
    output logic [     TAG_W:0] ahead,
    output logic [     TAG_W:0] main_free,
    output logic [   GEN_W-1:0] held_generation,
    output logic [   GEN_W-1:0] next_generation
);
  logic free_fire;

  vgd_split_tags u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_tag(free_tag),
      .main_valid(main_valid),
      .main_pending(main_pending),
      .main_tag(main_tag),
      .main_generation(main_generation),
      .control_valid(control_valid),
      .control_tag(control_tag),
      .control_generation(control_generation),
      .take_main(take_main),
      .take_control(take_control),
      .renew(renew),
      .renew_tag(renew_tag),
      .renew_generation(renew_generation),
      .control_freed(control_freed)
  );

  assign free_fire = free_valid && free_ready;
  assign watched_main = watched < TAG_W'(MAIN_TAGS);

  // main tags are listed in tag order after reset, and a freed one joins behind every free one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
      main_free <= (TAG_W + 1)'(MAIN_TAGS);
      watched <= watch_tag;
      ahead <= (TAG_W + 1)'(watch_tag);
      next_generation <= '0;
    end else begin
      if (take_main) owned[main_tag] <= 1'b1;
      if (take_control) owned[control_tag] <= 1'b1;
      if (free_fire) owned[free_tag] <= 1'b0;
      main_free <= main_free + (TAG_W + 1)'(free_fire && free_tag < TAG_W'(MAIN_TAGS))
          - (TAG_W + 1)'(take_main);
      if (free_fire && free_tag == watched) begin
        ahead <= main_free - (TAG_W + 1)'(take_main);
        next_generation <= held_generation + 1'b1;
      end else if (take_main && !owned[watched] && ahead != '0) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_main && main_tag == watched) held_generation <= main_generation;
    if (take_control && control_tag == watched) held_generation <= control_generation;
    if (renew && renew_tag == watched) held_generation <= renew_generation;
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // one commit per cycle, of an offered tag; only held tags are renewed and freed
  always_comb begin
    if (rst_n) begin
      if (take_main) assume (main_valid && !take_control && !renew);
      if (take_control) assume (control_valid && !renew);
      if (renew) assume (owned[renew_tag] && !(free_valid && free_tag == renew_tag));
      if (free_valid) assume (owned[free_tag]);
      if (free_valid && free_tag < TAG_W'(MAIN_TAGS)) assume (main_free != (TAG_W + 1)'(MAIN_TAGS));
    end
  end

  // the list's registers against the model, so that the proof closes by induction
  localparam int unsigned PTR_W = $clog2(NUM_TAGS);

  logic [TAG_W:0] queued;
  logic [TAG_W:0] listed;
  logic [GEN_W+TAG_W-1:0] watched_entry;

  assign queued = (TAG_W + 1)'(u_tags.u_free.out_valid) + (TAG_W + 1)'(u_tags.u_free.fetched);
  assign listed = queued + (TAG_W + 1)'(u_tags.u_free.stored);
  assign watched_entry = {next_generation, watched};

  always_comb begin
    if (started && rst_n) begin
`ifdef TAG_INVARIANTS
      assert (main_free <= (TAG_W + 1)'(MAIN_TAGS));
      assert (u_tags.fill <= (TAG_W + 1)'(MAIN_TAGS));
      assert (u_tags.u_free.stored <= (TAG_W + 1)'(MAIN_TAGS));
      assert (u_tags.u_free.write_ptr == u_tags.u_free.read_ptr + PTR_W'(u_tags.u_free.stored));
      assert (!(u_tags.u_free.fetched && u_tags.u_free.out_valid));
      if (u_tags.filling) begin
        assert (!u_tags.return_valid);
        assert (listed + (TAG_W + 1)'(MAIN_TAGS) - u_tags.fill == main_free);
      end else begin
        assert (listed + (TAG_W + 1)'(u_tags.return_valid) == main_free);
      end
      if (u_tags.return_valid) assert (u_tags.return_tag < TAG_W'(MAIN_TAGS));
      if (u_tags.u_free.out_valid) assert (u_tags.u_free.out_data[TAG_W-1:0] < TAG_W'(MAIN_TAGS));
      if (u_tags.u_free.fetched) assert (u_tags.u_free.read_data[TAG_W-1:0] < TAG_W'(MAIN_TAGS));
      for (int i = 0; i < NUM_TAGS; i++) begin
        logic [PTR_W-1:0] offset;
        offset = PTR_W'(i) - u_tags.u_free.read_ptr;
        if ((TAG_W + 1)'(offset) < u_tags.u_free.stored) begin
          assert (u_tags.u_free.u_ram.g_flops.storage[i][TAG_W-1:0] < TAG_W'(MAIN_TAGS));
        end
      end
      if (watched_main) begin
        if (owned[watched]) begin
          assert (u_tags.u_generation.g_flops.storage[watched] == held_generation);
        end else begin
          assert (ahead < main_free);
        end
        if (u_tags.u_free.out_valid) begin
          assert ((u_tags.u_free.out_data[TAG_W-1:0] == watched) == (!owned[watched] && ahead == '0));
          if (u_tags.u_free.out_data[TAG_W-1:0] == watched) assert (u_tags.u_free.out_data == watched_entry);
        end
        if (u_tags.u_free.fetched) begin
          assert ((u_tags.u_free.read_data[TAG_W-1:0] == watched) == (!owned[watched] && ahead == '0));
          if (u_tags.u_free.read_data[TAG_W-1:0] == watched) assert (u_tags.u_free.read_data == watched_entry);
        end
        for (int i = 0; i < NUM_TAGS; i++) begin
          logic [PTR_W-1:0] offset;
          logic [GEN_W+TAG_W-1:0] entry;
          offset = PTR_W'(i) - u_tags.u_free.read_ptr;
          entry = u_tags.u_free.u_ram.g_flops.storage[i];
          if ((TAG_W + 1)'(offset) < u_tags.u_free.stored) begin
            assert ((entry[TAG_W-1:0] == watched) == (!owned[watched] && ahead == queued + (TAG_W + 1)'(offset)));
            if (entry[TAG_W-1:0] == watched) assert (entry == watched_entry);
          end
        end
        if (u_tags.return_valid) begin
          assert ((u_tags.return_tag == watched) == (!owned[watched] && ahead == listed));
          if (u_tags.return_tag == watched) assert (u_tags.stored_generation + 1'b1 == next_generation);
        end
        if (u_tags.filling && (TAG_W + 1)'(watched) >= u_tags.fill) begin
          assert (!owned[watched] && next_generation == '0);
          assert (ahead == listed + (TAG_W + 1)'(watched) - u_tags.fill);
        end
        if (u_tags.filling && (TAG_W + 1)'(watched) < u_tags.fill && !owned[watched]) begin
          assert (ahead < listed);
        end
      end else begin
        assert (u_tags.control_free[watched-TAG_W'(MAIN_TAGS)] == !owned[watched]);
        assert (u_tags.control_gen[watched-TAG_W'(MAIN_TAGS)]
            == (owned[watched] ? held_generation : next_generation));
        if (u_tags.filling) assert (!owned[watched] && next_generation == '0);
      end
`endif
    end
  end

  // a tag is given out only while free, main tags in their turn, each time with a new generation
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_TAG_OWNERSHIP
      if (take_main && main_tag == watched) begin
        assert (watched_main && !owned[watched] && ahead == '0);
        assert (main_generation == next_generation);
      end
      if (take_main && watched_main && !owned[watched] && ahead == '0) assert (main_tag == watched);
      if (take_control && control_tag == watched) begin
        assert (!watched_main && !owned[watched]);
        assert (control_generation == next_generation);
      end
      if (ready && !watched_main && !owned[watched]) assert (control_valid && control_tag <= watched);
`endif
    end
  end
`endif
endmodule
