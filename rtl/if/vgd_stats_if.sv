interface vgd_stats_if;
  logic stale_cqe;
  logic duplicate_cqe;
  logic reject;
  logic replay_mark;

  modport completion(output stale_cqe, duplicate_cqe);
  modport inbound(output reject, replay_mark);
  modport regs(input stale_cqe, duplicate_cqe, reject, replay_mark);
endinterface
