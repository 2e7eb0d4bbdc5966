module vgd_atc_fill
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completion to install, first when it has waiters
    input logic                 queue_valid,
    input logic                 queue_first,
    input logic [MISS_ID_W-1:0] queue_index,

    // entry taken next and its completion
    output logic       [MISS_ID_W-1:0] start_index,
    input  logic       [  PASID_W-1:0] start_pasid,
    input  logic       [    VPN_W-1:0] start_vpn,
    input  logic       [    VPN_W-1:0] start_ppn,
    input  page_size_e                 start_size,
    input  logic                       start_read,
    input  logic                       start_write,

    // entry being installed, and whether no invalidation has hit it since its completion
    output logic [MISS_ID_W-1:0] index,
    input  logic                 usable,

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

    // install finished in this cycle
    output logic              done,
    output logic              done_installed,
    output logic [SLOT_W-1:0] done_slot
);
  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_READ,
    FILL_MATCH,
    FILL_WRITE
  } fill_state_e;

  fill_state_e                 state;
  logic                        first_valid;
  logic        [MISS_ID_W-1:0] first_index;
  logic                        second_valid;
  logic        [MISS_ID_W-1:0] second_index;
  logic                        start_valid;
  logic                        start_ready;
  logic                        take;
  logic                        set_wait;
  logic        [    VPN_W-1:0] vpn;

  // installs for entries with waiters go ahead of those without (re-requests). An entry is
  // queued at most once, so no queue fills.
  /* verilator lint_off PINCONNECTEMPTY */
  vgd_fifo #(
      .WIDTH(MISS_ID_W),
      .DEPTH(MISS_ENTRIES)
  ) u_first_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(queue_valid && queue_first),
      .push_ready(),
      .push_data(queue_index),
      .pop_valid(first_valid),
      .pop_ready(start_ready),
      .pop_data(first_index),
      .count()
  );

  vgd_fifo #(
      .WIDTH(MISS_ID_W),
      .DEPTH(MISS_ENTRIES)
  ) u_second_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(queue_valid && !queue_first),
      .push_ready(),
      .push_data(queue_index),
      .pop_valid(second_valid),
      .pop_ready(start_ready && !first_valid),
      .pop_data(second_index),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign start_valid = first_valid || second_valid;
  assign start_index = first_valid ? first_index : second_index;

  assign done = (state == FILL_WRITE) && fill_write_grant;
  assign start_ready = (state == FILL_IDLE) || done;
  assign take = start_valid && start_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FILL_IDLE;
    end else begin
      unique case (state)
        FILL_IDLE:  if (take) state <= FILL_READ;
        FILL_READ:  if (fill_read_grant) state <= FILL_MATCH;
        FILL_MATCH: if (fill_match_valid) state <= FILL_WRITE;
        FILL_WRITE: if (fill_write_grant) state <= take ? FILL_READ : FILL_IDLE;
        default:    state <= FILL_IDLE;
      endcase
    end
  end

  // the set index is taken from flops a cycle after the load, and the read waits for it
  always_ff @(posedge clk) begin
    if (!rst_n) set_wait <= 1'b0;
    else set_wait <= take;
  end

  always_ff @(posedge clk) begin
    fill_set <= atc_set_index(fill_pasid, fill_vpn, fill_size);
    if (take) begin
      index <= start_index;
      fill_pasid <= start_pasid;
      vpn <= start_vpn;
      fill_ppn <= start_ppn & page_mask(start_size);
      fill_size <= start_size;
      fill_read_permission <= start_read;
      fill_write_permission <= start_write;
    end
    if (fill_match_valid && (state == FILL_MATCH)) begin
      fill_prefer_valid <= fill_match_hit;
      fill_prefer_way   <= fill_match_way;
    end
  end

  assign fill_vpn = vpn & page_mask(fill_size);
  assign fill_read_request = (state == FILL_READ) && !set_wait;
  assign fill_write_request = (state == FILL_WRITE);
  assign fill_drop = !usable;
  assign done_installed = fill_installed;
  assign done_slot = {fill_set, fill_installed_way};
endmodule
