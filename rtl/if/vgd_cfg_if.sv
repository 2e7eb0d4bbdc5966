interface vgd_cfg_if;
  import vgd_pkg::*;

  logic                    enable;
  logic       [63:APERTURE_SHIFT] aperture_base;
  logic       [63:12]      hbm_base;
  logic       [63:12]      hbm_limit;
  // read by the replay, page-request and power units, which are built later
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [REPLAY_W-1:0] replay_limit;
  logic       [PRG_W:0]    prg_credits;
  logic       [31:0]       prg_timeout;
  logic                    flush_on_quiesce;
  logic       [15:0]       hysteresis;
  /* verilator lint_on UNUSEDSIGNAL */
  ring_cfg_t               ring     [NUM_RINGS];
  drive_cfg_t              drive    [NUM_DRIVES];

  modport regs(
      output enable, aperture_base, hbm_base, hbm_limit, replay_limit, prg_credits, prg_timeout,
      output flush_on_quiesce, hysteresis, ring, drive
  );
  modport unit(
      input enable, aperture_base, hbm_base, hbm_limit, replay_limit, prg_credits, prg_timeout,
      input flush_on_quiesce, hysteresis, ring, drive
  );
endinterface
