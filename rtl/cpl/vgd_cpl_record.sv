module vgd_cpl_record
  import vgd_pkg::*;
#(
    localparam int unsigned STATUS_FIELD_W = 15,
    localparam int unsigned QUEUES = 2 * NUM_DRIVES,
    localparam int unsigned QUEUE_W = $clog2(QUEUES)
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic [         63:12]       hbm_base,
    input logic [         63:12]       hbm_limit,
    input logic [ NUM_RINGS-1:0]       ring_irq_enable,
    input logic [NUM_DRIVES-1:0][63:2] cq_doorbell,
    input logic [NUM_DRIVES-1:0][63:2] acq_doorbell,

    input  logic                      finish_valid,
    output logic                      finish_ready,
    input  logic [         RID_W-1:0] finish_rid,
    input  logic [        RING_W-1:0] finish_ring,
    input  logic [              15:0] finish_cpl_tag,
    input  logic [              63:4] finish_cpl_va,
    input  logic [       PASID_W-1:0] finish_pasid,
    input  logic                      finish_irq,
    input  logic [               7:0] finish_status,
    input  logic [               7:0] finish_detail,
    input  logic [STATUS_FIELD_W-1:0] finish_nvme_status,
    input  logic                      finish_drop,

    input  logic [ QUEUES-1:0]               doorbell_request,
    input  logic [ QUEUES-1:0][SQ_IDX_W-1:0] doorbell_head,
    output logic                             doorbell_issue,
    output logic [QUEUE_W-1:0]               doorbell_issue_queue,
    output logic                             doorbell_done,
    output logic [QUEUE_W-1:0]               doorbell_done_queue,

    output logic       xlate_valid,
    input  logic       xlate_ready,
    output xlate_req_t xlate,
    input  logic       answer_valid,
    input  xlate_rsp_t answer,

    vgd_stream_if.source page_req,
    vgd_stream_if.sink   page_rsp,

    output logic                   mem_aw_valid,
    input  logic                   mem_aw_ready,
    output logic [CLIENT_ID_W-1:0] mem_aw_id,
    output logic [     ADDR_W-1:0] mem_aw_addr,
    output logic                   mem_w_valid,
    input  logic                   mem_w_ready,
    output logic [   RECORD_W-1:0] mem_w_word,
    output logic [     STRB_W-1:0] mem_w_strb,
    input  logic                   mem_b_valid,
    input  logic [CLIENT_ID_W-1:0] mem_b_id,
    input  logic [            1:0] mem_b_resp,

    output logic                   up_aw_valid,
    input  logic                   up_aw_ready,
    output logic [CLIENT_ID_W-1:0] up_aw_id,
    output logic [     ADDR_W-1:0] up_aw_addr,
    output logic [     SIZE_W-1:0] up_aw_size,
    output logic [  UP_USER_W-1:0] up_aw_user,
    output logic                   up_w_valid,
    input  logic                   up_w_ready,
    output logic [   RECORD_W-1:0] up_w_word,
    output logic [     STRB_W-1:0] up_w_strb,
    input  logic                   up_b_valid,
    input  logic [CLIENT_ID_W-1:0] up_b_id,
    input  logic [            1:0] up_b_resp,

    output logic                       release_record_valid,
    input  logic                       release_record_ready,
    output logic         [EPOCH_W-1:0] release_record,
    output logic                       irq_valid,
    input  logic                       irq_ready,
    output logic         [ RING_W-1:0] irq,
    output logic                       halt_valid,
    input  logic                       halt_ready,
    output ring_halt_t                 halt,
    output logic                       release_rid_valid,
    input  logic                       release_rid_ready,
    output rid_release_t               release_rid,

    output logic unexpected_answer,
    output logic unexpected_response,
    output logic unexpected_page_response,

    output logic busy
);
  localparam int unsigned RECORDS = 1 << MISS_ID_W;
  localparam int unsigned LOW_W = 17;
  localparam int unsigned HIGH_W = 43;
  localparam logic [SIZE_W-1:0] SIZE_BEAT = SIZE_W'(BEAT_SHIFT);
  localparam logic [SIZE_W-1:0] SIZE_WORD = SIZE_W'(2);

  typedef enum logic [3:0] {
    SLOT_FREE       = 4'd0,
    SLOT_XLATE      = 4'd1,
    SLOT_TRANSLATED = 4'd2,
    SLOT_WRITE      = 4'd3,
    SLOT_WRITTEN    = 4'd4,
    SLOT_RESERVED   = 4'd5,
    SLOT_PAGE       = 4'd6,
    SLOT_PAGE_WAIT  = 4'd7,
    SLOT_REFRESH    = 4'd8
  } slot_state_e;

  typedef struct packed {
    logic [RID_W-1:0] rid;
    logic [RING_W-1:0] ring;
    logic [15:0] cpl_tag;
    logic [7:0] status;
    logic [7:0] detail;
    logic [STATUS_FIELD_W-1:0] nvme_status;
    logic irq;
    logic [LOW_W-1:0] va_low;
  } context_t;

  typedef struct packed {
    logic hit;
    logic [VPN_W-1:0] page;
    logic [EPOCH_W-1:0] epoch;
  } answer_t;

  typedef struct packed {
    logic [PASID_W-1:0] pasid;
    logic [HIGH_W-1:0]  va_high;
  } address_t;

  typedef enum logic [1:0] {
    RETIRE_DROP    = 2'd0,
    RETIRE_FAULT   = 2'd1,
    RETIRE_WRITTEN = 2'd2
  } retire_source_e;

  slot_state_e state[RECORDS];
  context_t context_table[RECORDS];
  answer_t answer_table[RECORDS];
  address_t address_table[RECORDS];
  logic [RECORDS-1:0] okay;

  logic [RECORDS-1:0] free_slots;
  logic [RECORDS-1:0] translated_slots;
  logic [RECORDS-1:0] written_slots;
  logic [RECORDS-1:0] free_grant;
  logic [RECORDS-1:0] pick_grant;
  logic [RECORDS-1:0] written_grant;
  logic [MISS_ID_W-1:0] free_id;
  logic free_any;
  logic reserve;
  logic reserved_valid;
  logic [MISS_ID_W-1:0] reserved_id;
  logic allocate;

  logic [RECORDS-1:0] page_slots;
  logic [RECORDS-1:0] page_wait_slots;
  logic [RECORDS-1:0] refresh_slots;
  logic [RECORDS-1:0][RID_W-1:0] slot_rid;
  logic page_pick;
  logic [MISS_ID_W-1:0] page_pick_id;
  logic [MISS_ID_W-1:0] page_send_id;
  logic [RECORDS-1:0] page_answered;
  logic page_success;
  logic page_busy;
  logic [RECORDS-1:0] refresh_grant;
  logic refresh_any;
  logic [MISS_ID_W-1:0] refresh_pick_id;
  logic refresh_take;
  logic refresh_valid;
  logic [MISS_ID_W-1:0] refresh_id;
  logic refresh_load;

  logic pick_valid;
  logic [MISS_ID_W-1:0] pick_id;
  logic pick_take;
  logic picked_valid;
  logic [MISS_ID_W-1:0] picked_id;
  logic picked_take;
  answer_t picked_answer;
  context_t picked_context;
  logic [VPN_W-1:0] answer_page;

  logic write_valid;
  logic [MISS_ID_W-1:0] write_id;
  logic write_hit;
  logic [VPN_W-1:0] write_page;
  context_t write_context;
  logic [ADDR_W-1:0] write_addr;
  logic write_to_mem;
  logic [RECORD_W-1:0] write_word;
  logic [STRB_W-1:0] write_strb;
  logic write_take;
  logic mem_free;
  logic up_free;
  logic up_record_request;
  logic up_pick_doorbell;
  logic prefer_doorbell;

  logic [QUEUES-1:0] doorbell_grant;
  logic doorbell_any;
  logic [QUEUE_W-1:0] doorbell_queue;
  logic [DRIVE_W-1:0] doorbell_drive;
  logic [ADDR_W-1:0] doorbell_addr;

  logic written_valid;
  logic [MISS_ID_W-1:0] written_id;
  logic written_take;
  logic stage_valid;
  logic [RID_W-1:0] stage_rid;
  logic [RING_W-1:0] stage_ring;
  logic stage_okay;
  logic stage_irq;
  logic [EPOCH_W-1:0] stage_epoch;

  logic [2:0] retire_request;
  logic [2:0] retire_grant;
  logic [1:0] retire_index;
  logic retire_any;
  logic retire_load;
  logic retire_busy;
  logic [RID_W-1:0] retire_rid;
  logic [RING_W-1:0] retire_ring;
  logic pending_release;
  logic pending_irq;
  logic pending_halt;
  logic [7:0] retire_cause;
  logic [EPOCH_W-1:0] retire_epoch;

  always_comb begin
    for (int i = 0; i < RECORDS; i++) begin
      free_slots[i] = (state[i] == SLOT_FREE);
      translated_slots[i] = (state[i] == SLOT_TRANSLATED);
      written_slots[i] = (state[i] == SLOT_WRITTEN);
      page_slots[i] = (state[i] == SLOT_PAGE);
      page_wait_slots[i] = (state[i] == SLOT_PAGE_WAIT);
      refresh_slots[i] = (state[i] == SLOT_REFRESH);
      slot_rid[i] = context_table[i].rid;
    end
  end

  // slot allocation and translation request
  vgd_rr_arbiter #(
      .WIDTH(RECORDS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .request(free_slots),
      .advance(reserve),
      .grant(free_grant),
      .grant_index(free_id),
      .grant_valid(free_any)
  );

  // a free slot is reserved a cycle ahead, so that the arbiter does not feed the slot writes
  assign reserve = free_any && !reserved_valid;
  assign allocate = finish_valid && !finish_drop && reserved_valid && (!xlate_valid || xlate_ready)
      && !refresh_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_valid <= 1'b0;
    end else if (reserve) begin
      reserved_valid <= 1'b1;
    end else if (allocate) begin
      reserved_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reserve) reserved_id <= free_id;
  end
  assign finish_ready = allocate || (retire_load && retire_index == RETIRE_DROP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xlate_valid <= 1'b0;
    end else if (allocate || refresh_load) begin
      xlate_valid <= 1'b1;
    end else if (xlate_ready) begin
      xlate_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      xlate.id <= reserved_id;
      xlate.pasid <= finish_pasid;
      xlate.vpn <= finish_cpl_va[63:12];
      xlate.need_write <= 1'b1;
      xlate.pin <= 1'b0;
      xlate.fresh <= 1'b0;
      context_table[reserved_id] <= '{
          rid: finish_rid,
          ring: finish_ring,
          cpl_tag: finish_cpl_tag,
          status: finish_status,
          detail: finish_detail,
          nvme_status: finish_nvme_status,
          irq: finish_irq,
          va_low: finish_cpl_va[20:4]
      };
      address_table[reserved_id] <= '{pasid: finish_pasid, va_high: finish_cpl_va[63:21]};
    end else if (refresh_load) begin
      xlate <= '{
          id: refresh_id,
          pasid: address_table[refresh_id].pasid,
          vpn: {address_table[refresh_id].va_high, context_table[refresh_id].va_low[LOW_W-1-:9]},
          need_write: 1'b1,
          pin: 1'b0,
          fresh: 1'b1
      };
    end
    if (answer_valid && state[answer.id] == SLOT_XLATE)
      answer_table[answer.id] <= '{
          hit: (answer.result == XLATE_HIT) || (answer.result == XLATE_NOPIN),
          page: answer_page,
          epoch: answer.epoch
      };
  end

  // the record's page is formed when the answer arrives, to keep it out of the pick
  assign answer_page = (answer.ppn & page_mask(
      answer.page_size
  )) | (VPN_W'(context_table[answer.id].va_low[LOW_W-1-:9]) & ~page_mask(
      answer.page_size
  ));

  // page requests for records whose page is not present
  vgd_cpl_page u_page (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .request_slots(page_slots),
      .waiting_slots(page_wait_slots),
      .slot_rid(slot_rid),
      .pick(page_pick),
      .pick_id(page_pick_id),
      .send_id(page_send_id),
      .send_pasid(address_table[page_send_id].pasid),
      .send_vpn({address_table[page_send_id].va_high, context_table[page_send_id].va_low[LOW_W-1-:9]}),
      .answered(page_answered),
      .answer_success(page_success),
      .unexpected_response(unexpected_page_response),
      .busy(page_busy),
      .page_req(page_req),
      .page_rsp(page_rsp)
  );

  // a successful page response asks for the translation again, ahead of new records
  vgd_rr_arbiter #(
      .WIDTH(RECORDS)
  ) u_refresh (
      .clk(clk),
      .rst_n(rst_n),
      .request(refresh_slots),
      .advance(refresh_take),
      .grant(refresh_grant),
      .grant_index(refresh_pick_id),
      .grant_valid(refresh_any)
  );

  assign refresh_take = refresh_any && !refresh_valid;
  assign refresh_load = refresh_valid && (!xlate_valid || xlate_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refresh_valid <= 1'b0;
    end else if (refresh_take) begin
      refresh_valid <= 1'b1;
    end else if (refresh_load) begin
      refresh_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (refresh_take) refresh_id <= refresh_pick_id;
  end

  // translated slots, one at a time into the write stage
  vgd_rr_arbiter #(
      .WIDTH(RECORDS)
  ) u_translated (
      .clk(clk),
      .rst_n(rst_n),
      .request(translated_slots),
      .advance(pick_take),
      .grant(pick_grant),
      .grant_index(pick_id),
      .grant_valid(pick_valid)
  );

  // the picked slot is registered before its tables are read
  assign pick_take = pick_valid && !picked_valid;
  assign picked_take = picked_valid && (!write_valid || write_take);
  assign picked_answer = answer_table[picked_id];
  assign picked_context = context_table[picked_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      picked_valid <= 1'b0;
    end else if (pick_take) begin
      picked_valid <= 1'b1;
    end else if (picked_take) begin
      picked_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) picked_id <= pick_id;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else if (picked_take) begin
      write_valid <= 1'b1;
    end else if (write_take) begin
      write_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (picked_take) begin
      write_id <= picked_id;
      write_hit <= picked_answer.hit;
      write_page <= picked_answer.page;
      write_context <= picked_context;
    end
  end

  assign write_addr = {write_page, write_context.va_low[LOW_W-10:0], 4'h0};
  assign write_to_mem = (write_page >= hbm_base) && (write_page < hbm_limit);
  assign write_word = {
    64'h0,
    write_context.detail,
    8'(write_context.ring),
    16'(write_context.nvme_status),
    8'h01,
    write_context.status,
    write_context.cpl_tag
  };
  assign write_strb = STRB_W'({RECORD_BYTES{1'b1}}) << {write_addr[BEAT_SHIFT-1:4], 4'h0};

  // write slots, the upstream one shared with doorbells
  assign mem_free = !mem_aw_valid && !mem_w_valid;
  assign up_free = !up_aw_valid && !up_w_valid;
  assign up_record_request = write_valid && write_hit && !write_to_mem;
  assign up_pick_doorbell = up_free && doorbell_any && (prefer_doorbell || !up_record_request);
  assign write_take = write_valid && (write_hit ? (write_to_mem ? mem_free : (up_free && !up_pick_doorbell))
                                              : (retire_load && retire_index == RETIRE_FAULT));

  vgd_rr_arbiter #(
      .WIDTH(QUEUES)
  ) u_doorbell (
      .clk(clk),
      .rst_n(rst_n),
      .request(doorbell_request),
      .advance(up_pick_doorbell),
      .grant(doorbell_grant),
      .grant_index(doorbell_queue),
      .grant_valid(doorbell_any)
  );

  assign doorbell_drive = doorbell_queue[DRIVE_W-1:0];
  assign doorbell_addr = {
    doorbell_queue[QUEUE_W-1] ? acq_doorbell[doorbell_drive] : cq_doorbell[doorbell_drive], 2'b00
  };
  assign doorbell_issue = up_pick_doorbell;
  assign doorbell_issue_queue = doorbell_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_aw_valid <= 1'b0;
      mem_w_valid <= 1'b0;
      up_aw_valid <= 1'b0;
      up_w_valid <= 1'b0;
      prefer_doorbell <= 1'b0;
    end else begin
      if (mem_aw_ready) mem_aw_valid <= 1'b0;
      if (mem_w_ready) mem_w_valid <= 1'b0;
      if (up_aw_ready) up_aw_valid <= 1'b0;
      if (up_w_ready) up_w_valid <= 1'b0;
      if (write_take && write_hit && write_to_mem) begin
        mem_aw_valid <= 1'b1;
        mem_w_valid  <= 1'b1;
      end
      if (up_pick_doorbell || (write_take && write_hit && !write_to_mem)) begin
        up_aw_valid <= 1'b1;
        up_w_valid <= 1'b1;
        prefer_doorbell <= !up_pick_doorbell;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_take && write_hit && write_to_mem) begin
      mem_aw_id   <= CLIENT_ID_W'(write_id);
      mem_aw_addr <= write_addr;
      mem_w_word  <= write_word;
      mem_w_strb  <= write_strb;
    end
    if (up_pick_doorbell) begin
      up_aw_id   <= {2'b10, doorbell_queue};
      up_aw_addr <= doorbell_addr;
      up_aw_size <= SIZE_WORD;
      up_aw_user <= AT_UNTRANSLATED;
      up_w_word  <= {4{25'h0, doorbell_head[doorbell_queue]}};
      up_w_strb  <= STRB_W'(4'hf) << {doorbell_addr[BEAT_SHIFT-1:2], 2'b00};
    end else if (write_take && write_hit && !write_to_mem) begin
      up_aw_id   <= CLIENT_ID_W'(write_id);
      up_aw_addr <= write_addr;
      up_aw_size <= SIZE_BEAT;
      up_aw_user <= AT_TRANSLATED;
      up_w_word  <= write_word;
      up_w_strb  <= write_strb;
    end
  end

  // write responses
  assign doorbell_done = up_b_valid && up_b_id[CLIENT_ID_W-1];
  assign doorbell_done_queue = up_b_id[QUEUE_W-1:0];

  vgd_rr_arbiter #(
      .WIDTH(RECORDS)
  ) u_written (
      .clk(clk),
      .rst_n(rst_n),
      .request(written_slots),
      .advance(written_take),
      .grant(written_grant),
      .grant_index(written_id),
      .grant_valid(written_valid)
  );

  // written slot staged before retirement, so that the pick does not feed the retire state
  assign written_take = written_valid && !stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else if (written_take) begin
      stage_valid <= 1'b1;
    end else if (retire_load && retire_index == RETIRE_WRITTEN) begin
      stage_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (written_take) begin
      stage_rid <= context_table[written_id].rid;
      stage_ring <= context_table[written_id].ring;
      stage_okay <= okay[written_id];
      stage_irq <= context_table[written_id].irq;
      stage_epoch <= answer_table[written_id].epoch;
    end
  end

  // slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < RECORDS; i++) state[i] <= SLOT_FREE;
      okay <= '0;
    end else begin
      if (reserve) state[free_id] <= SLOT_RESERVED;
      if (allocate) state[reserved_id] <= SLOT_XLATE;
      if (answer_valid && state[answer.id] == SLOT_XLATE)
        state[answer.id] <= (answer.result == XLATE_NOT_PRESENT) ? SLOT_PAGE : SLOT_TRANSLATED;
      if (page_pick) state[page_pick_id] <= SLOT_PAGE_WAIT;
      for (int i = 0; i < RECORDS; i++) begin
        if (page_answered[i]) state[i] <= page_success ? SLOT_REFRESH : SLOT_TRANSLATED;
      end
      if (refresh_take) state[refresh_pick_id] <= SLOT_XLATE;
      if (pick_take) state[pick_id] <= SLOT_WRITE;
      if (write_take && !write_hit) state[write_id] <= SLOT_FREE;
      if (mem_b_valid) begin
        state[mem_b_id[MISS_ID_W-1:0]] <= SLOT_WRITTEN;
        okay[mem_b_id[MISS_ID_W-1:0]]  <= (mem_b_resp == RESP_OKAY);
      end
      if (up_b_valid && !up_b_id[CLIENT_ID_W-1]) begin
        state[up_b_id[MISS_ID_W-1:0]] <= SLOT_WRITTEN;
        okay[up_b_id[MISS_ID_W-1:0]]  <= (up_b_resp == RESP_OKAY);
      end
      if (written_take) state[written_id] <= SLOT_FREE;
    end
  end

  assign unexpected_answer = answer_valid && state[answer.id] != SLOT_XLATE;
  assign unexpected_response = (mem_b_valid && state[mem_b_id[MISS_ID_W-1:0]] != SLOT_WRITE)
      || (up_b_valid && !up_b_id[CLIENT_ID_W-1] && state[up_b_id[MISS_ID_W-1:0]] != SLOT_WRITE);

  // retirement: dropped requests, record faults and written records take turns
  assign retire_request = {stage_valid, write_valid && !write_hit, finish_valid && finish_drop};
  assign retire_load = !retire_busy && retire_any;

  vgd_rr_arbiter #(
      .WIDTH(3)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .request(retire_request),
      .advance(retire_load),
      .grant(retire_grant),
      .grant_index(retire_index),
      .grant_valid(retire_any)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_busy <= 1'b0;
      pending_release <= 1'b0;
      pending_irq <= 1'b0;
      pending_halt <= 1'b0;
    end else if (retire_load) begin
      retire_busy <= 1'b1;
      unique case (retire_source_e'(retire_index))
        RETIRE_DROP: begin
          pending_release <= 1'b0;
          pending_irq <= 1'b0;
          pending_halt <= 1'b1;
        end
        RETIRE_FAULT: begin
          pending_release <= 1'b0;
          pending_irq <= 1'b0;
          pending_halt <= 1'b1;
        end
        default: begin
          pending_release <= 1'b1;
          pending_irq <= stage_okay && stage_irq && ring_irq_enable[stage_ring];
          pending_halt <= !stage_okay;
        end
      endcase
    end else begin
      if (release_record_ready) pending_release <= 1'b0;
      if (irq_ready) pending_irq <= 1'b0;
      if (halt_ready) pending_halt <= 1'b0;
      if (release_rid_valid && release_rid_ready) retire_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_load) begin
      unique case (retire_source_e'(retire_index))
        RETIRE_DROP: begin
          retire_rid   <= finish_rid;
          retire_ring  <= finish_ring;
          retire_cause <= HALT_CPL_FAULT;
        end
        RETIRE_FAULT: begin
          retire_rid   <= write_context.rid;
          retire_ring  <= write_context.ring;
          retire_cause <= HALT_RECORD_FAULT;
        end
        default: begin
          retire_rid   <= stage_rid;
          retire_ring  <= stage_ring;
          retire_cause <= HALT_RECORD_ERROR;
        end
      endcase
      retire_epoch <= stage_epoch;
    end
  end

  assign release_record_valid = retire_busy && pending_release;
  assign release_record = retire_epoch;
  assign irq_valid = retire_busy && pending_irq;
  assign irq = retire_ring;
  assign halt_valid = retire_busy && pending_halt;
  assign halt = '{ring: retire_ring, cause: retire_cause};
  assign release_rid_valid = retire_busy && !pending_release && !pending_irq && !pending_halt;
  assign release_rid = '{rid: retire_rid, ring: retire_ring};

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{free_grant, pick_grant, written_grant, doorbell_grant, retire_grant, refresh_grant,
                         answer.slot, finish_cpl_va[11:4], mem_b_id, up_b_id, picked_answer.epoch,
                         write_context.irq};
  /* verilator lint_on UNUSEDSIGNAL */

  // the slot reserved ahead of the next finish is not work
  always_comb begin
    busy = picked_valid || write_valid || written_valid || refresh_valid || page_busy;
    for (int i = 0; i < RECORDS; i++) busy = busy || (state[i] != SLOT_FREE && state[i] != SLOT_RESERVED);
  end
endmodule
