interface vgd_utlb_if;
  import vgd_pkg::*;

  // stage two lookup, answered in the same cycle
  logic                lookup_valid;
  // the micro-TLBs answer from an entry of any size, so page_size is read only by monitors
  /* verilator lint_off UNUSEDSIGNAL */
  utlb_req_t           lookup;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                lookup_hit;
  logic [VPN_W-1:0]    lookup_ppn;
  logic [EPOCH_W-1:0]  lookup_epoch;

  // staged burst waiting for the ATC
  logic                miss_valid;
  logic                miss_ready;
  inbound_miss_t       miss;

  logic                fill_valid;
  inbound_fill_t       fill;

  modport inbound(
      output lookup_valid, lookup, input lookup_hit, lookup_ppn, lookup_epoch,
      output miss_valid, miss, input miss_ready,
      input fill_valid, fill
  );
  modport atc(
      input lookup_valid, lookup, output lookup_hit, lookup_ppn, lookup_epoch,
      input miss_valid, miss, output miss_ready,
      output fill_valid, fill
  );
  modport monitor(
      input lookup_valid, lookup, lookup_hit, lookup_ppn, lookup_epoch,
      input miss_valid, miss, miss_ready, fill_valid, fill
  );
endinterface
