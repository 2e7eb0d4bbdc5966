interface vgd_contain_if;
  import vgd_pkg::*;

  logic [NUM_DRIVES-1:0] contained;

  modport recovery(output contained);
  modport unit(input contained);
endinterface
