interface vgd_inv_if;
  import vgd_pkg::*;

  logic                 work_valid;
  logic                 work_ready;
  inv_work_t            work;
  // read by the invalidation engine, which is built later
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 work_done;
  logic                 advance;
  logic [EPOCH_W-1:0]   epoch;
  logic [NUM_EPOCHS-1:0] epoch_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  modport ats(
      output work_valid, work, input work_ready, input work_done,
      output advance, input epoch, input epoch_idle
  );
  modport atc(
      input work_valid, work, output work_ready, output work_done,
      input advance, output epoch, output epoch_idle
  );
endinterface
