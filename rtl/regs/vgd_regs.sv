module vgd_regs
  import vgd_pkg::*;
  import vgd_regs_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [LITE_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [LITE_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [LITE_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [LITE_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    vgd_cfg_if.regs       cfg,
    vgd_ring_ctrl_if.regs ring_ctrl,
    vgd_stream_if.sink    irq,
    vgd_stream_if.source  admin_sqe,
    vgd_stream_if.sink    admin_cqe,
    vgd_stats_if.regs     stats,
    vgd_contain_if.unit   contain,

    output logic [NUM_GROUPS-1:0] irq_group,

    output logic idle
);
  logic unit_rst_n;
  logic running;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      .running(running)
  );

  localparam int unsigned RINGS_PER_GROUP = NUM_RINGS / NUM_GROUPS;
  localparam int unsigned EVENTS = 8;

  // global registers
  logic ctrl_enable;
  logic [63:APERTURE_SHIFT] aperture_base;
  logic [63:12] hbm_base;
  logic [63:12] hbm_limit;
  logic [REPLAY_W-1:0] replay_limit;
  logic [PRG_W:0] prg_credits;
  logic [31:0] prg_timeout;
  logic flush_on_quiesce;
  logic [15:0] hysteresis;
  logic [NUM_RINGS-1:0] irq_status;
  logic [EVENTS-1:0] event_status;
  logic [31:0] stale_cqe_count;
  logic [31:0] dup_cqe_count;
  logic [31:0] reject_count;
  logic [31:0] replay_count;
  logic [31:0] timeout_count;
  logic [31:0] prg_timeout_count;

  // ring registers, one array per field
  logic [63:12] ring_base[NUM_RINGS];
  logic [4:0] ring_size[NUM_RINGS];
  logic [PASID_W-1:0] ring_pasid[NUM_RINGS];
  logic [7:0] ring_weight[NUM_RINGS];
  logic [CREDIT_W-1:0] ring_credit[NUM_RINGS];
  logic ring_enable[NUM_RINGS];
  logic ring_irq_enable[NUM_RINGS];

  // drive registers
  logic drive_enable[NUM_DRIVES];
  logic [15:0] drive_requester[NUM_DRIVES];
  logic [63:2] drive_sq_db[NUM_DRIVES];
  logic [63:2] drive_cq_db[NUM_DRIVES];
  logic [63:2] drive_asq_db[NUM_DRIVES];
  logic [63:2] drive_acq_db[NUM_DRIVES];
  logic [15:0] drive_queue_id[NUM_DRIVES];
  logic [SQ_IDX_W-1:0] drive_depth_m1[NUM_DRIVES];
  logic [31:0] drive_ns_count[NUM_DRIVES];
  logic [3:0] drive_lba_shift[NUM_DRIVES];
  logic [3:0] drive_mdts[NUM_DRIVES];
  logic [3:0] drive_acl[NUM_DRIVES];
  logic [NUM_DRIVES-1:0] drive_sgl;
  logic [31:0] drive_timeout[NUM_DRIVES];

  // mailboxes
  logic [NUM_DRIVES-1:0] mailbox_busy;
  logic mailbox_pending;

  // write channel
  logic aw_held;
  logic w_held;
  logic [LITE_ADDR_W-1:0] write_addr;
  logic [LITE_DATA_W-1:0] write_data;
  logic [3:0] write_strb;
  logic b_valid;
  logic [1:0] b_resp;
  decode_t write_decode;
  logic write_allowed;
  logic write_wait;
  logic write_execute;
  logic write_apply;
  logic [RING_W-1:0] write_ring;
  logic [DRIVE_W-1:0] write_drive;

  // readies are held low until the first cycle after reset
  assign s_axil_awready = running && !aw_held;
  assign s_axil_wready  = running && !w_held;
  assign s_axil_bvalid  = b_valid;
  assign s_axil_bresp   = b_resp;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_held <= 1'b1;
      if (write_execute) b_valid <= 1'b1;
      if (b_valid && s_axil_bready) begin
        b_valid <= 1'b0;
        aw_held <= 1'b0;
        w_held  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) write_addr <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      write_data <= s_axil_wdata;
      write_strb <= s_axil_wstrb;
    end
    if (write_execute) b_resp <= write_apply ? RESP_OKAY : RESP_SLVERR;
  end

  assign write_decode = decode(write_addr);
  assign write_ring   = write_decode.ring;
  assign write_drive  = write_decode.drive;

  always_comb begin
    unique case (write_decode.field)
      FIELD_NONE, FIELD_ID, FIELD_CAPS, FIELD_VERSION, FIELD_STALE_CQE_COUNT, FIELD_DUP_CQE_COUNT,
          FIELD_REJECT_COUNT, FIELD_REPLAY_COUNT, FIELD_CONTAINED, FIELD_TIMEOUT_COUNT,
          FIELD_PRG_TIMEOUT_COUNT, FIELD_RING_TAIL, FIELD_MAILBOX_CQE:
      write_allowed = 1'b0;
      FIELD_RING_HEAD: write_allowed = !ring_enable[write_ring];
      FIELD_MAILBOX_SUBMIT: write_allowed = !mailbox_busy[write_drive];
      default: write_allowed = 1'b1;
    endcase
  end

  // a submit waits for the previous mailbox entry to leave, so the entry sent is the one written
  assign write_wait = (write_decode.field == FIELD_MAILBOX_SUBMIT) && write_allowed && mailbox_pending;
  assign write_execute = aw_held && w_held && !b_valid && !write_wait;
  assign write_apply = write_execute && write_allowed && (write_strb == 4'hf);

  // global register writes
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      ctrl_enable <= 1'b0;
      aperture_base <= '0;
      hbm_base <= '0;
      hbm_limit <= '0;
      replay_limit <= REPLAY_LIMIT_RESET;
      prg_credits <= PRG_CREDITS_RESET;
      prg_timeout <= PRG_TIMEOUT_RESET;
      flush_on_quiesce <= 1'b0;
      hysteresis <= HYSTERESIS_RESET;
    end else if (write_apply) begin
      unique case (write_decode.field)
        FIELD_CTRL: ctrl_enable <= write_data[0];
        FIELD_APERTURE_LO: aperture_base[31:APERTURE_SHIFT] <= write_data[31:APERTURE_SHIFT];
        FIELD_APERTURE_HI: aperture_base[63:32] <= write_data;
        FIELD_HBM_BASE_LO: hbm_base[31:12] <= write_data[31:12];
        FIELD_HBM_BASE_HI: hbm_base[63:32] <= write_data;
        FIELD_HBM_LIMIT_LO: hbm_limit[31:12] <= write_data[31:12];
        FIELD_HBM_LIMIT_HI: hbm_limit[63:32] <= write_data;
        FIELD_REPLAY_LIMIT: replay_limit <= write_data[REPLAY_W-1:0];
        FIELD_PRG_CREDITS: prg_credits <= write_data[PRG_W:0];
        FIELD_PRG_TIMEOUT: prg_timeout <= write_data;
        FIELD_POWER_POLICY: begin
          flush_on_quiesce <= write_data[0];
          hysteresis <= write_data[31:16];
        end
        default: ;
      endcase
    end
  end

  // interrupt and event status
  logic [NUM_RINGS-1:0] irq_set;
  logic [NUM_RINGS-1:0] irq_clear;
  logic [EVENTS-1:0] event_set;
  logic [EVENTS-1:0] event_clear;

  always_comb begin
    irq_set = '0;
    if (irq.valid && irq.ready) irq_set[irq.data] = 1'b1;
    if (ring_ctrl.halt_event_valid) irq_set[ring_ctrl.halt_event_ring] = 1'b1;
    irq_clear = '0;
    if (write_apply && write_decode.field == FIELD_IRQ_STATUS_LO) irq_clear[31:0] = write_data;
    if (write_apply && write_decode.field == FIELD_IRQ_STATUS_HI) irq_clear[63:32] = write_data;
    event_set = {
      stats.contained,
      stats.timeout,
      stats.prg_drop,
      stats.prg_timeout,
      stats.replay_mark,
      stats.reject,
      stats.duplicate_cqe,
      stats.stale_cqe || stats.stale_admin
    };
    event_clear = '0;
    if (write_apply && write_decode.field == FIELD_EVENT_STATUS) event_clear = write_data[EVENTS-1:0];
  end

  assign irq.ready = running;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      irq_status <= '0;
      event_status <= '0;
      irq_group <= '0;
    end else begin
      irq_status   <= (irq_status & ~irq_clear) | irq_set;
      event_status <= (event_status & ~event_clear) | event_set;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        irq_group[g] <= |irq_status[g*RINGS_PER_GROUP+:RINGS_PER_GROUP];
      end
    end
  end

  // saturating event counters
  function automatic logic [31:0] saturating_increment(logic [31:0] count, logic pulse);
    return (pulse && count != '1) ? count + 32'd1 : count;
  endfunction

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      stale_cqe_count <= '0;
      dup_cqe_count <= '0;
      reject_count <= '0;
      replay_count <= '0;
      timeout_count <= '0;
      prg_timeout_count <= '0;
    end else begin
      stale_cqe_count <= saturating_increment(stale_cqe_count, stats.stale_cqe || stats.stale_admin);
      dup_cqe_count <= saturating_increment(dup_cqe_count, stats.duplicate_cqe);
      reject_count <= saturating_increment(reject_count, stats.reject);
      replay_count <= saturating_increment(replay_count, stats.replay_mark);
      timeout_count <= saturating_increment(timeout_count, stats.timeout);
      prg_timeout_count <= saturating_increment(prg_timeout_count, stats.prg_timeout);
    end
  end

  // ring register writes
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        ring_base[r] <= '0;
        ring_size[r] <= '0;
        ring_pasid[r] <= '0;
        ring_weight[r] <= 8'd1;
        ring_credit[r] <= '0;
        ring_enable[r] <= 1'b0;
        ring_irq_enable[r] <= 1'b0;
      end
    end else if (write_apply) begin
      unique case (write_decode.field)
        FIELD_RING_BASE_LO: ring_base[write_ring][31:12] <= write_data[31:12];
        FIELD_RING_BASE_HI: ring_base[write_ring][63:32] <= write_data;
        FIELD_RING_SIZE: ring_size[write_ring] <= write_data[4:0];
        FIELD_RING_PASID: ring_pasid[write_ring] <= write_data[PASID_W-1:0];
        FIELD_RING_WEIGHT: ring_weight[write_ring] <= write_data[7:0];
        FIELD_RING_CREDIT: ring_credit[write_ring] <= write_data[CREDIT_W-1:0];
        FIELD_RING_CTRL: begin
          ring_enable[write_ring] <= write_data[0];
          ring_irq_enable[write_ring] <= write_data[1];
        end
        default: ;
      endcase
    end
  end

  // ring control pulses
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      ring_ctrl.doorbell_valid   <= 1'b0;
      ring_ctrl.head_write_valid <= 1'b0;
      ring_ctrl.halt_clear_valid <= 1'b0;
    end else begin
      ring_ctrl.doorbell_valid   <= write_apply && write_decode.field == FIELD_DOORBELL;
      ring_ctrl.head_write_valid <= write_apply && write_decode.field == FIELD_RING_HEAD;
      ring_ctrl.halt_clear_valid <= write_apply && write_decode.field == FIELD_RING_STATUS && write_data[0];
    end
  end

  always_ff @(posedge clk) begin
    ring_ctrl.doorbell_ring <= write_ring;
    ring_ctrl.doorbell_tail <= write_data[RING_IDX_W-1:0];
    ring_ctrl.head_write_ring <= write_ring;
    ring_ctrl.head_write_value <= write_data[RING_IDX_W-1:0];
    ring_ctrl.halt_clear_ring <= write_ring;
  end

  // drive register writes
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int d = 0; d < NUM_DRIVES; d++) begin
        drive_enable[d] <= 1'b0;
        drive_requester[d] <= '0;
        drive_sq_db[d] <= '0;
        drive_cq_db[d] <= '0;
        drive_asq_db[d] <= '0;
        drive_acq_db[d] <= '0;
        drive_queue_id[d] <= '0;
        drive_depth_m1[d] <= '0;
        drive_ns_count[d] <= '0;
        drive_lba_shift[d] <= '0;
        drive_mdts[d] <= '0;
        drive_acl[d] <= '0;
        drive_timeout[d] <= '0;
      end
      drive_sgl <= '0;
    end else if (write_apply) begin
      unique case (write_decode.field)
        FIELD_DRIVE_CTRL: drive_enable[write_drive] <= write_data[0];
        FIELD_DRIVE_REQUESTER: drive_requester[write_drive] <= write_data[15:0];
        FIELD_DRIVE_SQ_DB_LO: drive_sq_db[write_drive][31:2] <= write_data[31:2];
        FIELD_DRIVE_SQ_DB_HI: drive_sq_db[write_drive][63:32] <= write_data;
        FIELD_DRIVE_CQ_DB_LO: drive_cq_db[write_drive][31:2] <= write_data[31:2];
        FIELD_DRIVE_CQ_DB_HI: drive_cq_db[write_drive][63:32] <= write_data;
        FIELD_DRIVE_ASQ_DB_LO: drive_asq_db[write_drive][31:2] <= write_data[31:2];
        FIELD_DRIVE_ASQ_DB_HI: drive_asq_db[write_drive][63:32] <= write_data;
        FIELD_DRIVE_ACQ_DB_LO: drive_acq_db[write_drive][31:2] <= write_data[31:2];
        FIELD_DRIVE_ACQ_DB_HI: drive_acq_db[write_drive][63:32] <= write_data;
        FIELD_DRIVE_QUEUE: begin
          drive_queue_id[write_drive] <= write_data[15:0];
          drive_depth_m1[write_drive] <= write_data[16+:SQ_IDX_W];
        end
        FIELD_DRIVE_NS_COUNT: drive_ns_count[write_drive] <= write_data;
        FIELD_DRIVE_FORMAT: begin
          drive_lba_shift[write_drive] <= write_data[3:0];
          drive_mdts[write_drive] <= write_data[11:8];
          drive_acl[write_drive] <= write_data[19:16];
          drive_sgl[write_drive] <= write_data[24];
        end
        FIELD_DRIVE_TIMEOUT: drive_timeout[write_drive] <= write_data;
        default: ;
      endcase
    end
  end

  // configuration outputs
  assign cfg.enable = ctrl_enable;
  assign cfg.aperture_base = aperture_base;
  assign cfg.hbm_base = hbm_base;
  assign cfg.hbm_limit = hbm_limit;
  assign cfg.replay_limit = replay_limit;
  assign cfg.prg_credits = prg_credits;
  assign cfg.prg_timeout = prg_timeout;
  assign cfg.flush_on_quiesce = flush_on_quiesce;
  assign cfg.hysteresis = hysteresis;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring_cfg
    assign cfg.ring[r].base = ring_base[r];
    assign cfg.ring[r].size_log2 = ring_size[r];
    assign cfg.ring[r].pasid = ring_pasid[r];
    assign cfg.ring[r].weight = ring_weight[r];
    assign cfg.ring[r].credit = ring_credit[r];
    assign cfg.ring[r].enable = ring_enable[r];
    assign cfg.ring_irq_enable[r] = ring_irq_enable[r];
  end

  for (genvar d = 0; d < NUM_DRIVES; d++) begin : g_drive_cfg
    assign cfg.drive_enable[d] = drive_enable[d];
    assign cfg.drive_requester[d] = drive_requester[d];
    assign cfg.drive_sq_doorbell[d] = drive_sq_db[d];
    assign cfg.drive_cq_doorbell[d] = drive_cq_db[d];
    assign cfg.drive_asq_doorbell[d] = drive_asq_db[d];
    assign cfg.drive_acq_doorbell[d] = drive_acq_db[d];
    assign cfg.drive_queue_id[d] = drive_queue_id[d];
    assign cfg.drive_depth_m1[d] = drive_depth_m1[d];
    assign cfg.drive_ns_count[d] = drive_ns_count[d];
    assign cfg.drive_lba_shift[d] = drive_lba_shift[d];
    assign cfg.drive_mdts[d] = drive_mdts[d];
    assign cfg.drive_acl[d] = drive_acl[d];
    assign cfg.drive_timeout[d] = drive_timeout[d];
  end
  assign cfg.drive_sgl = drive_sgl;

  // read channel
  logic ar_held;
  logic [LITE_ADDR_W-1:0] read_addr;
  logic r_valid;
  logic [LITE_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  decode_t read_decode;
  logic [LITE_DATA_W-1:0] read_value;
  logic read_mapped;
  logic [RING_W-1:0] read_ring;
  logic [DRIVE_W-1:0] read_drive;

  assign s_axil_arready = running && !ar_held;
  assign s_axil_rvalid = r_valid;
  assign s_axil_rdata = r_data;
  assign s_axil_rresp = r_resp;

  assign read_decode = decode(read_addr);
  assign read_ring = read_decode.ring;
  assign read_drive = read_decode.drive;

  // mailboxes
  logic [NUM_DRIVES-1:0] mailbox_abandon;
  logic [31:0] mailbox_read_sqe;
  logic [31:0] mailbox_read_cqe;
  logic [1:0] mailbox_read_status;

  // a mailbox command ends when its drive is disabled, because the drive's queues restart empty, and
  // while it is contained, because every access of the drive is refused until its release ends
  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) mailbox_abandon[d] = !drive_enable[d] || contain.contained[d];
  end

  vgd_regs_mailbox u_mailbox (
      .clk(clk),
      .rst_n(unit_rst_n),
      .running(running),
      .write_drive(write_drive),
      .write_word(write_decode.word),
      .write_data(write_data),
      .sqe_write(write_apply && write_decode.field == FIELD_MAILBOX_SQE),
      .submit(write_apply && write_decode.field == FIELD_MAILBOX_SUBMIT),
      .done_clear(write_apply && write_decode.field == FIELD_MAILBOX_STATUS && write_data[1]),
      .abandon(mailbox_abandon),
      .read_drive(read_drive),
      .read_word(read_decode.word),
      .read_sqe(mailbox_read_sqe),
      .read_cqe(mailbox_read_cqe),
      .read_status(mailbox_read_status),
      .busy(mailbox_busy),
      .pending(mailbox_pending),
      .admin_sqe(admin_sqe),
      .admin_cqe(admin_cqe)
  );

  always_comb begin
    read_value  = '0;
    read_mapped = 1'b1;
    unique case (read_decode.field)
      FIELD_ID: read_value = ID_VALUE;
      FIELD_CAPS: begin
        read_value[7:0]  = 8'(NUM_RINGS);
        read_value[15:8] = 8'(NUM_DRIVES);
        read_value[16]   = WRITE_PATH;
        read_value[17]   = 1'b1;
      end
      FIELD_VERSION: read_value = VERSION_VALUE;
      FIELD_CTRL: read_value[0] = ctrl_enable;
      FIELD_APERTURE_LO: read_value[31:APERTURE_SHIFT] = aperture_base[31:APERTURE_SHIFT];
      FIELD_APERTURE_HI: read_value = aperture_base[63:32];
      FIELD_HBM_BASE_LO: read_value[31:12] = hbm_base[31:12];
      FIELD_HBM_BASE_HI: read_value = hbm_base[63:32];
      FIELD_HBM_LIMIT_LO: read_value[31:12] = hbm_limit[31:12];
      FIELD_HBM_LIMIT_HI: read_value = hbm_limit[63:32];
      FIELD_REPLAY_LIMIT: read_value[REPLAY_W-1:0] = replay_limit;
      FIELD_PRG_CREDITS: read_value[PRG_W:0] = prg_credits;
      FIELD_POWER_POLICY: read_value = {hysteresis, 15'd0, flush_on_quiesce};
      FIELD_IRQ_STATUS_LO: read_value = irq_status[31:0];
      FIELD_IRQ_STATUS_HI: read_value = irq_status[63:32];
      FIELD_EVENT_STATUS: read_value[EVENTS-1:0] = event_status;
      FIELD_STALE_CQE_COUNT: read_value = stale_cqe_count;
      FIELD_DUP_CQE_COUNT: read_value = dup_cqe_count;
      FIELD_REJECT_COUNT: read_value = reject_count;
      FIELD_REPLAY_COUNT: read_value = replay_count;
      FIELD_PRG_TIMEOUT: read_value = prg_timeout;
      FIELD_TIMEOUT_COUNT: read_value = timeout_count;
      FIELD_PRG_TIMEOUT_COUNT: read_value = prg_timeout_count;
      FIELD_CONTAINED: read_value[NUM_DRIVES-1:0] = contain.contained;
      FIELD_RING_BASE_LO: read_value[31:12] = ring_base[read_ring][31:12];
      FIELD_RING_BASE_HI: read_value = ring_base[read_ring][63:32];
      FIELD_RING_SIZE: read_value[4:0] = ring_size[read_ring];
      FIELD_RING_PASID: read_value[PASID_W-1:0] = ring_pasid[read_ring];
      FIELD_RING_WEIGHT: read_value[7:0] = ring_weight[read_ring];
      FIELD_RING_CREDIT: read_value[CREDIT_W-1:0] = ring_credit[read_ring];
      FIELD_RING_CTRL: read_value[1:0] = {ring_irq_enable[read_ring], ring_enable[read_ring]};
      FIELD_RING_HEAD: read_value[RING_IDX_W-1:0] = ring_ctrl.head[read_ring];
      FIELD_RING_TAIL, FIELD_DOORBELL: read_value[RING_IDX_W-1:0] = ring_ctrl.tail[read_ring];
      FIELD_RING_STATUS: begin
        read_value[0] = ring_ctrl.halted[read_ring];
        read_value[15:8] = ring_ctrl.halt_cause[read_ring];
        read_value[16+:CREDIT_W] = ring_ctrl.outstanding[read_ring];
      end
      FIELD_DRIVE_CTRL: read_value[1:0] = {contain.contained[read_drive], drive_enable[read_drive]};
      FIELD_DRIVE_REQUESTER: read_value[15:0] = drive_requester[read_drive];
      FIELD_DRIVE_SQ_DB_LO: read_value[31:2] = drive_sq_db[read_drive][31:2];
      FIELD_DRIVE_SQ_DB_HI: read_value = drive_sq_db[read_drive][63:32];
      FIELD_DRIVE_CQ_DB_LO: read_value[31:2] = drive_cq_db[read_drive][31:2];
      FIELD_DRIVE_CQ_DB_HI: read_value = drive_cq_db[read_drive][63:32];
      FIELD_DRIVE_ASQ_DB_LO: read_value[31:2] = drive_asq_db[read_drive][31:2];
      FIELD_DRIVE_ASQ_DB_HI: read_value = drive_asq_db[read_drive][63:32];
      FIELD_DRIVE_ACQ_DB_LO: read_value[31:2] = drive_acq_db[read_drive][31:2];
      FIELD_DRIVE_ACQ_DB_HI: read_value = drive_acq_db[read_drive][63:32];
      FIELD_DRIVE_QUEUE: begin
        read_value[15:0] = drive_queue_id[read_drive];
        read_value[16+:SQ_IDX_W] = drive_depth_m1[read_drive];
      end
      FIELD_DRIVE_NS_COUNT: read_value = drive_ns_count[read_drive];
      FIELD_DRIVE_FORMAT: begin
        read_value[3:0]   = drive_lba_shift[read_drive];
        read_value[11:8]  = drive_mdts[read_drive];
        read_value[19:16] = drive_acl[read_drive];
        read_value[24]    = drive_sgl[read_drive];
      end
      FIELD_DRIVE_TIMEOUT: read_value = drive_timeout[read_drive];
      FIELD_MAILBOX_SQE: read_value = mailbox_read_sqe;
      FIELD_MAILBOX_SUBMIT: read_value = '0;
      FIELD_MAILBOX_STATUS: read_value[1:0] = mailbox_read_status;
      FIELD_MAILBOX_CQE: read_value = mailbox_read_cqe;
      default: read_mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      ar_held <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) ar_held <= 1'b1;
      if (ar_held && !r_valid) r_valid <= 1'b1;
      if (r_valid && s_axil_rready) begin
        r_valid <= 1'b0;
        ar_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) read_addr <= s_axil_araddr;
    if (ar_held && !r_valid) begin
      r_data <= read_value;
      r_resp <= read_mapped ? RESP_OKAY : RESP_SLVERR;
    end
  end

  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // power manager idle
  logic lite_busy;
  logic channel_busy;
  logic stats_busy;

  assign lite_busy = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || aw_held || w_held ||
      b_valid || ar_held || r_valid;
  assign channel_busy = ring_ctrl.doorbell_valid || ring_ctrl.head_write_valid ||
      ring_ctrl.halt_clear_valid || ring_ctrl.halt_event_valid || irq.valid || admin_sqe.valid ||
      admin_cqe.valid || (|mailbox_busy) || mailbox_pending;
  assign stats_busy = stats.stale_cqe || stats.duplicate_cqe || stats.reject || stats.replay_mark ||
      stats.prg_timeout || stats.prg_drop || stats.timeout || stats.contained || stats.stale_admin;

  logic work_now;
  logic work_last;

  assign work_now = lite_busy || channel_busy || stats_busy;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      work_last <= 1'b1;
      idle <= 1'b0;
    end else begin
      work_last <= work_now;
      idle <= !work_now && !work_last;
    end
  end
endmodule
