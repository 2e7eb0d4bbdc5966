# units: picoseconds, femtofarads
set clock_period 3000
set input_max 900
set input_min 50
set output_max 900
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# the layout flow names its top in DESIGN_NAME; synthesis answers current_design with an object
if {[info exists ::env(DESIGN_NAME)]} {
  set design_name $::env(DESIGN_NAME)
} else {
  set design_name [get_name [current_design]]
}

# every input but the clock, the reset included
set timed_inputs [delete_from_list [all_inputs] [get_ports clk]]

if {![string match *_unit $design_name]} {
  set_input_delay -max $input_max -clock clk $timed_inputs
  set_input_delay -min $input_min -clock clk $timed_inputs
  set_output_delay -max $output_max -clock clk [all_outputs]
  set_output_delay -min $output_min -clock clk [all_outputs]
} else {
  # A unit laid out alone (top vgd_*_unit) meets its neighbours at boundary times counted from
  # the clock at its own reset register, so that the budgets follow the unit's clock tree at
  # every corner. A connection's boundary is the input delay of the unit that reads it, and the
  # period plus the skew budget less the output delay of the unit that drives it.
  set boundary 1530

  # clock skew allowed between the reset registers of two units in the block, the spread of
  # the register clocks measured over two unit trees (61 ps at WC, 57 ps at BC)
  set unit_skew 60

  # jitter and variation that the corners leave out; hold sees no jitter, and its figure
  # covers variation only
  set setup_uncertainty 50
  set hold_uncertainty 10
  set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
  set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

  # An input may change from its unit's reference clock on, so every output must hold its
  # value until the skew budget has passed. The output's own check adds the hold uncertainty.
  set input_hold 0
  set output_hold [expr {$input_hold + $unit_skew - $hold_uncertainty}]

  # per-port budgets, written by syn/port_budgets.py
  # direction, port, boundary and earliest input change in ps after the reference register's
  # clock, by unit
  set port_budgets {
    vgd_pwr {
      output ats_inv_ready 1750 -100
      input ats_inv_valid 700 0
      output ats_prgrsp_ready 1750 -100
      input ats_prgrsp_valid 700 0
      output ats_tcpl_ready 1750 -100
      input ats_tcpl_valid 700 0
      output m_mem_bready 1750 -100
      output m_mem_rready 1750 -100
      output m_up_bready 1750 -100
      output m_up_rready 1750 -100
      output qacceptn 1750 -100
      output qactive 1750 -100
      output qdeny 1750 -100
      input qreqn 700 0
      output s_axi_arready 1750 -100
      input s_axi_arvalid 700 0
      output s_axi_awready 1750 -100
      input s_axi_awvalid 700 0
      output s_axi_wready 1750 -100
      input s_axi_wvalid 700 0
      output s_axil_arready 1750 -100
      input s_axil_arvalid 700 0
      output s_axil_awready 1750 -100
      input s_axil_awvalid 700 0
      output s_axil_wready 1750 -100
      input s_axil_wvalid 700 0
      input unit_ats_inv_ready 1517 0
      input unit_ats_prgrsp_ready 1517 0
      input unit_ats_tcpl_ready 1517 0
      input unit_m_mem_bready 1521 0
      input unit_m_mem_rready 1521 0
      input unit_m_up_bready 1521 0
      input unit_m_up_rready 1521 0
      input unit_s_axi_arready 1521 0
      input unit_s_axi_awready 1521 0
      input unit_s_axi_wready 1521 0
      input unit_s_axil_arready 1521 0
      input unit_s_axil_awready 1521 0
      input unit_s_axil_wready 1521 0
    }
    vgd_regs {
      input admin_sqe_ready 1607 0
      output cfg_drive_enable 1134 50
      input contain_contained 920 50
      output irq_group 1750 -100
      input s_axil_araddr 700 0
      input s_axil_arprot 700 0
      output s_axil_arready 1521 0
      input s_axil_arvalid 700 0
      input s_axil_awaddr 700 0
      input s_axil_awprot 700 0
      output s_axil_awready 1521 0
      input s_axil_awvalid 700 0
      input s_axil_bready 700 0
      output s_axil_bresp 1750 -100
      output s_axil_bvalid 1750 -100
      output s_axil_rdata 1750 -100
      input s_axil_rready 700 0
      output s_axil_rresp 1750 -100
      output s_axil_rvalid 1750 -100
      input s_axil_wdata 700 0
      output s_axil_wready 1521 0
      input s_axil_wstrb 700 0
      input s_axil_wvalid 700 0
    }
    vgd_ring {
      input cfg_drive_enable 1134 50
      input contain_contained 920 50
      input mem_rd_ar_ready 1833 0
      output mem_rd_ar_valid 1141 50
    }
    vgd_split {
      input contain_contained 920 50
      input page_req_ready 1726 0
      output page_req_valid 1314 50
      output replay_ready 2079 0
      input replay_valid 1530 50
      output sq_reserve_data 1315 50
      input sq_reserve_ready 1797 0
      output sq_reserve_valid 1591 0
    }
    vgd_sgl {
      input mem_rd_ar_ready 1939 0
      output mem_rd_ar_valid 1168 50
      input up_rd_ar_ready 1831 0
      output up_rd_ar_valid 1232 50
    }
    vgd_atc {
      input ats_tcpl 700 0
      output ats_tcpl_ready 1517 0
      input ats_tcpl_valid 700 0
      output ats_treq 1750 -100
      input ats_treq_ready 700 0
      output ats_treq_valid 1750 -100
      input read_xlate_lookup 715 50
      output read_xlate_lookup_hit 2098 0
      output read_xlate_lookup_ppn 1777 0
      input utlb_lookup 689 50
      output utlb_lookup_hit 2092 0
      output utlb_lookup_ppn 1809 0
    }
    vgd_ats {
      input ats_inv 700 0
      output ats_inv_ready 1517 0
      input ats_inv_valid 700 0
      output ats_invcpl_itags 1750 -100
      input ats_invcpl_ready 700 0
      output ats_invcpl_valid 1750 -100
      input ats_prgrsp 700 0
      output ats_prgrsp_ready 1517 0
      input ats_prgrsp_valid 700 0
      output ats_prq 1750 -100
      input ats_prq_ready 700 0
      output ats_prq_valid 1750 -100
      output page_req_ready 1726 0
      input page_req_valid 1314 50
      output record_page_req_ready 1657 0
      input record_page_req_valid 1423 50
    }
    vgd_sub {
      input admin_sqe_data 1315 50
      output admin_sqe_ready 1745 0
      input admin_sqe_valid 1797 0
      input cfg_drive_enable 1134 50
      input sq_reserve_data 1315 50
      output sq_reserve_ready 1797 0
      input sq_reserve_valid 1591 0
      input up_wr_aw_ready 1802 0
      output up_wr_aw_valid 1302 50
    }
    vgd_inb {
      input abort_mark_valid 1424 50
      input cfg_drive_enable 1134 50
      input contain_contained 920 50
      input mem_wr_aw_ready 1632 0
      output mem_wr_aw_valid 1403 50
      output read_mark_ready 1636 0
      input s_axi_araddr 700 0
      input s_axi_arburst 700 0
      input s_axi_arid 700 0
      input s_axi_arlen 700 0
      output s_axi_arready 1521 0
      input s_axi_arsize 700 0
      input s_axi_aruser 700 0
      input s_axi_arvalid 700 0
      input s_axi_awaddr 700 0
      input s_axi_awburst 700 0
      input s_axi_awid 700 0
      input s_axi_awlen 700 0
      output s_axi_awready 1521 0
      input s_axi_awsize 700 0
      input s_axi_awuser 700 0
      input s_axi_awvalid 700 0
      output s_axi_bid 1750 -100
      input s_axi_bready 700 0
      output s_axi_bresp 1750 -100
      output s_axi_bvalid 1750 -100
      output s_axi_rdata 1750 -100
      output s_axi_rid 1750 -100
      output s_axi_rlast 1750 -100
      input s_axi_rready 700 0
      output s_axi_rresp 1750 -100
      output s_axi_rvalid 1750 -100
      input s_axi_wdata 700 0
      input s_axi_wlast 700 0
      output s_axi_wready 1521 0
      input s_axi_wstrb 700 0
      input s_axi_wvalid 700 0
      input up_wr_aw_ready 1715 0
      output up_wr_aw_valid 1180 50
      output utlb_lookup 689 50
      input utlb_lookup_hit 2092 0
      input utlb_lookup_ppn 1809 0
    }
    vgd_cpl {
      input cfg_drive_enable 1134 50
      input mem_wr_aw_ready 1828 0
      output mem_wr_aw_valid 1257 50
      input record_page_req_ready 1657 0
      output record_page_req_valid 1423 50
      input replay_ready 2079 0
      output replay_valid 1530 50
      input up_wr_aw_ready 2094 0
      output up_wr_aw_valid 1087 50
    }
    vgd_rcv {
      output abort_mark_valid 1424 50
      output admin_sqe_data 1315 50
      input admin_sqe_ready 1745 0
      output admin_sqe_valid 1797 0
      input cfg_drive_enable 1134 50
      output contain_contained 920 50
      output mailbox_sqe_ready 1607 0
    }
    vgd_mem_port {
      output cpl_wr_aw_ready 1828 0
      input cpl_wr_aw_valid 1257 50
      output inb_wr_aw_ready 1632 0
      input inb_wr_aw_valid 1403 50
      output m_mem_araddr 1750 -100
      output m_mem_arburst 1750 -100
      output m_mem_arid 1750 -100
      output m_mem_arlen 1750 -100
      input m_mem_arready 700 0
      output m_mem_arsize 1750 -100
      output m_mem_arvalid 1750 -100
      output m_mem_awaddr 1750 -100
      output m_mem_awburst 1750 -100
      output m_mem_awid 1750 -100
      output m_mem_awlen 1750 -100
      input m_mem_awready 700 0
      output m_mem_awsize 1750 -100
      output m_mem_awvalid 1750 -100
      input m_mem_bid 700 0
      output m_mem_bready 1521 0
      input m_mem_bresp 700 0
      input m_mem_bvalid 700 0
      input m_mem_rdata 700 0
      input m_mem_rid 700 0
      input m_mem_rlast 700 0
      output m_mem_rready 1521 0
      input m_mem_rresp 700 0
      input m_mem_rvalid 700 0
      output m_mem_wdata 1750 -100
      output m_mem_wlast 1750 -100
      input m_mem_wready 700 0
      output m_mem_wstrb 1750 -100
      output m_mem_wvalid 1750 -100
      output ring_rd_ar_ready 1833 0
      input ring_rd_ar_valid 1141 50
      output sgl_rd_ar_ready 1939 0
      input sgl_rd_ar_valid 1168 50
      output wrp_rd_ar_ready 1822 0
      input wrp_rd_ar_valid 1277 50
    }
    vgd_up_port {
      output cpl_wr_aw_ready 2094 0
      input cpl_wr_aw_valid 1087 50
      output inb_wr_aw_ready 1715 0
      input inb_wr_aw_valid 1180 50
      output m_up_araddr 1750 -100
      output m_up_arburst 1750 -100
      output m_up_arid 1750 -100
      output m_up_arlen 1750 -100
      input m_up_arready 700 0
      output m_up_arsize 1750 -100
      output m_up_aruser 1750 -100
      output m_up_arvalid 1750 -100
      output m_up_awaddr 1750 -100
      output m_up_awburst 1750 -100
      output m_up_awid 1750 -100
      output m_up_awlen 1750 -100
      input m_up_awready 700 0
      output m_up_awsize 1750 -100
      output m_up_awuser 1750 -100
      output m_up_awvalid 1750 -100
      input m_up_bid 700 0
      output m_up_bready 1521 0
      input m_up_bresp 700 0
      input m_up_bvalid 700 0
      input m_up_rdata 700 0
      input m_up_rid 700 0
      input m_up_rlast 700 0
      output m_up_rready 1521 0
      input m_up_rresp 700 0
      input m_up_rvalid 700 0
      output m_up_wdata 1750 -100
      output m_up_wlast 1750 -100
      input m_up_wready 700 0
      output m_up_wstrb 1750 -100
      output m_up_wvalid 1750 -100
      output sgl_rd_ar_ready 1831 0
      input sgl_rd_ar_valid 1232 50
      output sub_wr_aw_ready 1802 0
      input sub_wr_aw_valid 1302 50
      output wrp_rd_ar_ready 1669 0
      input wrp_rd_ar_valid 1388 50
    }
    vgd_wrp {
      input mem_rd_ar_ready 1822 0
      output mem_rd_ar_valid 1277 50
      input read_mark_ready 1636 0
      output read_xlate_lookup 715 50
      input read_xlate_lookup_hit 2098 0
      input read_xlate_lookup_ppn 1777 0
      input up_rd_ar_ready 1669 0
      output up_rd_ar_valid 1388 50
    }
  }
  # end of per-port budgets

  set reference [get_pins -quiet {u_unit.u_reset.rst_out_n$_DFF_P_/CLK}]
  if {[llength $reference] != 1} {
    error "no reset register u_unit.u_reset in $design_name to count the port delays from"
  }
  set port_timing [list -clock clk -reference_pin $reference]

  set_input_delay -max $boundary {*}$port_timing $timed_inputs
  set_input_delay -min $input_hold {*}$port_timing $timed_inputs
  set_output_delay -max [expr {$clock_period + $unit_skew - $boundary}] {*}$port_timing [all_outputs]
  set_output_delay -min [expr {-$output_hold}] {*}$port_timing [all_outputs]

  set unit [string range $design_name 0 end-5]
  if {[dict exists $port_budgets $unit]} {
    foreach {direction port port_boundary port_hold} [dict get $port_budgets $unit] {
      set bits [get_ports -quiet $port]
      if {[llength $bits] == 0} {
        error "$design_name has no port $port for its budget"
      }
      if {$direction eq "input"} {
        set_input_delay -max $port_boundary {*}$port_timing $bits
        set_input_delay -min $port_hold {*}$port_timing $bits
      } else {
        set_output_delay -max [expr {$clock_period + $unit_skew - $port_boundary}] {*}$port_timing $bits
        set_output_delay -min [expr {-($port_hold + $unit_skew - $hold_uncertainty)}] {*}$port_timing $bits
      }
    }
  }

  # a neighbour's output buffer drives each input, and each output drives a neighbour's pin
  # across about 20 um of wire between the units (0.17 fF/um on the platform's layers)
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $timed_inputs
  set_load 4 [all_outputs]
}

# The reset port drives only the first reset register and is unbuffered until placement, so
# its path is cut here. The layout flow lifts the exception from the clock tree on and times it
# with the delays above.
set_false_path -from [get_ports rst_n]
