interface vgd_tag_if;
  import vgd_pkg::*;

  logic       valid;
  tag_write_t data;

  modport writer(output valid, output data);
  modport reader(input valid, input data);
endinterface
