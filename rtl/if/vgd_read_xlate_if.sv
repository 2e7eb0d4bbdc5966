interface vgd_read_xlate_if;
  import vgd_pkg::*;

  // micro-TLB lookup, answered in the same cycle; a hit is counted in lookup_epoch
  logic               lookup_valid;
  // the micro-TLBs answer from an entry of any size, so page_size is read only by monitors
  /* verilator lint_off UNUSEDSIGNAL */
  utlb_req_t          lookup;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               lookup_hit;
  logic [VPN_W-1:0]   lookup_ppn;
  logic [EPOCH_W-1:0] lookup_epoch;

  // micro-TLB miss, answered exactly once; a hit answer is counted in its epoch
  logic               miss_valid;
  logic               miss_ready;
  read_miss_t         miss;
  logic               answer_valid;
  read_answer_t       answer;

  modport reader(
      output lookup_valid, lookup, input lookup_hit, lookup_ppn, lookup_epoch,
      output miss_valid, miss, input miss_ready,
      input answer_valid, answer
  );
  modport atc(
      input lookup_valid, lookup, output lookup_hit, lookup_ppn, lookup_epoch,
      input miss_valid, miss, output miss_ready,
      output answer_valid, answer
  );
  modport monitor(
      input lookup_valid, lookup, lookup_hit, lookup_ppn, lookup_epoch,
      input miss_valid, miss, miss_ready, answer_valid, answer
  );
endinterface
