bind vgd_top vgd_top_power_monitor u_power_monitor (
    .unit_enable(u_pwr.unit_enable[9:0]),
    .gate_enable({
      u_gate_rcv.enable,
      u_gate_port.enable,
      u_gate_cpl.enable,
      u_gate_inb.enable,
      u_gate_sub.enable,
      u_gate_ats.enable,
      u_gate_atc.enable,
      u_gate_split.enable,
      u_gate_ring.enable,
      u_gate_regs.enable
    }),
    .walker_gate_enable(u_gate_sgl.enable),
    .write_gate_enable(WRITE_PATH && unit_enable[UNITS-1]),
    .*
);
