interface vgd_contain_if;
  import vgd_pkg::*;

  logic [NUM_DRIVES-1:0] contained;
  // toggles when the drive's contained bit rises
  logic [NUM_DRIVES-1:0] phase;

  modport recovery(output contained, phase);
  modport unit(input contained);
  modport intake(input contained, phase);
endinterface
