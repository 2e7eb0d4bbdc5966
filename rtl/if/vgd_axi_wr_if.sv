interface vgd_axi_wr_if #(
    parameter int unsigned ID_W   = vgd_pkg::CLIENT_ID_W,
    parameter int unsigned USER_W = 1
);
  import vgd_pkg::*;

  logic                aw_valid;
  logic                aw_ready;
  logic [ID_W-1:0]     aw_id;
  logic [ADDR_W-1:0]   aw_addr;
  logic [LEN_W-1:0]    aw_len;
  logic [SIZE_W-1:0]   aw_size;
  logic [USER_W-1:0]   aw_user;

  logic                w_valid;
  logic                w_ready;
  logic [DATA_W-1:0]   w_data;
  logic [STRB_W-1:0]   w_strb;
  logic                w_last;

  // responses are never refused
  logic                b_valid;
  logic [ID_W-1:0]     b_id;
  logic [1:0]          b_resp;

  modport master(
      output aw_valid, aw_id, aw_addr, aw_len, aw_size, aw_user, input aw_ready,
      output w_valid, w_data, w_strb, w_last, input w_ready,
      input b_valid, b_id, b_resp
  );
  modport slave(
      input aw_valid, aw_id, aw_addr, aw_len, aw_size, aw_user, output aw_ready,
      input w_valid, w_data, w_strb, w_last, output w_ready,
      output b_valid, b_id, b_resp
  );
endinterface
