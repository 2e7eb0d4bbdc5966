interface vgd_axi_rd_if #(
    parameter int unsigned ID_W   = vgd_pkg::CLIENT_ID_W,
    parameter int unsigned USER_W = 1
);
  import vgd_pkg::*;

  logic                ar_valid;
  logic                ar_ready;
  logic [ID_W-1:0]     ar_id;
  logic [ADDR_W-1:0]   ar_addr;
  logic [LEN_W-1:0]    ar_len;
  logic [SIZE_W-1:0]   ar_size;
  logic [USER_W-1:0]   ar_user;

  // responses are never refused
  logic                r_valid;
  logic [ID_W-1:0]     r_id;
  logic [DATA_W-1:0]   r_data;
  logic [1:0]          r_resp;
  logic                r_last;

  modport master(
      output ar_valid, ar_id, ar_addr, ar_len, ar_size, ar_user, input ar_ready,
      input r_valid, r_id, r_data, r_resp, r_last
  );
  modport slave(
      input ar_valid, ar_id, ar_addr, ar_len, ar_size, ar_user, output ar_ready,
      output r_valid, r_id, r_data, r_resp, r_last
  );
endinterface
