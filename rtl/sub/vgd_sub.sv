module vgd_sub
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.sub       cfg,
    vgd_stream_if.sink   sq_reserve,
    vgd_stream_if.sink   command,
    vgd_stream_if.sink   sq_head,
    vgd_stream_if.sink   admin_sqe,
    vgd_stream_if.sink   aperture_read,
    vgd_stream_if.source aperture_rdata,
    vgd_axi_wr_if.master up_wr,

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

  localparam int unsigned SQ_ROWS = NUM_DRIVES * SQ_DEPTH / 2;
  localparam int unsigned ADMIN_ROWS = NUM_DRIVES * ADMIN_DEPTH / 2;
  localparam int unsigned SQ_ROW_W = $clog2(SQ_ROWS);
  localparam int unsigned ADMIN_ROW_W = $clog2(ADMIN_ROWS);
  localparam int unsigned PAGE_INDEX_W = WINDOW_SHIFT - PAGE_SHIFT;
  localparam int unsigned HELD_W = SQ_IDX_W + 1;

  logic [NUM_DRIVES-1:0] drive_enable;
  logic [SQ_IDX_W-1:0] depth_m1[NUM_DRIVES];

  // per-drive queue state
  logic [SQ_IDX_W-1:0] sq_tail[NUM_DRIVES];
  logic [SQ_IDX_W-1:0] sq_head_index[NUM_DRIVES];
  logic [HELD_W-1:0] held[NUM_DRIVES];
  logic [ADMIN_IDX_W-1:0] admin_tail[NUM_DRIVES];
  logic [ADMIN_IDX_W-1:0] admin_head[NUM_DRIVES];
  logic [ADMIN_IDX_W-1:0] admin_tail_next[NUM_DRIVES];
  logic [ADMIN_IDX_W-1:0] admin_head_next[NUM_DRIVES];
  logic [NUM_DRIVES-1:0] admin_full;

  logic reserve_fire;
  logic command_fire;
  logic cmd_valid;
  logic head_fire;
  logic admin_fire;
  command_t cmd;
  sq_head_t head_msg;
  admin_sqe_t admin_msg;

  // reservations
  // ready is a function of the presented drive: the splitter offers a reservation for
  // one cycle and takes it back when it is not granted. The drive arrives late, so the room of
  // every SQ is kept in a flop, set from the next held count, and the drive only selects it.
  // The flop sees the depth a cycle late, which matters only for a QUEUE write to an enabled drive.
  logic [DRIVE_W-1:0] reserve_drive;
  logic [NUM_DRIVES-1:0] sq_room;

  assign reserve_drive = sq_reserve.data;
  assign sq_reserve.ready = running && cfg.drive_enable[reserve_drive] && sq_room[reserve_drive];
  assign reserve_fire = sq_reserve.valid && sq_reserve.ready;

  assign command.ready = running;
  assign sq_head.ready = running;
  assign head_msg = sq_head.data;
  assign command_fire = command.valid && command.ready;
  assign head_fire = sq_head.valid && sq_head.ready;

  // the admin entry arrives late from the recovery unit's queue, so the fullness of every admin
  // queue is kept in a flop and the entry only selects it
  assign admin_msg = admin_sqe.data;
  assign admin_sqe.ready = running && cfg.drive_enable[admin_msg.drive] && !admin_full[admin_msg.drive];
  assign admin_fire = admin_sqe.valid && admin_sqe.ready;

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      admin_tail_next[d] = admin_tail[d];
      admin_head_next[d] = admin_head[d];
      if (!cfg.drive_enable[d]) begin
        admin_tail_next[d] = '0;
        admin_head_next[d] = '0;
      end else begin
        if (head_fire && head_msg.admin && head_msg.drive == DRIVE_W'(d)) begin
          admin_head_next[d] = head_msg.head[ADMIN_IDX_W-1:0];
        end
        if (admin_fire && admin_msg.drive == DRIVE_W'(d)) admin_tail_next[d] = admin_tail[d] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int d = 0; d < NUM_DRIVES; d++) begin
        admin_tail[d] <= '0;
        admin_head[d] <= '0;
      end
      admin_full <= '0;
    end else begin
      for (int d = 0; d < NUM_DRIVES; d++) begin
        admin_tail[d] <= admin_tail_next[d];
        admin_head[d] <= admin_head_next[d];
        admin_full[d] <= (admin_tail_next[d] - admin_head_next[d]) == ADMIN_IDX_W'(ADMIN_DEPTH - 1);
      end
    end
  end

  // command stage at the input
  always_ff @(posedge clk) begin
    if (!unit_rst_n) cmd_valid <= 1'b0;
    else cmd_valid <= command_fire;
  end

  always_ff @(posedge clk) begin
    if (command_fire) cmd <= command.data;
  end

  // entries freed by a new head, modulo the configured depth
  function automatic logic [HELD_W-1:0] freed_entries(
      logic [SQ_IDX_W-1:0] new_head, logic [SQ_IDX_W-1:0] old_head, logic [SQ_IDX_W-1:0] last_index);
    if (new_head >= old_head) freed_entries = HELD_W'(new_head) - HELD_W'(old_head);
    else freed_entries = HELD_W'(new_head) + HELD_W'(last_index) + 1'b1 - HELD_W'(old_head);
  endfunction

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int d = 0; d < NUM_DRIVES; d++) begin
        sq_tail[d] <= '0;
        sq_head_index[d] <= '0;
        held[d] <= '0;
        sq_room[d] <= depth_m1[d] != '0;
      end
    end else begin
      for (int d = 0; d < NUM_DRIVES; d++) begin
        if (!cfg.drive_enable[d]) begin
          sq_tail[d] <= '0;
          sq_head_index[d] <= '0;
          held[d] <= '0;
          sq_room[d] <= depth_m1[d] != '0;
        end else begin
          logic [HELD_W-1:0] freed;
          logic [HELD_W-1:0] held_next;
          freed = '0;
          if (head_fire && !head_msg.admin && head_msg.drive == DRIVE_W'(d)) begin
            freed = freed_entries(head_msg.head, sq_head_index[d], depth_m1[d]);
            sq_head_index[d] <= head_msg.head;
          end
          held_next = held[d] + HELD_W'(reserve_fire && reserve_drive == DRIVE_W'(d)) - freed;
          held[d] <= held_next;
          sq_room[d] <= held_next < HELD_W'(depth_m1[d]);
          if (cmd_valid && cmd.drive == DRIVE_W'(d)) begin
            if (sq_tail[d] == depth_m1[d]) sq_tail[d] <= '0;
            else sq_tail[d] <= sq_tail[d] + 1'b1;
          end
        end
      end
    end
  end

  // sqe build
  logic [SQ_IDX_W-1:0] write_slot;
  logic [PAGE_INDEX_W-1:0] first_page;
  logic [PAGE_INDEX_W-1:0] last_page;
  logic [PAGE_INDEX_W-1:0] extra_pages;
  logic [63:0] prp1;
  logic [63:0] prp2;
  logic [SQE_W-1:0] sqe;
  cid_t cid;

  assign write_slot = sq_tail[cmd.drive];
  assign first_page = cmd.offset[WINDOW_SHIFT-1:PAGE_SHIFT];
  assign last_page = PAGE_INDEX_W'((CMD_LEN_W'(cmd.offset) + cmd.length - 1'b1) >> PAGE_SHIFT);
  assign extra_pages = last_page - first_page;
  assign cid = '{generation: cmd.generation, tag: cmd.tag};
  assign prp1 = {cfg.aperture_base, cmd.tag, cmd.offset};

  always_comb begin
    if (extra_pages == '0) prp2 = '0;
    else if (extra_pages == PAGE_INDEX_W'(1)) prp2 = {cfg.aperture_base, cmd.tag, first_page + 1'b1, 12'h000};
    else
      prp2 = {
        cfg.aperture_base,
        CONTROL_TAG_FIRST[TAG_W-1:DRIVE_W],
        cmd.tag[TAG_W-1:SQ_IDX_W],
        2'b11,
        cmd.tag[SQ_IDX_W-1:0],
        8'h00
      };
  end

  // an SGL data pointer is one Data Block over the command's window, identifier 0 in dword 9
  always_comb begin
    sqe = '0;
    sqe[7:0] = cmd.opcode;
    sqe[31:16] = cid;
    sqe[63:32] = cmd.nsid;
    sqe[255:192] = prp1;
    if (cmd.sgl) begin
      sqe[15:14] = 2'b01;
      sqe[287:256] = 32'(cmd.length);
    end else begin
      sqe[319:256] = prp2;
    end
    sqe[383:320] = cmd.slba;
    sqe[399:384] = cmd.nlb;
  end

  // admin entries arrive with their identifiers set: mailbox commands and Aborts
  logic [SQE_W-1:0] admin_entry;
  logic [ADMIN_IDX_W-1:0] admin_slot;

  assign admin_entry = admin_msg.entry;
  assign admin_slot = admin_tail[admin_msg.drive];

  // queue and page writes, registered at the memory inputs
  logic sq_write_even;
  logic sq_write_odd;
  logic [SQ_ROW_W-1:0] sq_write_row;
  logic [SQE_W-1:0] sq_write_entry;
  logic [TAG_W-1:0] pages_write_tag;
  logic [2*PAGE_INDEX_W-1:0] pages_write_data;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      sq_write_even <= 1'b0;
      sq_write_odd  <= 1'b0;
    end else begin
      sq_write_even <= cmd_valid && !write_slot[0];
      sq_write_odd  <= cmd_valid && write_slot[0];
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid) begin
      sq_write_row <= {cmd.drive, write_slot[SQ_IDX_W-1:1]};
      sq_write_entry <= sqe;
      pages_write_tag <= cmd.tag;
      pages_write_data <= {first_page, last_page};
    end
  end

  // queue memories, even and odd entries in separate banks so a read beat takes both
  logic sq_read;
  logic [SQ_ROW_W-1:0] sq_read_row;
  logic [SQE_W-1:0] sq_even_data;
  logic [SQE_W-1:0] sq_odd_data;
  logic admin_read;
  logic [ADMIN_ROW_W-1:0] admin_read_row;
  logic [SQE_W-1:0] admin_even_data;
  logic [SQE_W-1:0] admin_odd_data;
  logic list_read;
  logic [TAG_W-1:0] list_read_tag;
  logic [2*PAGE_INDEX_W-1:0] list_data;

  vgd_ram_1r1w #(
      .DEPTH(SQ_ROWS),
      .WIDTH(SQE_W)
  ) u_sq_even (
      .clk(clk),
      .write(sq_write_even),
      .write_addr(sq_write_row),
      .write_data(sq_write_entry),
      .read(sq_read),
      .read_addr(sq_read_row),
      .read_data(sq_even_data)
  );

  vgd_ram_1r1w #(
      .DEPTH(SQ_ROWS),
      .WIDTH(SQE_W)
  ) u_sq_odd (
      .clk(clk),
      .write(sq_write_odd),
      .write_addr(sq_write_row),
      .write_data(sq_write_entry),
      .read(sq_read),
      .read_addr(sq_read_row),
      .read_data(sq_odd_data)
  );

  vgd_ram_1r1w #(
      .DEPTH(ADMIN_ROWS),
      .WIDTH(SQE_W)
  ) u_admin_even (
      .clk(clk),
      .write(admin_fire && !admin_slot[0]),
      .write_addr({admin_msg.drive, admin_slot[ADMIN_IDX_W-1:1]}),
      .write_data(admin_entry),
      .read(admin_read),
      .read_addr(admin_read_row),
      .read_data(admin_even_data)
  );

  vgd_ram_1r1w #(
      .DEPTH(ADMIN_ROWS),
      .WIDTH(SQE_W)
  ) u_admin_odd (
      .clk(clk),
      .write(admin_fire && admin_slot[0]),
      .write_addr({admin_msg.drive, admin_slot[ADMIN_IDX_W-1:1]}),
      .write_data(admin_entry),
      .read(admin_read),
      .read_addr(admin_read_row),
      .read_data(admin_odd_data)
  );

  // first and last window page of each tag, for list reads
  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(2 * PAGE_INDEX_W)
  ) u_pages (
      .clk(clk),
      .write(sq_write_even || sq_write_odd),
      .write_addr(pages_write_tag),
      .write_data(pages_write_data),
      .read(list_read),
      .read_addr(list_read_tag),
      .read_data(list_data)
  );

  logic reader_busy;

  vgd_sub_reader u_reader (
      .clk(clk),
      .rst_n(unit_rst_n),
      .aperture_base(cfg.aperture_base),
      .read_valid(aperture_read.valid),
      .read_ready(aperture_read.ready),
      .read_request(aperture_read.data),
      .beat_valid(aperture_rdata.valid),
      .beat_ready(aperture_rdata.ready),
      .beat(aperture_rdata.data),
      .sq_read(sq_read),
      .sq_read_row(sq_read_row),
      .sq_even_data(sq_even_data),
      .sq_odd_data(sq_odd_data),
      .admin_read(admin_read),
      .admin_read_row(admin_read_row),
      .admin_even_data(admin_even_data),
      .admin_odd_data(admin_odd_data),
      .list_read(list_read),
      .list_read_tag(list_read_tag),
      .list_data(list_data),
      .busy(reader_busy)
  );

  // doorbells
  logic [SQ_IDX_W-1:0] doorbell_sq_tail[NUM_DRIVES];
  logic doorbell_pending;
  logic [SQ_IDX_W-1:0] written_tail[NUM_DRIVES];

  // the tail moves a cycle ahead of the queue write, so the doorbell takes a delayed copy
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int d = 0; d < NUM_DRIVES; d++) written_tail[d] <= '0;
    end else begin
      for (int d = 0; d < NUM_DRIVES; d++) written_tail[d] <= sq_tail[d];
    end
  end
  logic [ADMIN_IDX_W-1:0] doorbell_admin_tail[NUM_DRIVES];
  logic [63:2] sq_doorbell_address[NUM_DRIVES];
  logic [63:2] admin_doorbell_address[NUM_DRIVES];

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      drive_enable[d] = cfg.drive_enable[d];
      depth_m1[d] = cfg.drive_depth_m1[d];
      doorbell_sq_tail[d] = written_tail[d];
      doorbell_admin_tail[d] = admin_tail[d];
      sq_doorbell_address[d] = cfg.drive_sq_doorbell[d];
      admin_doorbell_address[d] = cfg.drive_asq_doorbell[d];
    end
  end

  vgd_sub_doorbell u_doorbell (
      .clk(clk),
      .rst_n(unit_rst_n),
      .drive_enable(drive_enable),
      .sq_tail(doorbell_sq_tail),
      .admin_tail(doorbell_admin_tail),
      .sq_address(sq_doorbell_address),
      .admin_address(admin_doorbell_address),
      .aw_valid(up_wr.aw_valid),
      .aw_ready(up_wr.aw_ready),
      .aw_id(up_wr.aw_id),
      .aw_addr(up_wr.aw_addr),
      .aw_len(up_wr.aw_len),
      .aw_size(up_wr.aw_size),
      .aw_user(up_wr.aw_user),
      .w_valid(up_wr.w_valid),
      .w_ready(up_wr.w_ready),
      .w_data(up_wr.w_data),
      .w_strb(up_wr.w_strb),
      .w_last(up_wr.w_last),
      .b_valid(up_wr.b_valid),
      .b_id(up_wr.b_id),
      .pending(doorbell_pending)
  );

  // power manager idle
  logic work_now;
  logic work_last;

  assign work_now = reader_busy || doorbell_pending || cmd_valid || sq_write_even || sq_write_odd ||
      sq_reserve.valid || command.valid || sq_head.valid || admin_sqe.valid ||
      aperture_read.valid || aperture_rdata.valid || up_wr.aw_valid || up_wr.w_valid ||
      up_wr.b_valid;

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
