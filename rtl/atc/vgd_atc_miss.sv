module vgd_atc_miss
  import vgd_pkg::*;
  import vgd_atc_pkg::waiter_t;
#(
    parameter int unsigned WAITER_W = 10,
    parameter int unsigned WAITERS = 608
) (
    input logic clk,
    input logic rst_n,

    // new miss or re-request, at most one per cycle
    input  logic                      alloc_valid,
    input  logic       [ PASID_W-1:0] alloc_pasid,
    input  logic       [   VPN_W-1:0] alloc_vpn,
    input  page_size_e                alloc_size,
    input  logic                      alloc_waiter_valid,
    input  logic       [WAITER_W-1:0] alloc_waiter,
    input  logic                      alloc_need_write,
    input  logic                      alloc_pin,
    input  logic       [ DRIVE_W-1:0] alloc_stream,
    input  logic                      alloc_fresh,
    output logic       [ MISS_ID_W:0] free_count,
    output logic                      alloc_lost,

    // invalidation applied this cycle
    input logic               snoop_valid,
    input logic               snoop_global,
    input logic               snoop_sweep,
    input logic               snoop_first,
    input logic [  SET_W-1:0] snoop_set,
    input logic               snoop_pasid_valid,
    input logic [PASID_W-1:0] snoop_pasid,
    input logic [  VPN_W-1:0] snoop_vpn,
    input logic [  VPN_W-1:0] snoop_mask,

    // translation agent
    output logic      ats_treq_valid,
    input  logic      ats_treq_ready,
    output ats_treq_t ats_treq,
    input  logic      ats_tcpl_valid,
    input  ats_tcpl_t ats_tcpl,

    // install into the SRAM
    output logic                     fill_read_request,
    input  logic                     fill_read_grant,
    input  logic                     fill_match_valid,
    input  logic                     fill_match_hit,
    input  logic       [  WAY_W-1:0] fill_match_way,
    output logic                     fill_write_request,
    input  logic                     fill_write_grant,
    input  logic                     fill_installed,
    input  logic       [  WAY_W-1:0] fill_installed_way,
    output logic       [  SET_W-1:0] fill_set,
    output logic       [PASID_W-1:0] fill_pasid,
    output logic       [  VPN_W-1:0] fill_vpn,
    output logic       [  VPN_W-1:0] fill_ppn,
    output page_size_e               fill_size,
    output logic                     fill_read_permission,
    output logic                     fill_write_permission,
    output logic                     fill_drop,
    output logic                     fill_prefer_valid,
    output logic       [  WAY_W-1:0] fill_prefer_way,

    // answers to waiters
    output logic                         walk_valid,
    output logic          [WAITER_W-1:0] walk_waiter,
    output xlate_result_e                walk_result,
    output logic          [   VPN_W-1:0] walk_ppn,
    output page_size_e                   walk_size,
    output logic          [  SLOT_W-1:0] walk_slot,
    output logic                         walk_pin,
    output logic          [ PASID_W-1:0] walk_pasid,
    output logic          [   VPN_W-1:0] walk_vpn,
    output logic          [ DRIVE_W-1:0] walk_stream,
    input  logic                         walk_accept,

    // waiter address
    output logic       [VPN_W-1:0] walk_node_vpn
);
  localparam int unsigned PAGE_SIZES = 3;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_OPEN,
    ENTRY_DONE
  } entry_state_e;

  // entry state
  entry_state_e                    state               [MISS_ENTRIES];
  logic         [MISS_ENTRIES-1:0] pending;
  logic         [MISS_ENTRIES-1:0] sent;
  logic         [MISS_ENTRIES-1:0] stale;
  logic         [MISS_ENTRIES-1:0] owed;
  logic         [MISS_ENTRIES-1:0] invalidated;
  logic         [MISS_ENTRIES-1:0] has_waiters;
  logic         [     PASID_W-1:0] entry_pasid         [MISS_ENTRIES];
  logic         [       VPN_W-1:0] entry_vpn           [MISS_ENTRIES];
  page_size_e                      entry_key           [MISS_ENTRIES];
  logic         [       SET_W-1:0] entry_sets          [MISS_ENTRIES] [PAGE_SIZES];
  logic         [    WAITER_W-1:0] entry_head          [MISS_ENTRIES];
  logic         [    WAITER_W-1:0] entry_tail          [MISS_ENTRIES];
  tcpl_status_e                    entry_status        [MISS_ENTRIES];
  logic         [       VPN_W-1:0] entry_ppn           [MISS_ENTRIES];
  page_size_e                      entry_size          [MISS_ENTRIES];
  logic         [MISS_ENTRIES-1:0] entry_read;
  logic         [MISS_ENTRIES-1:0] entry_write;
  logic         [MISS_ENTRIES-1:0] write_wanted;
  logic         [MISS_ENTRIES-1:0] pin_waiter;
  logic         [MISS_ENTRIES-1:0] fill_owed;
  logic         [MISS_ENTRIES-1:0] walk_owed;
  logic         [MISS_ENTRIES-1:0] entry_installed;
  logic         [      SLOT_W-1:0] entry_slot          [MISS_ENTRIES];

  logic         [MISS_ENTRIES-1:0] snoop_hit;
  logic         [MISS_ENTRIES-1:0] region_hit;
  logic         [MISS_ENTRIES-1:0] mark_hit;
  logic         [MISS_ENTRIES-1:0] stale_hit;
  logic         [MISS_ENTRIES-1:0] done_hit;
  logic                            snoop_start;
  logic         [MISS_ENTRIES-1:0] set_match;
  logic         [MISS_ENTRIES-1:0] alloc_match;
  logic         [MISS_ENTRIES-1:0] free_vector;
  logic                            match_found;
  logic         [MISS_ENTRIES-1:0] match_below;
  logic         [MISS_ENTRIES-1:0] match_pick;
  logic                            free_found;
  logic         [MISS_ENTRIES-1:0] free_below;
  logic         [MISS_ENTRIES-1:0] free_pick;
  logic         [MISS_ENTRIES-1:0] merge_write;
  logic         [MISS_ENTRIES-1:0] new_write;
  logic         [MISS_ENTRIES-1:0] new_contents;
  logic                            alloc_new;
  logic                            alloc_merge;

  logic                            append_link;
  logic         [    WAITER_W-1:0] append_after;
  logic                            link_write;
  logic         [    WAITER_W-1:0] link_after;
  logic         [    WAITER_W-1:0] link_waiter;

  logic                            tcpl_accept;
  logic                            tcpl_expected;
  logic                            tcpl_discard;
  logic                            done_push;
  logic                            complete_valid;
  logic         [   MISS_ID_W-1:0] complete_index;
  logic                            complete_fill;
  logic                            complete_walk;
  logic                            done_valid;
  logic                            done_pop;
  logic         [   MISS_ID_W-1:0] done_index;

  logic         [   MISS_ID_W-1:0] install_start_index;
  logic         [   MISS_ID_W-1:0] install_index;
  logic                            install_done;
  logic                            install_installed;
  logic         [      SLOT_W-1:0] install_slot;
  logic                            install_free;

  logic                            request_load;
  logic         [   MISS_ID_W-1:0] request_index;
  logic                            request_found;

  logic         [   MISS_ID_W-1:0] engine_index;
  logic         [     PASID_W-1:0] engine_pasid;
  logic                            engine_finish;
  logic                            engine_defer;

  logic                            kept_any;
  logic         [    WAITER_W-1:0] kept_head;
  logic         [    WAITER_W-1:0] kept_tail;
  logic         [       VPN_W-1:0] kept_vpn;
  page_size_e                      kept_key;

  logic                            staged_valid;
  logic         [     PASID_W-1:0] staged_pasid;
  logic                            staged_waiter_valid;
  logic         [    WAITER_W-1:0] staged_waiter;
  waiter_t                         staged_node;
  logic                            staged_fresh;

  // alloc stage, so that the table match starts from flops. free_count drops when an alloc is staged and
  // comes back on a merge, so the lookup reservations also cover the alloc held here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
    end else begin
      staged_valid <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    staged_pasid <= alloc_pasid;
    staged_waiter_valid <= alloc_waiter_valid;
    staged_waiter <= alloc_waiter;
    staged_node.vpn <= alloc_vpn;
    staged_node.hint <= alloc_size;
    staged_node.need_write <= alloc_need_write;
    staged_node.pin <= alloc_pin;
    staged_node.stream <= alloc_stream;
    staged_fresh <= alloc_fresh;
  end

  always_comb begin
    for (int i = 0; i < MISS_ENTRIES; i++) begin
      set_match[i] = 1'b0;
      for (int k = 0; k < PAGE_SIZES; k++) begin
        if (entry_sets[i][k] == snoop_set) set_match[i] = 1'b1;
      end
    end
  end

  // invalidation compare over the 2 MiB region of each miss address. A sweep item reaches only the
  // entries that can install into its set.
  always_comb begin
    for (int i = 0; i < MISS_ENTRIES; i++) begin
      region_hit[i] = snoop_valid && (state[i] != ENTRY_FREE) && (snoop_global
          || ((!snoop_pasid_valid || (entry_pasid[i] == snoop_pasid))
          && (((entry_vpn[i] ^ snoop_vpn) & page_mask(PAGE_2M) & ~snoop_mask) == '0)));
      snoop_hit[i] = region_hit[i] && (snoop_global || !snoop_sweep || set_match[i]);
    end
  end

  // An invalidation marks a sent or done entry once, at its first item that reaches it, and never
  // one whose request left after it started, so a lap does not send a request again at each of its
  // three sets. owed holds the mark from the item that started the invalidation, or the lap of a
  // join, until a later item reaches it.
  assign snoop_start = snoop_valid && (snoop_first || snoop_global);

  always_comb begin
    for (int i = 0; i < MISS_ENTRIES; i++) begin
      mark_hit[i]  = snoop_hit[i] && (owed[i] || snoop_start);
      stale_hit[i] = mark_hit[i] && (state[i] == ENTRY_OPEN) && sent[i];
      done_hit[i]  = mark_hit[i] && (state[i] == ENTRY_DONE);
    end
  end

  // merge or allocate; a fresh lookup joins only an entry whose request has not left
  always_comb begin
    for (int i = 0; i < MISS_ENTRIES; i++) begin
      alloc_match[i] = (state[i] == ENTRY_OPEN) && (!staged_fresh || pending[i]) && (entry_pasid[i] == staged_pasid)
          && (write_wanted[i] || !staged_node.need_write)
          && (((entry_vpn[i] ^ staged_node.vpn) & page_mask(entry_key[i])) == '0);
      free_vector[i] = (state[i] == ENTRY_FREE);
    end
  end

  // The lowest matching and the lowest free entry are picked as one-hot vectors through a
  // prefix OR of five levels, which keeps an index encoder and its decoder off the path from the
  // table match to the entry enables.
  function automatic logic [MISS_ENTRIES-1:0] any_below(logic [MISS_ENTRIES-1:0] bits);
    any_below = bits << 1;
    for (int span = 1; span < MISS_ENTRIES; span *= 2) any_below = any_below | (any_below << span);
  endfunction

  assign match_below = any_below(alloc_match);
  assign free_below = any_below(free_vector);
  assign match_pick = alloc_match & ~match_below;
  assign free_pick = free_vector & ~free_below;
  assign match_found = alloc_match[MISS_ENTRIES-1] || match_below[MISS_ENTRIES-1];
  assign free_found = free_vector[MISS_ENTRIES-1] || free_below[MISS_ENTRIES-1];

  assign alloc_merge = staged_valid && match_found;
  assign alloc_new = staged_valid && !match_found && free_found;
  assign alloc_lost = staged_valid && !match_found && !free_found;
  assign merge_write = (staged_valid && staged_waiter_valid) ? match_pick : '0;
  assign new_write = alloc_new ? free_pick : '0;

  // The contents of the lowest free entry are written by every staged alloc, also by one that
  // merges. Nothing reads the contents of a free entry, and their enables then wait on no match.
  assign new_contents = staged_valid ? free_pick : '0;
  assign append_link = alloc_merge && staged_waiter_valid && ((match_pick & has_waiters) != '0);

  always_comb begin
    append_after = '0;
    for (int i = 0; i < MISS_ENTRIES; i++) begin
      if (match_pick[i]) append_after |= entry_tail[i];
    end
  end

  // A merge links its waiter to the old tail one cycle later, so the table match ends at flops and
  // not at the link RAM's write address. The walk reads only the lists of done entries, and an entry
  // completed in the merge cycle is walked at the earliest three cycles later.
  always_ff @(posedge clk) begin
    if (!rst_n) link_write <= 1'b0;
    else link_write <= append_link;
  end

  always_ff @(posedge clk) begin
    link_after  <= append_after;
    link_waiter <= staged_waiter;
  end

  // agent completion
  assign tcpl_accept = ats_tcpl_valid;
  assign tcpl_expected = (state[ats_tcpl.id] == ENTRY_OPEN) && sent[ats_tcpl.id] && !pending[ats_tcpl.id];
  assign tcpl_discard = stale[ats_tcpl.id] || stale_hit[ats_tcpl.id];
  assign done_push = tcpl_accept && tcpl_expected && !tcpl_discard;

  // a completion is sorted a cycle after it is taken, once a merge in that cycle is in has_waiters
  always_ff @(posedge clk) begin
    if (!rst_n) complete_valid <= 1'b0;
    else complete_valid <= done_push;
  end

  always_ff @(posedge clk) begin
    complete_index <= ats_tcpl.id;
  end

  assign complete_fill = (entry_status[complete_index] == TCPL_SUCCESS)
      && (entry_read[complete_index] || entry_write[complete_index]);
  assign complete_walk = has_waiters[complete_index] || !complete_fill;

  /* verilator lint_off PINCONNECTEMPTY */
  // an entry is queued at most once, so the queue never fills
  vgd_fifo #(
      .WIDTH(MISS_ID_W),
      .DEPTH(MISS_ENTRIES)
  ) u_done_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(complete_valid && complete_walk),
      .push_ready(),
      .push_data(complete_index),
      .pop_valid(done_valid),
      .pop_ready(done_pop),
      .pop_data(done_index),
      .count()
  );

  vgd_atc_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .queue_valid(complete_valid && complete_fill),
      .queue_first(has_waiters[complete_index]),
      .queue_index(complete_index),
      .start_index(install_start_index),
      .start_pasid(entry_pasid[install_start_index]),
      .start_vpn(entry_vpn[install_start_index]),
      .start_ppn(entry_ppn[install_start_index]),
      .start_size(entry_size[install_start_index]),
      .start_read(entry_read[install_start_index]),
      .start_write(entry_write[install_start_index]),
      .index(install_index),
      .usable(!invalidated[install_index] && !mark_hit[install_index]),
      .fill_read_request(fill_read_request),
      .fill_read_grant(fill_read_grant),
      .fill_match_valid(fill_match_valid),
      .fill_match_hit(fill_match_hit),
      .fill_match_way(fill_match_way),
      .fill_write_request(fill_write_request),
      .fill_write_grant(fill_write_grant),
      .fill_installed(fill_installed),
      .fill_installed_way(fill_installed_way),
      .fill_set(fill_set),
      .fill_pasid(fill_pasid),
      .fill_vpn(fill_vpn),
      .fill_ppn(fill_ppn),
      .fill_size(fill_size),
      .fill_read_permission(fill_read_permission),
      .fill_write_permission(fill_write_permission),
      .fill_drop(fill_drop),
      .fill_prefer_valid(fill_prefer_valid),
      .fill_prefer_way(fill_prefer_way),
      .done(install_done),
      .done_installed(install_installed),
      .done_slot(install_slot)
  );

  // an entry whose walk ended first, or ends in this cycle, is freed by its install. The entry is
  // then free in the next cycle, where the install engine makes no SRAM request, so a waiting
  // lookup can take it before a re-request does.
  assign install_free = install_done
      && (!walk_owed[install_index] || (engine_defer && (engine_index == install_index)));

  // request issue
  always_comb begin
    request_found = |pending;
    request_index = '0;
    for (int i = MISS_ENTRIES - 1; i >= 0; i--) begin
      if (pending[i]) request_index = MISS_ID_W'(i);
    end
  end

  assign request_load = request_found && (!ats_treq_valid || ats_treq_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ats_treq_valid <= 1'b0;
    end else if (!ats_treq_valid || ats_treq_ready) begin
      ats_treq_valid <= request_found;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      ats_treq.id <= request_index;
      ats_treq.pasid_valid <= 1'b1;
      ats_treq.pasid <= entry_pasid[request_index];
      ats_treq.vpn <= entry_vpn[request_index];
      ats_treq.no_write <= !write_wanted[request_index];
    end
  end

  // entry control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < MISS_ENTRIES; i++) state[i] <= ENTRY_FREE;
      pending <= '0;
      sent <= '0;
      stale <= '0;
      owed <= '0;
      invalidated <= '0;
      has_waiters <= '0;
      pin_waiter <= '0;
      fill_owed <= '0;
      walk_owed <= '0;
      free_count <= (MISS_ID_W + 1)'(MISS_ENTRIES);
    end else begin
      for (int i = 0; i < MISS_ENTRIES; i++) begin
        // a done entry has sent its request too
        if (stale_hit[i] || done_hit[i]) begin
          owed[i] <= 1'b0;
        end else if (snoop_start && region_hit[i] && sent[i]) begin
          owed[i] <= 1'b1;
        end
        if (stale_hit[i]) stale[i] <= 1'b1;
        if (done_hit[i]) invalidated[i] <= 1'b1;
      end

      if (request_load) begin
        pending[request_index] <= 1'b0;
        sent[request_index] <= 1'b1;
        owed[request_index] <= 1'b0;
      end

      if (tcpl_accept && tcpl_expected) begin
        if (tcpl_discard) begin
          stale[ats_tcpl.id] <= 1'b0;
          sent[ats_tcpl.id] <= 1'b0;
          pending[ats_tcpl.id] <= 1'b1;
        end else begin
          state[ats_tcpl.id] <= ENTRY_DONE;
          invalidated[ats_tcpl.id] <= 1'b0;
        end
      end

      for (int i = 0; i < MISS_ENTRIES; i++) begin
        if (merge_write[i]) begin
          has_waiters[i] <= 1'b1;
          if (staged_node.pin) pin_waiter[i] <= 1'b1;
        end

        if (new_write[i]) begin
          state[i] <= ENTRY_OPEN;
          pending[i] <= 1'b1;
          sent[i] <= 1'b0;
          stale[i] <= 1'b0;
          invalidated[i] <= 1'b0;
          has_waiters[i] <= staged_waiter_valid;
          pin_waiter[i] <= staged_waiter_valid && staged_node.pin;
        end
      end

      if (complete_valid) begin
        fill_owed[complete_index] <= complete_fill;
        walk_owed[complete_index] <= complete_walk;
      end
      if (install_done) fill_owed[install_index] <= 1'b0;
      if (engine_defer) walk_owed[engine_index] <= 1'b0;

      // a reopened entry keeps its pin flag, which may then be set without a pin waiter
      if (engine_finish) begin
        sent[engine_index] <= 1'b0;
        stale[engine_index] <= 1'b0;
        invalidated[engine_index] <= 1'b0;
        has_waiters[engine_index] <= kept_any;
        pending[engine_index] <= kept_any;
        state[engine_index] <= kept_any ? ENTRY_OPEN : ENTRY_FREE;
      end

      if (install_free) begin
        sent[install_index] <= 1'b0;
        stale[install_index] <= 1'b0;
        invalidated[install_index] <= 1'b0;
        has_waiters[install_index] <= 1'b0;
        pending[install_index] <= 1'b0;
        state[install_index] <= ENTRY_FREE;
      end

      free_count <= free_count - (MISS_ID_W + 1)'(alloc_valid) + (MISS_ID_W + 1)'(staged_valid && !alloc_new)
          + (MISS_ID_W + 1)'(engine_finish && !kept_any) + (MISS_ID_W + 1)'(install_free);
    end
  end

  // entry contents
  always_ff @(posedge clk) begin
    for (int i = 0; i < MISS_ENTRIES; i++) begin
      if (merge_write[i]) begin
        entry_tail[i] <= staged_waiter;
        if (!has_waiters[i]) entry_head[i] <= staged_waiter;
      end
      if (new_contents[i]) begin
        entry_pasid[i] <= staged_pasid;
        entry_vpn[i]   <= staged_node.vpn;
        entry_key[i]   <= staged_node.hint;
        entry_head[i]  <= staged_waiter;
        entry_tail[i]  <= staged_waiter;
        for (int k = 0; k < PAGE_SIZES; k++) begin
          entry_sets[i][k] <=
              atc_set_index(staged_pasid, staged_node.vpn & page_mask(page_size_e'(k)), page_size_e'(k));
        end
      end
    end
    if (tcpl_accept && tcpl_expected && !tcpl_discard) begin
      entry_status[ats_tcpl.id] <= ats_tcpl.status;
      entry_ppn[ats_tcpl.id] <= ats_tcpl.ppn;
      entry_size[ats_tcpl.id] <= ats_tcpl.page_size;
      entry_read[ats_tcpl.id] <= ats_tcpl.read;
      entry_write[ats_tcpl.id] <= ats_tcpl.write;
    end
    if (complete_valid) entry_installed[complete_index] <= 1'b0;
    if (install_done) begin
      entry_installed[install_index] <= install_installed;
      entry_slot[install_index] <= install_slot;
    end
    if (engine_finish && kept_any) begin
      entry_head[engine_index] <= kept_head;
      entry_tail[engine_index] <= kept_tail;
      entry_vpn[engine_index]  <= kept_vpn;
      entry_key[engine_index]  <= kept_key;
      for (int k = 0; k < PAGE_SIZES; k++) begin
        entry_sets[engine_index][k] <=
            atc_set_index(engine_pasid, kept_vpn & page_mask(page_size_e'(k)), page_size_e'(k));
      end
    end
  end

  // waiter walk
  vgd_atc_walk #(
      .WAITER_W(WAITER_W),
      .WAITERS (WAITERS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .done_valid(done_valid),
      .done_index(done_index),
      .done_pop(done_pop),
      .done_status(entry_status[done_index]),
      .done_pasid(entry_pasid[done_index]),
      .done_vpn(entry_vpn[done_index]),
      .done_ppn(entry_ppn[done_index]),
      .done_size(entry_size[done_index]),
      .done_read(entry_read[done_index]),
      .done_write(entry_write[done_index]),
      .engine_index(engine_index),
      .engine_usable(!invalidated[engine_index] && !mark_hit[engine_index]),
      .engine_has_waiters(has_waiters[engine_index]),
      .engine_pin_waiter(pin_waiter[engine_index]),
      .engine_fill_owed(fill_owed[engine_index]),
      .engine_entry_installed(entry_installed[engine_index]),
      .engine_entry_slot(entry_slot[engine_index]),
      .engine_head(entry_head[engine_index]),
      .engine_tail(entry_tail[engine_index]),
      .engine_finish(engine_finish),
      .engine_defer(engine_defer),
      .engine_pasid(engine_pasid),
      .kept_any(kept_any),
      .kept_head(kept_head),
      .kept_tail(kept_tail),
      .kept_vpn(kept_vpn),
      .kept_key(kept_key),
      .waiter_write(staged_valid && (alloc_merge || alloc_new) && staged_waiter_valid),
      .waiter_write_index(staged_waiter),
      .waiter_write_data(staged_node),
      .append_link(link_write),
      .append_after(link_after),
      .append_waiter(link_waiter),
      .walk_valid(walk_valid),
      .walk_waiter(walk_waiter),
      .walk_result(walk_result),
      .walk_ppn(walk_ppn),
      .walk_size(walk_size),
      .walk_slot(walk_slot),
      .walk_pin(walk_pin),
      .walk_pasid(walk_pasid),
      .walk_vpn(walk_vpn),
      .walk_stream(walk_stream),
      .walk_accept(walk_accept),
      .walk_node_vpn(walk_node_vpn)
  );

  // a waiter that needs write permission never joins an entry that asks for reading only
  always_ff @(posedge clk) begin
    for (int i = 0; i < MISS_ENTRIES; i++) begin
      if (new_contents[i]) write_wanted[i] <= staged_node.need_write;
    end
  end
endmodule
