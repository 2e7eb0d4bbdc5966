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
  # value until the skew budget has passed, less the uncertainty both checks add.
  set input_hold 0
  set output_hold [expr {$input_hold + $unit_skew - $hold_uncertainty}]

  # per-port budgets, written by syn/port_budgets.py
  # direction, port and boundary in ps after the reference register's clock, by unit
  set port_budgets {
    vgd_pwr {
      output atc_flush 1406
      input unit_ats_inv_ready 1347
      input unit_ats_prgrsp_ready 1347
      input unit_ats_tcpl_ready 1344
      input unit_m_mem_bready 1351
      input unit_m_mem_rready 1351
      input unit_m_up_bready 1351
      input unit_m_up_rready 1351
      input unit_s_axi_arready 1351
      input unit_s_axi_awready 1351
      input unit_s_axi_wready 1351
      input unit_s_axil_arready 1351
      input unit_s_axil_awready 1351
      input unit_s_axil_wready 1351
    }
    vgd_regs {
      input admin_sqe_ready 1643
      output cfg_drive_enable 1230
      input contain_contained 950
      output s_axil_arready 1351
      output s_axil_awready 1351
      output s_axil_wready 1351
    }
    vgd_ring {
      input cfg_drive_enable 1230
      input contain_contained 950
      input mem_rd_ar_ready 1743
      output mem_rd_ar_valid 1043
    }
    vgd_split {
      input contain_contained 950
      output replay_ready 2006
      input replay_valid 1458
      output sq_reserve_data 1131
      input sq_reserve_ready 1929
      output sq_reserve_valid 1706
    }
    vgd_sgl {
      input mem_rd_ar_ready 1907
      output mem_rd_ar_valid 1178
      input up_rd_ar_ready 2070
      output up_rd_ar_valid 1152
    }
    vgd_atc {
      output ats_tcpl_ready 1344
      input flush 1406
      output inv_work_ready 1654
      input read_xlate_lookup 799
      output read_xlate_lookup_hit 1999
      output read_xlate_lookup_ppn 1792
      input utlb_lookup 728
      output utlb_lookup_hit 2050
      output utlb_lookup_ppn 1812
    }
    vgd_ats {
      output ats_inv_ready 1347
      output ats_prgrsp_ready 1347
      input inv_work_ready 1654
    }
    vgd_sub {
      input admin_sqe_data 1265
      output admin_sqe_ready 1795
      input admin_sqe_valid 1717
      output aperture_rdata_data 1281
      input aperture_rdata_ready 1709
      output aperture_rdata_valid 1292
      input cfg_drive_enable 1230
      input sq_reserve_data 1131
      output sq_reserve_ready 1929
      input sq_reserve_valid 1706
      input up_wr_aw_ready 1854
      output up_wr_aw_valid 1259
    }
    vgd_inb {
      input abort_mark_valid 1346
      input aperture_rdata_data 1281
      output aperture_rdata_ready 1709
      input aperture_rdata_valid 1292
      input cfg_drive_enable 1230
      input contain_contained 950
      output mem_wr_aw_valid 1335
      output read_mark_ready 1714
      output s_axi_arready 1351
      output s_axi_awready 1351
      output s_axi_wready 1351
      input up_wr_aw_ready 1697
      output up_wr_aw_valid 1254
      output utlb_lookup 728
      input utlb_lookup_hit 2050
      input utlb_lookup_ppn 1812
      input wrp_rdata_data 1305
      output wrp_rdata_ready 1709
      input wrp_rdata_valid 1285
    }
    vgd_cpl {
      input cfg_drive_enable 1230
      input mem_wr_aw_ready 2115
      output mem_wr_aw_valid 1140
      input replay_ready 2006
      output replay_valid 1458
      input up_wr_aw_ready 1991
      output up_wr_aw_valid 1125
    }
    vgd_rcv {
      output abort_mark_valid 1346
      output admin_sqe_data 1265
      input admin_sqe_ready 1795
      output admin_sqe_valid 1717
      input cfg_drive_enable 1230
      output contain_contained 950
      output mailbox_sqe_ready 1643
    }
    vgd_mem_port {
      output cpl_wr_aw_ready 2115
      input cpl_wr_aw_valid 1140
      input inb_wr_aw_valid 1335
      output m_mem_bready 1351
      output m_mem_rready 1351
      output ring_rd_ar_ready 1743
      input ring_rd_ar_valid 1043
      output sgl_rd_ar_ready 1907
      input sgl_rd_ar_valid 1178
      output wrp_rd_ar_ready 2005
      input wrp_rd_ar_valid 1304
    }
    vgd_up_port {
      output cpl_wr_aw_ready 1991
      input cpl_wr_aw_valid 1125
      output inb_wr_aw_ready 1697
      input inb_wr_aw_valid 1254
      output m_up_bready 1351
      output m_up_rready 1351
      output sgl_rd_ar_ready 2070
      input sgl_rd_ar_valid 1152
      output sub_wr_aw_ready 1854
      input sub_wr_aw_valid 1259
      output wrp_rd_ar_ready 1647
      input wrp_rd_ar_valid 1251
    }
    vgd_wrp {
      input mem_rd_ar_ready 2005
      output mem_rd_ar_valid 1304
      input read_mark_ready 1714
      output read_xlate_lookup 799
      input read_xlate_lookup_hit 1999
      input read_xlate_lookup_ppn 1792
      input up_rd_ar_ready 1647
      output up_rd_ar_valid 1251
      output wrp_rdata_data 1305
      input wrp_rdata_ready 1709
      output wrp_rdata_valid 1285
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
    foreach {direction port port_boundary} [dict get $port_budgets $unit] {
      set bits [get_ports -quiet $port]
      if {[llength $bits] == 0} {
        error "$design_name has no port $port for its budget"
      }
      if {$direction eq "input"} {
        set_input_delay -max $port_boundary {*}$port_timing $bits
      } else {
        set_output_delay -max [expr {$clock_period + $unit_skew - $port_boundary}] {*}$port_timing $bits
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
