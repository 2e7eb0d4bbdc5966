interface vgd_stats_if;
  logic stale_cqe;
  logic duplicate_cqe;
  logic reject;
  logic replay_mark;
  logic prg_timeout;
  logic prg_drop;
  logic timeout;
  logic contained;
  logic stale_admin;

  modport completion(output stale_cqe, duplicate_cqe);
  modport inbound(output reject, replay_mark);
  modport ats(output prg_timeout, prg_drop);
  modport recovery(output timeout, contained, stale_admin);
  modport regs(
      input stale_cqe, duplicate_cqe, reject, replay_mark, prg_timeout, prg_drop, timeout, contained,
      input stale_admin
  );
endinterface
