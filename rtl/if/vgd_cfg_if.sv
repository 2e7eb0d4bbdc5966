interface vgd_cfg_if;
  import vgd_pkg::*;

  logic                          enable;
  logic [63:APERTURE_SHIFT]      aperture_base;
  logic [63:12]                  hbm_base;
  logic [63:12]                  hbm_limit;
  logic [REPLAY_W-1:0]           replay_limit;
  logic [PRG_W:0]                prg_credits;
  logic [31:0]                   prg_timeout;
  logic                          flush_on_quiesce;
  logic [15:0]                   hysteresis;

  // rings
  ring_cfg_t                     ring              [NUM_RINGS];
  logic [NUM_RINGS-1:0]          ring_irq_enable;

  // drives, one array per field, so that a unit carries only the fields it reads
  logic [NUM_DRIVES-1:0]         drive_enable;
  logic [15:0]                   drive_requester   [NUM_DRIVES];
  logic [63:2]                   drive_sq_doorbell [NUM_DRIVES];
  logic [63:2]                   drive_cq_doorbell [NUM_DRIVES];
  logic [63:2]                   drive_asq_doorbell[NUM_DRIVES];
  logic [63:2]                   drive_acq_doorbell[NUM_DRIVES];
  logic [15:0]                   drive_queue_id    [NUM_DRIVES];
  logic [SQ_IDX_W-1:0]           drive_depth_m1    [NUM_DRIVES];
  logic [31:0]                   drive_ns_count    [NUM_DRIVES];
  logic [3:0]                    drive_lba_shift   [NUM_DRIVES];
  logic [3:0]                    drive_mdts        [NUM_DRIVES];
  logic [3:0]                    drive_acl         [NUM_DRIVES];
  logic [31:0]                   drive_timeout     [NUM_DRIVES];
  logic [NUM_DRIVES-1:0]         drive_sgl;

  modport regs(
      output enable, aperture_base, hbm_base, hbm_limit, replay_limit, prg_credits, prg_timeout,
      output flush_on_quiesce, hysteresis, ring, ring_irq_enable,
      output drive_enable, drive_requester, drive_sq_doorbell, drive_cq_doorbell,
      output drive_asq_doorbell, drive_acq_doorbell, drive_queue_id, drive_depth_m1,
      output drive_ns_count, drive_lba_shift, drive_mdts, drive_acl, drive_timeout, drive_sgl
  );

  modport ring_unit(
      input enable, ring, ring_irq_enable, drive_enable, drive_ns_count, drive_lba_shift
  );

  modport split(
      input drive_lba_shift, drive_mdts, drive_sgl
  );

  modport ats(
      input prg_credits, prg_timeout
  );

  modport sub(
      input aperture_base, drive_enable, drive_depth_m1, drive_sq_doorbell, drive_asq_doorbell
  );

  modport inb(
      input aperture_base, hbm_base, hbm_limit, drive_enable, drive_requester, drive_depth_m1
  );

  modport cpl(
      input replay_limit, hbm_base, hbm_limit, ring_irq_enable, drive_enable, drive_depth_m1,
      input drive_cq_doorbell, drive_acq_doorbell
  );

  modport rcv(
      input drive_enable, drive_queue_id, drive_acl, drive_timeout
  );

  modport wrp(
      input hbm_base, hbm_limit
  );
  modport sgl(
      input hbm_base, hbm_limit
  );
endinterface
