module vgd_sgl_read
  import vgd_pkg::*;
  import vgd_sgl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [63:12] hbm_base,
    input logic [63:12] hbm_limit,

    // slots ready to look up their next beat
    input  logic [ SGL_SLOTS-1:0] request,
    output logic                  lookup_go,
    output logic [ SGL_SLOTS-1:0] lookup_grant,
    output logic [SGL_SLOT_W-1:0] lookup_slot,
    input  logic [     VPN_W-1:0] lookup_vpn,
    input  logic [   PASID_W-1:0] lookup_pasid,
    input  logic                  lookup_fresh,

    output logic       xlate_req_valid,
    input  logic       xlate_req_ready,
    output xlate_req_t xlate_req,
    input  logic       xlate_rsp_valid,
    input  xlate_rsp_t xlate_rsp,

    // answer, resolved a cycle after the response
    output logic                           answer_valid,
    output logic          [SGL_SLOT_W-1:0] answer_slot,
    output xlate_result_e                  answer_result,
    output logic                           answer_up,
    input  logic          [     VPN_W-1:0] answer_vpn,
    input  logic          [    LINE_W-1:0] answer_line,
    input  logic                           answer_half,
    input  logic                           answer_discard,

    output logic                   mem_ar_valid,
    input  logic                   mem_ar_ready,
    output logic [CLIENT_ID_W-1:0] mem_ar_id,
    output logic [     ADDR_W-1:0] mem_ar_addr,
    input  logic                   mem_r_valid,
    input  logic [CLIENT_ID_W-1:0] mem_r_id,

    output logic                   up_ar_valid,
    input  logic                   up_ar_ready,
    output logic [CLIENT_ID_W-1:0] up_ar_id,
    output logic [     ADDR_W-1:0] up_ar_addr,
    input  logic                   up_r_valid,
    input  logic [CLIENT_ID_W-1:0] up_r_id,

    output logic               release_mem_valid,
    input  logic               release_mem_ready,
    output logic [EPOCH_W-1:0] release_mem_epoch,
    output logic               release_up_valid,
    input  logic               release_up_ready,
    output logic [EPOCH_W-1:0] release_up_epoch,

    output logic busy
);
  localparam int unsigned PORTS = 2;
  localparam int unsigned PORT_MEM = 0;
  localparam int unsigned PORT_UP = 1;

  // lookup register
  logic pick_valid;

  assign lookup_go = pick_valid && (!xlate_req_valid || xlate_req_ready);

  vgd_sgl_pick #(
      .WIDTH(SGL_SLOTS)
  ) u_lookup_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(lookup_go),
      .grant(lookup_grant),
      .grant_index(lookup_slot),
      .grant_valid(pick_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) xlate_req_valid <= 1'b0;
    else if (lookup_go) xlate_req_valid <= 1'b1;
    else if (xlate_req_ready) xlate_req_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (lookup_go) begin
      xlate_req <= '{
          id: MISS_ID_W'(lookup_slot),
          pasid: lookup_pasid,
          vpn: lookup_vpn,
          need_write: 1'b0,
          pin: 1'b0,
          fresh: lookup_fresh
      };
    end
  end

  // response register, then the window compare
  logic rsp_valid;
  xlate_rsp_t rsp;
  logic [VPN_W-1:0] rsp_page;
  logic rsp_local;

  always_ff @(posedge clk) begin
    if (!rst_n) rsp_valid <= 1'b0;
    else rsp_valid <= xlate_rsp_valid;
  end

  always_ff @(posedge clk) begin
    if (xlate_rsp_valid) rsp <= xlate_rsp;
  end

  // the page bits below the answer's size come from the address looked up, which stays put until the answer
  assign rsp_page = (rsp.ppn & page_mask(rsp.page_size)) | (answer_vpn & ~page_mask(rsp.page_size));
  assign rsp_local = at_least(rsp_page, hbm_base) && !at_least(rsp_page, hbm_limit);

  assign answer_valid = rsp_valid;
  assign answer_slot = SGL_SLOT_W'(rsp.id);
  assign answer_result = (rsp.result == XLATE_NOPIN) ? XLATE_HIT : rsp.result;
  assign answer_up = !rsp_local;

  // one read per slot at a time, so the slot's own registers hold its address and epoch
  logic hit;
  logic skip;
  logic [BEAT_ADDR_W-1:0] beat_addr[SGL_SLOTS];
  logic [EPOCH_W-1:0] epoch[SGL_SLOTS];
  logic half[SGL_SLOTS];
  logic [SGL_SLOTS-1:0] pending[PORTS];

  assign hit  = answer_valid && answer_result == XLATE_HIT;
  assign skip = hit && answer_discard;

  always_ff @(posedge clk) begin
    if (hit) begin
      beat_addr[answer_slot] <= {rsp_page, answer_line};
      epoch[answer_slot] <= rsp.epoch;
      half[answer_slot] <= answer_half;
    end
  end

  // The round robin over the waiting slots loads a register of the chosen slot, and the address
  // register reads the slot's address from it in a later cycle. This keeps the arbiter and the
  // 32-way select of the address out of one cycle.
  logic [SGL_SLOTS-1:0] ar_grant[PORTS];
  logic [SGL_SLOT_W-1:0] ar_slot[PORTS];
  logic ar_any[PORTS];
  logic ar_pick[PORTS];
  logic chosen_valid[PORTS];
  logic [SGL_SLOT_W-1:0] chosen_slot[PORTS];
  logic ar_load[PORTS];
  logic ar_valid[PORTS];
  logic ar_ready[PORTS];
  logic [CLIENT_ID_W-1:0] ar_id[PORTS];
  logic [ADDR_W-1:0] ar_addr[PORTS];

  assign ar_ready[PORT_MEM] = mem_ar_ready;
  assign ar_ready[PORT_UP]  = up_ar_ready;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign ar_load[p] = chosen_valid[p] && (!ar_valid[p] || ar_ready[p]);
    assign ar_pick[p] = ar_any[p] && (!chosen_valid[p] || ar_load[p]);

    vgd_sgl_pick #(
        .WIDTH(SGL_SLOTS)
    ) u_ar_pick (
        .clk(clk),
        .rst_n(rst_n),
        .request(pending[p]),
        .advance(ar_pick[p]),
        .grant(ar_grant[p]),
        .grant_index(ar_slot[p]),
        .grant_valid(ar_any[p])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[p] <= '0;
        chosen_valid[p] <= 1'b0;
        ar_valid[p] <= 1'b0;
      end else begin
        if (ar_pick[p]) pending[p][ar_slot[p]] <= 1'b0;
        if (hit && !skip && answer_up == (p == PORT_UP)) pending[p][answer_slot] <= 1'b1;
        if (ar_pick[p]) chosen_valid[p] <= 1'b1;
        else if (ar_load[p]) chosen_valid[p] <= 1'b0;
        if (ar_load[p]) ar_valid[p] <= 1'b1;
        else if (ar_ready[p]) ar_valid[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (ar_pick[p]) chosen_slot[p] <= ar_slot[p];
    end

    always_ff @(posedge clk) begin
      if (ar_load[p]) begin
        ar_id[p]   <= {chosen_slot[p], half[chosen_slot[p]]};
        ar_addr[p] <= {beat_addr[chosen_slot[p]], BEAT_SHIFT'(0)};
      end
    end
  end

  assign mem_ar_valid = ar_valid[PORT_MEM];
  assign mem_ar_id = ar_id[PORT_MEM];
  assign mem_ar_addr = ar_addr[PORT_MEM];
  assign up_ar_valid = ar_valid[PORT_UP];
  assign up_ar_id = ar_id[PORT_UP];
  assign up_ar_addr = ar_addr[PORT_UP];

  // epoch releases, one per returned read and one per hit that is not read
  logic returned[PORTS];
  logic [EPOCH_W-1:0] returned_epoch[PORTS];
  logic release_valid[PORTS];
  logic release_ready[PORTS];
  logic [EPOCH_W-1:0] release_epoch[PORTS];
  logic [RELEASE_W-1:0] owed[PORTS][NUM_EPOCHS];
  logic [NUM_EPOCHS-1:0] owed_any[PORTS];
  logic [EPOCH_W-1:0] owed_pick[PORTS];
  logic release_load[PORTS];

  assign returned[PORT_MEM] = mem_r_valid;
  assign returned[PORT_UP] = up_r_valid;
  assign returned_epoch[PORT_MEM] = epoch[mem_r_id[CLIENT_ID_W-1:1]];
  assign returned_epoch[PORT_UP] = epoch[up_r_id[CLIENT_ID_W-1:1]];
  assign release_ready[PORT_MEM] = release_mem_ready;
  assign release_ready[PORT_UP] = release_up_ready;

  // A hit that is not read is counted a cycle after its answer, to keep the window compare out of the
  // epoch counts.
  logic skipped[PORTS];
  logic [EPOCH_W-1:0] skipped_epoch;

  always_ff @(posedge clk) begin
    if (skip) skipped_epoch <= rsp.epoch;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_release
    always_ff @(posedge clk) begin
      if (!rst_n) skipped[p] <= 1'b0;
      else skipped[p] <= skip && answer_up == (p == PORT_UP);
    end

    always_comb begin
      owed_pick[p] = '0;
      for (int e = NUM_EPOCHS - 1; e >= 0; e--) begin
        owed_any[p][e] = owed[p][e] != '0;
        if (owed_any[p][e]) owed_pick[p] = EPOCH_W'(e);
      end
    end

    assign release_load[p] = owed_any[p] != '0 && (!release_valid[p] || release_ready[p]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int e = 0; e < NUM_EPOCHS; e++) owed[p][e] <= '0;
      end else begin
        for (int e = 0; e < NUM_EPOCHS; e++) begin
          owed[p][e] <= owed[p][e] + RELEASE_W'(returned[p] && returned_epoch[p] == EPOCH_W'(e))
              + RELEASE_W'(skipped[p] && skipped_epoch == EPOCH_W'(e))
              - RELEASE_W'(release_load[p] && owed_pick[p] == EPOCH_W'(e));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) release_valid[p] <= 1'b0;
      else if (release_load[p]) release_valid[p] <= 1'b1;
      else if (release_ready[p]) release_valid[p] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (release_load[p]) release_epoch[p] <= owed_pick[p];
    end
  end

  assign release_mem_valid = release_valid[PORT_MEM];
  assign release_mem_epoch = release_epoch[PORT_MEM];
  assign release_up_valid  = release_valid[PORT_UP];
  assign release_up_epoch  = release_epoch[PORT_UP];

  always_comb begin
    busy = xlate_req_valid || rsp_valid || ar_valid[PORT_MEM] || ar_valid[PORT_UP] || release_valid[PORT_MEM]
        || release_valid[PORT_UP] || pending[PORT_MEM] != '0 || pending[PORT_UP] != '0 || skipped[PORT_MEM]
        || skipped[PORT_UP] || chosen_valid[PORT_MEM] || chosen_valid[PORT_UP];
    for (int e = 0; e < NUM_EPOCHS; e++) busy = busy || owed[PORT_MEM][e] != '0 || owed[PORT_UP][e] != '0;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_read;
  assign unused_read = ^{rsp.slot, ar_grant[PORT_MEM], ar_grant[PORT_UP], mem_r_id[0], up_r_id[0]};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
