interface vgd_xlate_if;
  import vgd_pkg::*;

  logic       req_valid;
  logic       req_ready;
  xlate_req_t req;
  logic       rsp_valid;
  xlate_rsp_t rsp;

  modport client(output req_valid, output req, input req_ready, input rsp_valid, input rsp);
  modport server(input req_valid, input req, output req_ready, output rsp_valid, output rsp);
  modport monitor(input req_valid, input req, input req_ready, input rsp_valid, input rsp);
endinterface
