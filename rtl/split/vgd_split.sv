module vgd_split
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.unit      cfg,
    vgd_stream_if.sink   request,
    vgd_xlate_if.client  xlate,
    vgd_stream_if.source unpin,
    vgd_stream_if.source sq_reserve,
    vgd_stream_if.source command,
    vgd_tag_if.writer    tag_write,
    vgd_stream_if.source cut,
    vgd_stream_if.sink   tag_free
);
  localparam int unsigned REMAIN_W = NLB_W + 13;
  localparam int unsigned SLOT_ID_W = MISS_ID_W;
  localparam int unsigned LISTS = NUM_DRIVES + 2;
  localparam int unsigned LIST_W = $clog2(LISTS);
  localparam int unsigned LIST_TAG = NUM_DRIVES;
  localparam int unsigned LIST_NOPIN = NUM_DRIVES + 1;
  localparam int unsigned CREDIT_MAX = 31;
  localparam int unsigned TIMER_W = 8;
  localparam logic [CMD_LEN_W-1:0] MAX_COMMAND = CMD_LEN_W'(WINDOW_BYTES);

  typedef struct packed {
    logic [7:0] opcode;
    logic [DRIVE_W-1:0] drive;
    logic [31:0] nsid;
    logic [PASID_W-1:0] pasid;
    logic [63:0] va;
    logic [63:0] slba;
    logic [REMAIN_W-1:0] remaining;
  } context_t;

  typedef struct packed {
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic checked;
  } lookup_t;

  typedef struct packed {
    logic [MISS_ID_W-1:0] id;
    logic [RID_W-1:0] rid;
    logic precheck;
    xlate_result_e result;
    page_size_e page_size;
    logic [SLOT_W-1:0] slot;
  } answer_t;

  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_WAKE,
    ENGINE_READ,
    ENGINE_SIZE,
    ENGINE_COMMIT
  } engine_e;

  logic running;
  logic tags_ready;
  engine_e state;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // request context and lookup tables, indexed by rid
  // writes land a cycle late without forwarding. a rid written here next reaches a read
  // through the run fifo or a new answer, both several cycles later
  logic context_write;
  logic [RID_W-1:0] context_write_rid;
  context_t context_write_data;
  logic context_read;
  logic [RID_W-1:0] context_read_rid;
  context_t context_data;

  logic lookup_write;
  logic [RID_W-1:0] lookup_write_rid;
  lookup_t lookup_write_data;
  logic lookup_read;
  logic [RID_W-1:0] lookup_read_rid;
  lookup_t lookup_data;

  vgd_split_table #(
      .DEPTH(NUM_RIDS),
      .WIDTH($bits(context_t))
  ) u_context (
      .clk(clk),
      .rst_n(rst_n),
      .write(context_write),
      .write_addr(context_write_rid),
      .write_data(context_write_data),
      .read(context_read),
      .read_addr(context_read_rid),
      .read_data(context_data)
  );

  vgd_split_table #(
      .DEPTH(NUM_RIDS),
      .WIDTH($bits(lookup_t))
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .write(lookup_write),
      .write_addr(lookup_write_rid),
      .write_data(lookup_write_data),
      .read(lookup_read),
      .read_addr(lookup_read_rid),
      .read_data(lookup_data)
  );

  // run queue of rids waiting for a translation slot
  logic run_push;
  logic [RID_W-1:0] run_push_rid;
  logic run_valid;
  logic [RID_W-1:0] run_rid;
  logic run_pop;
  // at most one entry per rid and one answer per lookup slot, so neither fifo can overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic run_full;
  /* verilator lint_on UNUSEDSIGNAL */

  vgd_split_fifo #(
      .WIDTH(RID_W),
      .DEPTH(NUM_RIDS)
  ) u_run (
      .clk(clk),
      .rst_n(rst_n),
      .push(run_push),
      .push_data(run_push_rid),
      .out_valid(run_valid),
      .out_data(run_rid),
      .pop(run_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .pending(),
      /* verilator lint_on PINCONNECTEMPTY */
      .full(run_full)
  );

  // intake
  /* verilator lint_off UNUSEDSIGNAL */
  // the ring index travels to the completion engine on open, not through here
  request_t incoming;
  /* verilator lint_on UNUSEDSIGNAL */
  logic intake;
  logic [REMAIN_W-1:0] incoming_bytes;

  assign incoming = request.data;
  assign request.ready = running && tags_ready && state == ENGINE_IDLE;
  assign intake = request.valid && request.ready;
  assign incoming_bytes = (REMAIN_W'(incoming.nlb) + 1'b1) << cfg.drive[incoming.drive].lba_shift;

  // translation slots
  answer_t answer_in;
  answer_t answer;
  logic answer_valid;
  logic answer_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic answer_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PRE_SLOTS-1:0] slot_busy;
  logic [RID_W-1:0] slot_rid[PRE_SLOTS];
  logic [PRE_SLOTS-1:0] slot_precheck;
  logic [SLOT_ID_W-1:0] free_slot;
  logic lookup_pending;
  logic [SLOT_ID_W-1:0] lookup_slot;
  xlate_req_t lookup_request;
  logic lookup_request_valid;

  always_comb begin
    free_slot = '0;
    for (int i = PRE_SLOTS - 1; i >= 0; i--) begin
      if (!slot_busy[i]) free_slot = SLOT_ID_W'(i);
    end
  end

  assign run_pop = run_valid && (slot_busy != '1) && !lookup_pending && !lookup_request_valid;
  assign lookup_read = run_pop;
  assign lookup_read_rid = run_rid;

  assign xlate.req_valid = lookup_request_valid;
  assign xlate.req = lookup_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
      lookup_pending <= 1'b0;
      lookup_request_valid <= 1'b0;
    end else begin
      lookup_pending <= run_pop;
      if (lookup_pending) lookup_request_valid <= 1'b1;
      else if (xlate.req_ready) lookup_request_valid <= 1'b0;
      for (int i = 0; i < PRE_SLOTS; i++) begin
        if (run_pop && free_slot == SLOT_ID_W'(i)) slot_busy[i] <= 1'b1;
        else if (answer_pop && answer.id == SLOT_ID_W'(i)) slot_busy[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run_pop) begin
      slot_rid[free_slot] <= run_rid;
      lookup_slot <= free_slot;
    end
    if (lookup_pending) begin
      slot_precheck[lookup_slot] <= !lookup_data.checked;
      lookup_request.id <= lookup_slot;
      lookup_request.pasid <= lookup_data.pasid;
      lookup_request.vpn <= lookup_data.vpn;
      lookup_request.need_write <= 1'b1;
      lookup_request.pin <= lookup_data.checked;
      lookup_request.fresh <= 1'b0;
    end
  end

  // translation answers, queued for the engine; a slot stays busy until its answer is
  // taken, which bounds the queue at one entry per slot

  always_comb begin
    answer_in.id = xlate.rsp.id;
    answer_in.rid = slot_rid[xlate.rsp.id];
    answer_in.precheck = slot_precheck[xlate.rsp.id];
    answer_in.result = xlate.rsp.result;
    answer_in.page_size = xlate.rsp.page_size;
    answer_in.slot = xlate.rsp.slot;
  end

  vgd_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(PRE_SLOTS)
  ) u_answers (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(xlate.rsp_valid),
      .push_ready(answer_room),
      .push_data(answer_in),
      .pop_valid(answer_valid),
      .pop_ready(answer_pop),
      .pop_data(answer),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // tags
  logic main_valid;
  logic main_pending;
  logic [TAG_W-1:0] main_tag;
  logic [GEN_W-1:0] main_generation;
  logic control_valid;
  logic [TAG_W-1:0] control_tag;
  logic [GEN_W-1:0] control_generation;
  logic take_main;
  logic take_control;
  logic control_freed;
  logic [TAG_W-1:0] freed_tag;
  logic freed;

  vgd_split_tags u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .ready(tags_ready),
      .free_valid(tag_free.valid),
      .free_ready(tag_free.ready),
      .free_tag(tag_free.data),
      .main_valid(main_valid),
      .main_pending(main_pending),
      .main_tag(main_tag),
      .main_generation(main_generation),
      .control_valid(control_valid),
      .control_tag(control_tag),
      .control_generation(control_generation),
      .take_main(take_main),
      .take_control(take_control),
      .control_freed(control_freed)
  );

  assign freed = tag_free.valid && tag_free.ready;
  assign freed_tag = tag_free.data;

  // drive of every tag, to wake the drive's SQ waiters when one of its tags is freed
  logic [DRIVE_W-1:0] tag_drive[NUM_TAGS];

  // wait lists, linked through one next-pointer memory
  logic [RID_W-1:0] list_head[LISTS];
  logic [RID_W-1:0] list_tail[LISTS];
  logic [LISTS-1:0] list_busy;
  logic next_write;
  logic [RID_W-1:0] next_write_rid;
  logic [RID_W-1:0] next_write_data;
  logic next_read;
  logic [RID_W-1:0] next_data;
  logic [LIST_W-1:0] wake_list;
  logic [LIST_W-1:0] active_list;
  logic wake_any;
  logic push_list;
  logic [LIST_W-1:0] push_list_index;
  logic [RID_W-1:0] push_list_rid;

  vgd_ram_1r1w #(
      .DEPTH(NUM_RIDS),
      .WIDTH(RID_W)
  ) u_next (
      .clk(clk),
      .write(next_write),
      .write_addr(next_write_rid),
      .write_data(next_write_data),
      .read(next_read),
      .read_addr(list_head[wake_list]),
      .read_data(next_data)
  );

  assign next_write = push_list && list_busy[push_list_index];
  assign next_write_rid = list_tail[push_list_index];
  assign next_write_data = push_list_rid;

  // wake conditions
  logic [NUM_DRIVES-1:0] sq_wake;
  logic control_wake;
  logic [4:0] nopin_credit;
  logic [TIMER_W-1:0] timer;
  logic [LISTS-1:0] wake_ready;
  logic [LIST_W-1:0] wake_pointer;
  logic prefer_wake;

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) wake_ready[d] = list_busy[d] && sq_wake[d];
    wake_ready[LIST_TAG] = list_busy[LIST_TAG] && (main_valid || main_pending || control_wake);
    wake_ready[LIST_NOPIN] = list_busy[LIST_NOPIN] && (nopin_credit != '0);
    wake_any = wake_ready != '0;
    wake_list = '0;
    for (int i = LISTS - 1; i >= 0; i--) begin
      logic [LIST_W-1:0] candidate;
      candidate = (32'(wake_pointer) + i >= LISTS) ? LIST_W'(32'(wake_pointer) + i - LISTS)
          : LIST_W'(32'(wake_pointer) + i);
      if (wake_ready[candidate]) wake_list = candidate;
    end
  end

  // engine, one event at a time
  // the context row read for an answer stays on the memory output until the next read,
  // which only happens back in idle, so commit uses it directly
  /* verilator lint_off UNUSEDSIGNAL */
  // the slot id is done with once the answer leaves the queue
  answer_t event_answer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take_answer;
  logic take_wake;
  logic [CMD_LEN_W-1:0] cut_bytes;
  logic [CMD_LEN_W-1:0] blocks;
  logic cut_last;
  logic cut_low;
  logic [3:0] drive_mdts;
  logic [3:0] drive_lba_shift;

  logic cut_room;
  logic command_room;
  logic unpin_room;
  logic cut_push;
  cut_t cut_data;
  logic command_push;
  command_t command_data;
  logic unpin_push;

  assign take_answer = state == ENGINE_IDLE && answer_valid && (!prefer_wake || !wake_any);
  assign take_wake = state == ENGINE_IDLE && wake_any && !take_answer;
  assign answer_pop = take_answer;
  assign next_read = take_wake;
  assign context_read = take_answer;
  assign context_read_rid = answer.rid;
  assign drive_mdts = cfg.drive[context_data.drive].mdts;
  assign drive_lba_shift = cfg.drive[context_data.drive].lba_shift;

  // command length: the first of request end, page end, 128 KiB boundary and transfer limit
  // the three limits are registered in read and the length is chosen in size
  logic [21:0] page_bytes;
  logic [21:0] to_page_end;
  logic [CMD_LEN_W-1:0] to_window_end;
  logic [CMD_LEN_W-1:0] transfer_limit;
  logic [REMAIN_W-1:0] page_limit;
  logic [REMAIN_W-1:0] window_limit;
  logic [REMAIN_W-1:0] drive_limit;
  logic [REMAIN_W-1:0] request_or_page;
  logic [REMAIN_W-1:0] window_or_drive;
  logic [CMD_LEN_W-1:0] length;
  logic [CMD_LEN_W-1:0] va_low;
  logic [REMAIN_W-1:0] low_room;
  logic fits_low;

  always_comb begin
    unique case (event_answer.page_size)
      PAGE_64K: page_bytes = 22'h01_0000;
      PAGE_2M:  page_bytes = 22'h20_0000;
      default:  page_bytes = 22'h00_1000;
    endcase
    to_page_end   = page_bytes - (context_data.va[21:0] & (page_bytes - 1'b1));
    to_window_end = MAX_COMMAND - CMD_LEN_W'(context_data.va[WINDOW_SHIFT-1:0]);
    if (drive_mdts == '0 || drive_mdts > 4'd5) transfer_limit = MAX_COMMAND;
    else transfer_limit = CMD_LEN_W'(1) << (PAGE_SHIFT + 32'(drive_mdts));
  end

  assign request_or_page = (page_limit < context_data.remaining) ? page_limit : context_data.remaining;
  assign window_or_drive = (drive_limit < window_limit) ? drive_limit : window_limit;
  assign length = CMD_LEN_W'((window_or_drive < request_or_page) ? window_or_drive : request_or_page);

  // the command stays in the lower half window when any of the four limits does
  assign va_low = CMD_LEN_W'(context_data.va[WINDOW_SHIFT-1:0]);
  assign low_room = REMAIN_W'(CMD_LEN_W'(HALF_WINDOW_BYTES) - va_low);
  assign fits_low = va_low <= CMD_LEN_W'(HALF_WINDOW_BYTES)
      && (context_data.remaining <= low_room || page_limit <= low_room
      || window_limit <= low_room || drive_limit <= low_room);

  // commit decision
  logic tag_available;
  logic use_control;
  logic outputs_room;
  logic commit_try;
  logic commit;
  logic [TAG_W-1:0] chosen_tag;
  logic [GEN_W-1:0] chosen_generation;

  assign use_control = cut_low && control_valid;
  assign tag_available = use_control || main_valid;
  assign outputs_room = cut_room && command_room && unpin_room;
  assign commit_try = state == ENGINE_COMMIT && outputs_room && tag_available;
  assign sq_reserve.valid = commit_try;
  assign sq_reserve.data = context_data.drive;
  assign commit = commit_try && sq_reserve.ready;
  assign take_control = commit && use_control;
  assign take_main = commit && !use_control;
  assign chosen_tag = use_control ? control_tag : main_tag;
  assign chosen_generation = use_control ? control_generation : main_generation;

  // the engine owns the table writes except on intake, which only runs while it is idle
  always_comb begin
    context_write = intake;
    context_write_rid = incoming.rid;
    context_write_data.opcode = incoming.opcode;
    context_write_data.drive = incoming.drive;
    context_write_data.nsid = incoming.nsid;
    context_write_data.pasid = incoming.pasid;
    context_write_data.va = incoming.dst_va;
    context_write_data.slba = incoming.slba;
    context_write_data.remaining = incoming_bytes;

    lookup_write = intake;
    lookup_write_rid = incoming.rid;
    lookup_write_data.pasid = incoming.pasid;
    lookup_write_data.vpn = incoming.cpl_va[63:PAGE_SHIFT];
    lookup_write_data.checked = 1'b0;

    run_push = intake;
    run_push_rid = incoming.rid;

    push_list = 1'b0;
    push_list_index = '0;
    push_list_rid = event_answer.rid;

    cut_push = 1'b0;
    cut_data = '{rid: event_answer.rid, command: 1'b0, last: 1'b1, halt: 1'b0, status: STATUS_SUCCESS};
    command_push = 1'b0;
    unpin_push = 1'b0;

    unique case (state)
      ENGINE_WAKE: begin
        run_push = 1'b1;
        run_push_rid = list_head[active_list];
      end
      ENGINE_READ: begin
        if (event_answer.precheck) begin
          if (event_answer.result == XLATE_HIT || event_answer.result == XLATE_NOPIN) begin
            lookup_write = 1'b1;
            lookup_write_rid = event_answer.rid;
            lookup_write_data.pasid = context_data.pasid;
            lookup_write_data.vpn = context_data.va[63:PAGE_SHIFT];
            lookup_write_data.checked = 1'b1;
            run_push = 1'b1;
            run_push_rid = event_answer.rid;
          end else begin
            cut_push = cut_room;
            cut_data.halt = 1'b1;
          end
        end else if (event_answer.result == XLATE_NOPIN) begin
          push_list = 1'b1;
          push_list_index = LIST_W'(LIST_NOPIN);
        end else if (event_answer.result != XLATE_HIT) begin
          cut_push = cut_room;
          cut_data.status = STATUS_TRANSLATION_FAULT;
        end
      end
      ENGINE_COMMIT: begin
        if (commit) begin
          cut_push = 1'b1;
          cut_data.command = 1'b1;
          cut_data.last = cut_last;
          command_push = 1'b1;
          context_write = !cut_last;
          context_write_rid = event_answer.rid;
          context_write_data = context_data;
          context_write_data.va = context_data.va + 64'(cut_bytes);
          context_write_data.slba = context_data.slba + 64'(blocks);
          context_write_data.remaining = context_data.remaining - REMAIN_W'(cut_bytes);
          lookup_write = !cut_last;
          lookup_write_rid = event_answer.rid;
          lookup_write_data.pasid = context_data.pasid;
          lookup_write_data.vpn = context_write_data.va[63:PAGE_SHIFT];
          lookup_write_data.checked = 1'b1;
          run_push = !cut_last;
          run_push_rid = event_answer.rid;
        end else if (outputs_room && !tag_available && !main_pending) begin
          unpin_push = 1'b1;
          push_list = 1'b1;
          push_list_index = LIST_W'(LIST_TAG);
        end else if (commit_try) begin
          unpin_push = 1'b1;
          push_list = 1'b1;
          push_list_index = LIST_W'(context_data.drive);
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    command_data.tag = chosen_tag;
    command_data.generation = chosen_generation;
    command_data.drive = context_data.drive;
    command_data.opcode = context_data.opcode;
    command_data.nsid = context_data.nsid;
    command_data.slba = context_data.slba;
    command_data.nlb = NLB_W'(blocks - 1'b1);
    command_data.offset = context_data.va[WINDOW_SHIFT-1:0];
    command_data.length = cut_bytes;
  end

  // tag write, registered
  // it leaves in the cycle the command can first leave the command fifo, and sub holds a
  // command for two cycles before its queue write, so the tag is known before a drive sees it
  always_ff @(posedge clk) begin
    if (!rst_n) tag_write.valid <= 1'b0;
    else tag_write.valid <= commit;
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      tag_write.data.tag <= chosen_tag;
      tag_write.data.entry.rid <= event_answer.rid;
      tag_write.data.entry.drive <= context_data.drive;
      tag_write.data.entry.opcode <= context_data.opcode;
      tag_write.data.entry.va <= context_data.va;
      tag_write.data.entry.length <= cut_bytes;
      tag_write.data.entry.pasid <= context_data.pasid;
      tag_write.data.entry.page_size <= event_answer.page_size;
      tag_write.data.entry.generation <= chosen_generation;
      tag_write.data.entry.slot <= event_answer.slot;
      tag_write.data.entry.pinned <= 1'b1;
    end
  end

  // engine sequencing and list state
  logic read_done;

  always_comb begin
    read_done = 1'b1;
    if (event_answer.precheck)
      read_done = (event_answer.result == XLATE_HIT || event_answer.result == XLATE_NOPIN) || cut_room;
    else if (event_answer.result == XLATE_NOT_PRESENT || event_answer.result == XLATE_FAULT)
      read_done = cut_room;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ENGINE_IDLE;
      list_busy <= '0;
      sq_wake <= '0;
      control_wake <= 1'b0;
      nopin_credit <= '0;
      timer <= '0;
      wake_pointer <= '0;
      prefer_wake <= 1'b0;
    end else begin
      timer <= timer + 1'b1;

      unique case (state)
        ENGINE_IDLE: begin
          if (take_answer) begin
            state <= ENGINE_READ;
            prefer_wake <= 1'b1;
          end else if (take_wake) begin
            state <= ENGINE_WAKE;
            prefer_wake <= 1'b0;
          end
        end
        ENGINE_WAKE: begin
          state <= ENGINE_IDLE;
          wake_pointer <= (32'(active_list) + 1 >= LISTS) ? '0 : active_list + 1'b1;
          if (list_head[active_list] == list_tail[active_list]) list_busy[active_list] <= 1'b0;
        end
        ENGINE_READ: begin
          if (!event_answer.precheck && event_answer.result == XLATE_HIT) state <= ENGINE_SIZE;
          else if (read_done) state <= ENGINE_IDLE;
        end
        ENGINE_SIZE: state <= ENGINE_COMMIT;
        ENGINE_COMMIT: begin
          if (commit || unpin_push) state <= ENGINE_IDLE;
        end
        default: state <= ENGINE_IDLE;
      endcase

      if (push_list) list_busy[push_list_index] <= 1'b1;

      // wake flags
      for (int d = 0; d < NUM_DRIVES; d++) begin
        if (timer == '1 || (freed && tag_drive[freed_tag] == DRIVE_W'(d))) sq_wake[d] <= 1'b1;
        else if (state == ENGINE_WAKE && active_list == LIST_W'(d)) sq_wake[d] <= 1'b0;
      end
      if (control_freed) control_wake <= 1'b1;
      else if (state == ENGINE_WAKE && active_list == LIST_W'(LIST_TAG)) control_wake <= 1'b0;
      nopin_credit <= nopin_credit + 5'((freed || timer == '1) && nopin_credit != 5'(CREDIT_MAX))
          - 5'(state == ENGINE_WAKE && active_list == LIST_W'(LIST_NOPIN));
    end
  end

  always_ff @(posedge clk) begin
    if (take_answer) event_answer <= answer;
    if (take_wake) active_list <= wake_list;
    if (state == ENGINE_WAKE) list_head[active_list] <= next_data;
    if (push_list) begin
      list_tail[push_list_index] <= push_list_rid;
      if (!list_busy[push_list_index]) list_head[push_list_index] <= push_list_rid;
    end
    if (state == ENGINE_READ) begin
      page_limit   <= REMAIN_W'(to_page_end);
      window_limit <= REMAIN_W'(to_window_end);
      drive_limit  <= REMAIN_W'(transfer_limit);
    end
    if (state == ENGINE_SIZE) begin
      cut_bytes <= length;
      cut_last <= context_data.remaining <= page_limit && context_data.remaining <= window_limit
          && context_data.remaining <= drive_limit;
      cut_low <= fits_low;
      blocks <= length >> drive_lba_shift;
    end
    if (commit) tag_drive[chosen_tag] <= context_data.drive;
  end

  // outputs
  vgd_fifo #(
      .WIDTH($bits(cut_t)),
      .DEPTH(2)
  ) u_cut (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cut_push),
      .push_ready(cut_room),
      .push_data(cut_data),
      .pop_valid(cut.valid),
      .pop_ready(cut.ready),
      .pop_data(cut.data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vgd_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(2)
  ) u_command (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(command_push),
      .push_ready(command_room),
      .push_data(command_data),
      .pop_valid(command.valid),
      .pop_ready(command.ready),
      .pop_data(command.data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vgd_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(2)
  ) u_unpin (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(unpin_push),
      .push_ready(unpin_room),
      .push_data(event_answer.slot),
      .pop_valid(unpin.valid),
      .pop_ready(unpin.ready),
      .pop_data(unpin.data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );
endmodule
