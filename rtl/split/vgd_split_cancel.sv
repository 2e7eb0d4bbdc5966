module vgd_split_cancel
  import vgd_pkg::*;
  import vgd_split_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_DRIVES-1:0] contained,
    input logic [NUM_DRIVES-1:0] phase,

    input logic               intake,
    input logic [  RID_W-1:0] intake_rid,
    input logic [DRIVE_W-1:0] intake_drive,
    input logic               intake_phase,

    // the entry whose flag is wanted in the next cycle
    input  logic [ENTRY_W-1:0] entry,
    output logic               cancelled
);
  // a request whose drive was contained after its validation stays cancelled after the release,
  // because a part can wait for an answer far longer than a containment lasts. replays need no
  // flag, as the release waits for their tags
  logic [NUM_RIDS-1:0] request_cancelled;
  logic [DRIVE_W-1:0] rid_drive[NUM_RIDS];
  logic [NUM_DRIVES-1:0] phase_seen;
  logic [NUM_DRIVES-1:0] rise;
  logic intake_cancelled;

  // phase is compared rather than contained, so a containment that comes and goes while the
  // clock is gated is still seen
  assign rise = phase ^ phase_seen;

  // the ring front end samples the phase at validation, and at most one rise can pass while a
  // request waits for intake, because the drive gets no new command before that request
  assign intake_cancelled = contained[intake_drive] || intake_phase != phase[intake_drive];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_seen <= '0;
      request_cancelled <= '0;
    end else begin
      phase_seen <= phase;
      for (int r = 0; r < NUM_RIDS; r++) begin
        if (intake && intake_rid == RID_W'(r)) request_cancelled[r] <= intake_cancelled;
        else if (rise[rid_drive[r]]) request_cancelled[r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (intake) rid_drive[intake_rid] <= intake_drive;
  end

  // a rise of this cycle is included, so the flag is never a cycle late
  logic [RID_W-1:0] entry_rid;

  assign entry_rid = entry[RID_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) cancelled <= 1'b0;
    else cancelled <= !entry[ENTRY_W-1] && (request_cancelled[entry_rid] || rise[rid_drive[entry_rid]]);
  end
endmodule
