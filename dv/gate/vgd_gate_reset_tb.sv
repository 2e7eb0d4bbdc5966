module vgd_gate_reset_tb #(
    parameter int unsigned FIRST_CHECKED = 4
);
  import vgd_pkg::*;

  localparam realtime PERIOD = 3ns;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned DEASSERT_EDGES = 3;
  localparam int unsigned AFTER_CYCLES = 24;
  localparam int unsigned LAST_CHECKED = RESET_CYCLES + DEASSERT_EDGES - 1 + AFTER_CYCLES;

  localparam int unsigned OUTPUTS = 30;
  localparam int unsigned OUTPUT_W = NUM_GROUPS;
  localparam string NAMES[OUTPUTS] = '{
      "s_axil_bvalid",
      "s_axil_rvalid",
      "s_axi_bvalid",
      "s_axi_rvalid",
      "m_mem_awvalid",
      "m_mem_wvalid",
      "m_mem_arvalid",
      "m_up_awvalid",
      "m_up_wvalid",
      "m_up_arvalid",
      "ats_treq_valid",
      "ats_invcpl_valid",
      "ats_prq_valid",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_arready",
      "s_axi_awready",
      "s_axi_wready",
      "s_axi_arready",
      "m_mem_bready",
      "m_mem_rready",
      "m_up_bready",
      "m_up_rready",
      "ats_tcpl_ready",
      "ats_inv_ready",
      "ats_prgrsp_ready",
      "irq_group",
      "qacceptn",
      "qdeny",
      "qactive"
  };
  // value of each output from R4 until D2
  localparam logic [OUTPUT_W-1:0] RESET_VALUES[OUTPUTS] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 1};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // inputs
  logic                   s_axil_awvalid;
  logic [LITE_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0]             s_axil_awprot;
  logic                   s_axil_wvalid;
  logic [LITE_DATA_W-1:0] s_axil_wdata;
  logic [3:0]             s_axil_wstrb;
  logic                   s_axil_bready;
  logic                   s_axil_arvalid;
  logic [LITE_ADDR_W-1:0] s_axil_araddr;
  logic [2:0]             s_axil_arprot;
  logic                   s_axil_rready;
  logic                   s_axi_awvalid;
  logic [S_ID_W-1:0]      s_axi_awid;
  logic [ADDR_W-1:0]      s_axi_awaddr;
  logic [LEN_W-1:0]       s_axi_awlen;
  logic [SIZE_W-1:0]      s_axi_awsize;
  logic [1:0]             s_axi_awburst;
  logic [S_USER_W-1:0]    s_axi_awuser;
  logic                   s_axi_wvalid;
  logic [DATA_W-1:0]      s_axi_wdata;
  logic [STRB_W-1:0]      s_axi_wstrb;
  logic                   s_axi_wlast;
  logic                   s_axi_bready;
  logic                   s_axi_arvalid;
  logic [S_ID_W-1:0]      s_axi_arid;
  logic [ADDR_W-1:0]      s_axi_araddr;
  logic [LEN_W-1:0]       s_axi_arlen;
  logic [SIZE_W-1:0]      s_axi_arsize;
  logic [1:0]             s_axi_arburst;
  logic [S_USER_W-1:0]    s_axi_aruser;
  logic                   s_axi_rready;
  logic                   m_mem_awready;
  logic                   m_mem_wready;
  logic                   m_mem_bvalid;
  logic [M_ID_W-1:0]      m_mem_bid;
  logic [1:0]             m_mem_bresp;
  logic                   m_mem_arready;
  logic                   m_mem_rvalid;
  logic [M_ID_W-1:0]      m_mem_rid;
  logic [DATA_W-1:0]      m_mem_rdata;
  logic [1:0]             m_mem_rresp;
  logic                   m_mem_rlast;
  logic                   m_up_awready;
  logic                   m_up_wready;
  logic                   m_up_bvalid;
  logic [M_ID_W-1:0]      m_up_bid;
  logic [1:0]             m_up_bresp;
  logic                   m_up_arready;
  logic                   m_up_rvalid;
  logic [M_ID_W-1:0]      m_up_rid;
  logic [DATA_W-1:0]      m_up_rdata;
  logic [1:0]             m_up_rresp;
  logic                   m_up_rlast;
  logic                   ats_treq_ready;
  logic                   ats_tcpl_valid;
  logic [MISS_ID_W-1:0]   ats_tcpl_id;
  logic [1:0]             ats_tcpl_status;
  logic [VPN_W-1:0]       ats_tcpl_ppn;
  logic [1:0]             ats_tcpl_page_size;
  logic                   ats_tcpl_read;
  logic                   ats_tcpl_write;
  logic                   ats_inv_valid;
  logic [ITAG_W-1:0]      ats_inv_itag;
  logic                   ats_inv_pasid_valid;
  logic [PASID_W-1:0]     ats_inv_pasid;
  logic                   ats_inv_global;
  logic [VPN_W-1:0]       ats_inv_vpn;
  logic [5:0]             ats_inv_size_log2;
  logic                   ats_invcpl_ready;
  logic                   ats_prq_ready;
  logic                   ats_prgrsp_valid;
  logic [PRG_W-1:0]       ats_prgrsp_prg_index;
  logic [PASID_W-1:0]     ats_prgrsp_pasid;
  logic [3:0]             ats_prgrsp_code;
  logic                   qreqn;
  // outputs
  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic                   s_axil_bvalid;
  logic [1:0]             s_axil_bresp;
  logic                   s_axil_arready;
  logic                   s_axil_rvalid;
  logic [LITE_DATA_W-1:0] s_axil_rdata;
  logic [1:0]             s_axil_rresp;
  logic                   s_axi_awready;
  logic                   s_axi_wready;
  logic                   s_axi_bvalid;
  logic [S_ID_W-1:0]      s_axi_bid;
  logic [1:0]             s_axi_bresp;
  logic                   s_axi_arready;
  logic                   s_axi_rvalid;
  logic [S_ID_W-1:0]      s_axi_rid;
  logic [DATA_W-1:0]      s_axi_rdata;
  logic [1:0]             s_axi_rresp;
  logic                   s_axi_rlast;
  logic                   m_mem_awvalid;
  logic [M_ID_W-1:0]      m_mem_awid;
  logic [ADDR_W-1:0]      m_mem_awaddr;
  logic [LEN_W-1:0]       m_mem_awlen;
  logic [SIZE_W-1:0]      m_mem_awsize;
  logic [1:0]             m_mem_awburst;
  logic                   m_mem_wvalid;
  logic [DATA_W-1:0]      m_mem_wdata;
  logic [STRB_W-1:0]      m_mem_wstrb;
  logic                   m_mem_wlast;
  logic                   m_mem_bready;
  logic                   m_mem_arvalid;
  logic [M_ID_W-1:0]      m_mem_arid;
  logic [ADDR_W-1:0]      m_mem_araddr;
  logic [LEN_W-1:0]       m_mem_arlen;
  logic [SIZE_W-1:0]      m_mem_arsize;
  logic [1:0]             m_mem_arburst;
  logic                   m_mem_rready;
  logic                   m_up_awvalid;
  logic [M_ID_W-1:0]      m_up_awid;
  logic [ADDR_W-1:0]      m_up_awaddr;
  logic [LEN_W-1:0]       m_up_awlen;
  logic [SIZE_W-1:0]      m_up_awsize;
  logic [1:0]             m_up_awburst;
  logic [UP_USER_W-1:0]   m_up_awuser;
  logic                   m_up_wvalid;
  logic [DATA_W-1:0]      m_up_wdata;
  logic [STRB_W-1:0]      m_up_wstrb;
  logic                   m_up_wlast;
  logic                   m_up_bready;
  logic                   m_up_arvalid;
  logic [M_ID_W-1:0]      m_up_arid;
  logic [ADDR_W-1:0]      m_up_araddr;
  logic [LEN_W-1:0]       m_up_arlen;
  logic [SIZE_W-1:0]      m_up_arsize;
  logic [1:0]             m_up_arburst;
  logic [UP_USER_W-1:0]   m_up_aruser;
  logic                   m_up_rready;
  logic                   ats_treq_valid;
  logic [MISS_ID_W-1:0]   ats_treq_id;
  logic                   ats_treq_pasid_valid;
  logic [PASID_W-1:0]     ats_treq_pasid;
  logic [VPN_W-1:0]       ats_treq_vpn;
  logic                   ats_treq_no_write;
  logic                   ats_tcpl_ready;
  logic                   ats_inv_ready;
  logic                   ats_invcpl_valid;
  logic [INV_SLOTS-1:0]   ats_invcpl_itags;
  logic                   ats_prq_valid;
  logic [PRG_W-1:0]       ats_prq_prg_index;
  logic [PASID_W-1:0]     ats_prq_pasid;
  logic [VPN_W-1:0]       ats_prq_vpn;
  logic                   ats_prq_read;
  logic                   ats_prq_write;
  logic                   ats_prq_last;
  logic                   ats_prgrsp_ready;
  logic                   qacceptn;
  logic                   qdeny;
  logic                   qactive;
  logic [NUM_GROUPS-1:0]  irq_group;

  vgd_top u_dut (.*);

  always #(PERIOD / 2) clk = ~clk;

  // control outputs, in the order of NAMES
  logic [OUTPUT_W-1:0] observed[OUTPUTS];
  always_comb begin
    observed = '{
        OUTPUT_W'(s_axil_bvalid),
        OUTPUT_W'(s_axil_rvalid),
        OUTPUT_W'(s_axi_bvalid),
        OUTPUT_W'(s_axi_rvalid),
        OUTPUT_W'(m_mem_awvalid),
        OUTPUT_W'(m_mem_wvalid),
        OUTPUT_W'(m_mem_arvalid),
        OUTPUT_W'(m_up_awvalid),
        OUTPUT_W'(m_up_wvalid),
        OUTPUT_W'(m_up_arvalid),
        OUTPUT_W'(ats_treq_valid),
        OUTPUT_W'(ats_invcpl_valid),
        OUTPUT_W'(ats_prq_valid),
        OUTPUT_W'(s_axil_awready),
        OUTPUT_W'(s_axil_wready),
        OUTPUT_W'(s_axil_arready),
        OUTPUT_W'(s_axi_awready),
        OUTPUT_W'(s_axi_wready),
        OUTPUT_W'(s_axi_arready),
        OUTPUT_W'(m_mem_bready),
        OUTPUT_W'(m_mem_rready),
        OUTPUT_W'(m_up_bready),
        OUTPUT_W'(m_up_rready),
        OUTPUT_W'(ats_tcpl_ready),
        OUTPUT_W'(ats_inv_ready),
        OUTPUT_W'(ats_prgrsp_ready),
        irq_group,
        OUTPUT_W'(qacceptn),
        OUTPUT_W'(qdeny),
        OUTPUT_W'(qactive)
    };
  end

  // idle inputs, with every ready high so that an unknown valid meets a ready
  initial begin
    s_axil_awvalid = '0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = '0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_arvalid = '0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axi_awvalid = '0;
    s_axi_awid = '0;
    s_axi_awaddr = '0;
    s_axi_awlen = '0;
    s_axi_awsize = '0;
    s_axi_awburst = '0;
    s_axi_awuser = '0;
    s_axi_wvalid = '0;
    s_axi_wdata = '0;
    s_axi_wstrb = '0;
    s_axi_wlast = '0;
    s_axi_arvalid = '0;
    s_axi_arid = '0;
    s_axi_araddr = '0;
    s_axi_arlen = '0;
    s_axi_arsize = '0;
    s_axi_arburst = '0;
    s_axi_aruser = '0;
    m_mem_bvalid = '0;
    m_mem_bid = '0;
    m_mem_bresp = '0;
    m_mem_rvalid = '0;
    m_mem_rid = '0;
    m_mem_rdata = '0;
    m_mem_rresp = '0;
    m_mem_rlast = '0;
    m_up_bvalid = '0;
    m_up_bid = '0;
    m_up_bresp = '0;
    m_up_rvalid = '0;
    m_up_rid = '0;
    m_up_rdata = '0;
    m_up_rresp = '0;
    m_up_rlast = '0;
    ats_tcpl_valid = '0;
    ats_tcpl_id = '0;
    ats_tcpl_status = '0;
    ats_tcpl_ppn = '0;
    ats_tcpl_page_size = '0;
    ats_tcpl_read = '0;
    ats_tcpl_write = '0;
    ats_inv_valid = '0;
    ats_inv_itag = '0;
    ats_inv_pasid_valid = '0;
    ats_inv_pasid = '0;
    ats_inv_global = '0;
    ats_inv_vpn = '0;
    ats_inv_size_log2 = '0;
    ats_prgrsp_valid = '0;
    ats_prgrsp_prg_index = '0;
    ats_prgrsp_pasid = '0;
    ats_prgrsp_code = '0;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    s_axi_bready = 1'b1;
    s_axi_rready = 1'b1;
    m_mem_awready = 1'b1;
    m_mem_wready = 1'b1;
    m_mem_arready = 1'b1;
    m_up_awready = 1'b1;
    m_up_wready = 1'b1;
    m_up_arready = 1'b1;
    ats_treq_ready = 1'b1;
    ats_invcpl_ready = 1'b1;
    ats_prq_ready = 1'b1;
    qreqn = 1'b1;
  end

  function automatic string edge_name(int unsigned index);
    if (index < RESET_CYCLES) return $sformatf("R%0d", index);
    if (index < RESET_CYCLES + DEASSERT_EDGES) return $sformatf("D%0d", index - RESET_CYCLES);
    return $sformatf("cycle %0d after reset", index - (RESET_CYCLES + DEASSERT_EDGES) + 1);
  endfunction

  int unsigned unknown_cycles = 0;
  int unsigned wrong_cycles = 0;
  int unsigned checked_cycles = 0;

  initial begin
    string unknown;
    string wrong;
    int unsigned unknown_at_start;

    // the check means nothing unless the netlist starts from unknown values
    #(PERIOD / 4);
    unknown_at_start = 0;
    for (int unsigned i = 0; i < OUTPUTS; i++) if ($isunknown(observed[i])) unknown_at_start++;
    $display("before R0: %0d of %0d control outputs unknown", unknown_at_start, OUTPUTS);
    if (unknown_at_start == 0) $error("before R0: every control output is known, so the run did not start from unknown values");

    // sample each cycle at the falling edge, where rst_n also changes
    for (int unsigned index = 0; index <= LAST_CHECKED; index++) begin
      @(posedge clk);
      @(negedge clk);
      if (index == RESET_CYCLES - 1) rst_n = 1'b1;
      if (index < FIRST_CHECKED) continue;

      unknown = "";
      wrong = "";
      for (int unsigned i = 0; i < OUTPUTS; i++) begin
        if ($isunknown(observed[i])) unknown = {unknown, " ", NAMES[i], "=", $sformatf("%0b", observed[i])};
        else if (index < RESET_CYCLES + DEASSERT_EDGES - 1 && observed[i] != RESET_VALUES[i])
          wrong = {wrong, " ", NAMES[i], "=", $sformatf("%0b", observed[i])};
      end
      checked_cycles++;
      if (unknown != "") begin
        unknown_cycles++;
        $error("after %s: unknown:%s", edge_name(index), unknown);
      end
      if (wrong != "") begin
        wrong_cycles++;
        $error("after %s: off the reset value:%s", edge_name(index), wrong);
      end
    end

    $display("%0d cycles checked from %s, %0d with unknown outputs, %0d with outputs off their reset value",
             checked_cycles, edge_name(FIRST_CHECKED), unknown_cycles, wrong_cycles);
    if (unknown_at_start == 0 || unknown_cycles != 0 || wrong_cycles != 0) $fatal(1, "FAIL gate reset");
    $display("PASS gate reset");
    $finish;
  end
endmodule
