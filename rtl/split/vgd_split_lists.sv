module vgd_split_lists
  import vgd_pkg::*;
  import vgd_split_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               push,
    input logic [ LIST_W-1:0] push_list,
    input logic [ENTRY_W-1:0] push_entry,

    output logic              wake_any,
    output logic [ENTRY_W-1:0] wake_entry,
    input  logic              take,

    output logic [ LIST_W-1:0] active_list,
    output logic [ENTRY_W-1:0] active_entry,

    input logic               freed,
    input logic [  TAG_W-1:0] freed_tag,
    input logic               assign_tag,
    input logic [  TAG_W-1:0] assigned_tag,
    input logic [DRIVE_W-1:0] assigned_drive,
    input logic               control_freed,
    input logic               tags_coming,
    input logic               page_room,

    input logic [NUM_DRIVES-1:0] contained,

    input logic walk_freed,
    input logic walk_open,

    output logic waiting
);
  localparam int unsigned DEPTH = NUM_ENTRIES;
  localparam int unsigned CREDIT_MAX = 31;
  localparam int unsigned TIMER_W = 8;

  logic [ENTRY_W-1:0] list_head[LIST_ROWS];
  logic [ENTRY_W-1:0] list_tail[LIST_ROWS];
  logic [LIST_ROWS-1:0] list_busy;
  logic waking;
  logic [ENTRY_W-1:0] next_data;
  logic [LIST_W-1:0] wake_list;

  // links of every list share one memory
  vgd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_next (
      .clk(clk),
      .write(push && list_busy[push_list]),
      .write_addr(list_tail[push_list]),
      .write_data(push_entry),
      .read(take),
      .read_addr(list_head[wake_list]),
      .read_data(next_data)
  );

  assign active_entry = list_head[active_list];
  assign wake_entry = list_head[wake_list];

  // wake conditions
  // the splitter does not see SQ heads, so a freed tag of the drive and the timer stand in
  logic [DRIVE_W-1:0] tag_drive[NUM_TAGS];
  logic [NUM_DRIVES-1:0] sq_wake;
  logic control_wake;
  logic [4:0] nopin_credit;
  logic [TIMER_W-1:0] timer;
  logic [LIST_ROWS-1:0] wake_ready;
  logic [LIST_W-1:0] wake_pointer;

  // a drive newly contained sweeps the shared lists once, so each of its entries meets the
  // engine's check after at most one wake per entry ahead of it
  logic [NUM_DRIVES-1:0] contained_seen;
  logic contain_rise;
  logic [ENTRY_W:0] tag_count;
  logic [ENTRY_W:0] nopin_count;
  logic [ENTRY_W:0] tag_sweep;
  logic [ENTRY_W:0] nopin_sweep;
  logic tag_added;
  logic nopin_added;

  // a freed walk slot sweeps the slot list once, because its head may belong to a full drive
  logic [ENTRY_W:0] walk_count;
  logic [ENTRY_W:0] walk_sweep;
  logic [ENTRY_W:0] walk_contain_sweep;
  logic walk_added;

  assign contain_rise = (contained & ~contained_seen) != '0;

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) wake_ready[d] = list_busy[d] && (sq_wake[d] || contained[d]);
    wake_ready[LIST_TAG] = list_busy[LIST_TAG] && (tags_coming || control_wake || tag_sweep != '0);
    wake_ready[LIST_NOPIN] = list_busy[LIST_NOPIN] && (nopin_credit != '0 || nopin_sweep != '0);
    wake_ready[LIST_PAGE] = list_busy[LIST_PAGE] && page_room;
    wake_ready[LIST_SGL] = list_busy[LIST_SGL] && ((walk_sweep != '0 && walk_open) || walk_contain_sweep != '0);
    for (int i = LISTS; i < LIST_ROWS; i++) wake_ready[i] = 1'b0;
    wake_any = !waking && wake_ready != '0;
  end

  // first ready list from the pointer on, else the first ready list; both are picked in parallel
  // to avoid a priority chain over the lists
  logic [LIST_ROWS-1:0] ready_after;
  logic [LIST_ROWS-1:0] lowest_after;
  logic [LIST_ROWS-1:0] lowest_any;

  function automatic logic [LIST_W-1:0] encode(logic [LIST_ROWS-1:0] onehot);
    encode = '0;
    for (int b = 0; b < LIST_W; b++) begin
      for (int i = 0; i < LIST_ROWS; i++) begin
        if (((i >> b) & 1) == 1) encode[b] = encode[b] | onehot[i];
      end
    end
  endfunction

  always_comb begin
    ready_after = wake_ready & ~((LIST_ROWS'(1) << wake_pointer) - 1'b1);
    lowest_after = ready_after & (~ready_after + 1'b1);
    lowest_any = wake_ready & (~wake_ready + 1'b1);
    wake_list = ready_after != '0 ? encode(lowest_after) : encode(lowest_any);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waking <= 1'b0;
      list_busy <= '0;
      sq_wake <= '0;
      control_wake <= 1'b0;
      nopin_credit <= '0;
      timer <= '0;
      wake_pointer <= '0;
      contained_seen <= '0;
      tag_count <= '0;
      nopin_count <= '0;
      tag_sweep <= '0;
      nopin_sweep <= '0;
      tag_added <= 1'b0;
      nopin_added <= 1'b0;
      walk_count <= '0;
      walk_sweep <= '0;
      walk_contain_sweep <= '0;
      walk_added <= 1'b0;
    end else begin
      contained_seen <= contained;
      timer <= timer + 1'b1;
      waking <= take;

      // pop the head in the cycle after take
      if (waking) begin
        wake_pointer <= (32'(active_list) + 1 >= LISTS) ? '0 : active_list + 1'b1;
        if (list_head[active_list] == list_tail[active_list]) list_busy[active_list] <= 1'b0;
      end
      if (push) list_busy[push_list] <= 1'b1;

      for (int d = 0; d < NUM_DRIVES; d++) begin
        if (timer == '1 || (freed && tag_drive[freed_tag] == DRIVE_W'(d))) sq_wake[d] <= 1'b1;
        else if (waking && active_list == LIST_W'(d)) sq_wake[d] <= 1'b0;
      end
      if (control_freed) control_wake <= 1'b1;
      else if (waking && active_list == LIST_W'(LIST_TAG)) control_wake <= 1'b0;
      nopin_credit <= nopin_credit + 5'((freed || timer == '1) && nopin_credit != 5'(CREDIT_MAX))
          - 5'(waking && active_list == LIST_W'(LIST_NOPIN) && nopin_credit != '0);

      // pushes are counted a cycle late to keep the counters off the commit path
      tag_added <= push && push_list == LIST_W'(LIST_TAG);
      nopin_added <= push && push_list == LIST_W'(LIST_NOPIN);
      tag_count <= tag_count + (ENTRY_W + 1)'(tag_added) - (ENTRY_W + 1)'(waking && active_list == LIST_W'(LIST_TAG));
      nopin_count <= nopin_count + (ENTRY_W + 1)'(nopin_added)
          - (ENTRY_W + 1)'(waking && active_list == LIST_W'(LIST_NOPIN));
      if (contain_rise) tag_sweep <= tag_count + (ENTRY_W + 1)'(tag_added);
      else if (waking && active_list == LIST_W'(LIST_TAG) && tag_sweep != '0) tag_sweep <= tag_sweep - 1'b1;
      if (contain_rise) nopin_sweep <= nopin_count + (ENTRY_W + 1)'(nopin_added);
      else if (waking && active_list == LIST_W'(LIST_NOPIN) && nopin_sweep != '0)
        nopin_sweep <= nopin_sweep - 1'b1;

      walk_added <= push && push_list == LIST_W'(LIST_SGL);
      walk_count <= walk_count + (ENTRY_W + 1)'(walk_added) - (ENTRY_W + 1)'(waking && active_list == LIST_W'(LIST_SGL));
      if (walk_freed) walk_sweep <= walk_count + (ENTRY_W + 1)'(walk_added);
      else if (waking && active_list == LIST_W'(LIST_SGL) && walk_sweep != '0) walk_sweep <= walk_sweep - 1'b1;
      if (contain_rise) walk_contain_sweep <= walk_count + (ENTRY_W + 1)'(walk_added);
      else if (waking && active_list == LIST_W'(LIST_SGL) && walk_contain_sweep != '0)
        walk_contain_sweep <= walk_contain_sweep - 1'b1;
    end
  end

  // a push never meets a pop of the same list, because the engine pushes only outside its wake cycle
  always_ff @(posedge clk) begin
    if (take) active_list <= wake_list;
    if (waking) list_head[active_list] <= next_data;
    if (push) begin
      list_tail[push_list] <= push_entry;
      if (!list_busy[push_list]) list_head[push_list] <= push_entry;
    end
    if (assign_tag) tag_drive[assigned_tag] <= assigned_drive;
  end

  assign waiting = list_busy != '0 || waking;
endmodule
