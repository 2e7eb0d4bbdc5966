lassign $argv mode top file_list sdc out_dir unit_parameters

set units {
  u_regs vgd_regs
  u_ring vgd_ring
  u_split vgd_split
  u_sgl vgd_sgl
  u_atc vgd_atc
  u_ats vgd_ats
  u_rcv vgd_rcv
  u_sub vgd_sub
  u_inb vgd_inb
  u_cpl vgd_cpl
  u_mem_port vgd_mem_port
  u_up_port vgd_up_port
  u_pwr vgd_pwr
}

set parameters {}

proc list_files {path} {
  global parameters
  set folder [file dirname [file normalize $path]]
  set channel [open $path]
  set text [read $channel]
  close $channel
  set files {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-F\s+(\S+)$} $line -> sublist]} {
      lappend files {*}[list_files [file join $folder $sublist]]
    } elseif {[regexp {^-G(\S+)$} $line -> assignment]} {
      lappend parameters $assignment
    } else {
      lappend files [file normalize [file join $folder $line]]
    }
  }
  return $files
}

proc write_text {path text} {
  set channel [open $path w]
  puts -nonewline $channel $text
  close $channel
}

proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# one line per path: start, end, slack and the cells between the registers
proc path_summary {report} {
  set lines {}
  set start ""
  set depth 0
  foreach line [split $report "\n"] {
    if {[regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
      set depth 0
    } elseif {[regexp {\S+/(\S+) -> \S+ \((\S+)\)} $line -> from_pin cell]} {
      if {![string match -nocase clk* $from_pin]} {
        incr depth
      }
    } elseif {[regexp {arrival at (\S+)} $line -> end]} {
    } elseif {[regexp {^\s*(-?[0-9.]+)\s+slack} $line -> slack]} {
      lappend lines [format "%-12s %6d  %s -> %s" $slack $depth $start $end]
    }
  }
  return [join $lines "\n"]
}

proc unit_cells {instance} {
  return [concat [get_cells -quiet "${instance}.*"] [get_cells -quiet "${instance}/*"]]
}

# libraries
foreach library [concat $env(SYNTH_LIBS) $env(SYNTH_MACRO_LIBS)] {
  read_liberty $library
}
set_dont_use $env(SYNTH_DONT_USE)
foreach lef $env(SYNTH_LEFS) {
  read_lef $lef
}
set_thread_count $env(SYNTH_THREADS)

# design
set design_files [list_files $file_list]
set parameter_options {}
foreach assignment $parameters {
  lappend parameter_options -parameter $assignment
}
if {"WRITE_PATH=1" in $parameters} {
  lappend units g_write_path.u_wrp vgd_wrp
}

# one unit as its own top: the file list's parameters belong to vgd_top, so the unit takes its own
if {$mode eq "unit"} {
  set parameter_options {}
  foreach assignment $unit_parameters {
    lappend parameter_options -parameter $assignment
  }
  set_design_rules -same_polarity
}

read_rtl -top $top {*}$parameter_options {*}$design_files
if {$mode eq "units"} {
  set_keep_hierarchy -in_place {*}[dict values $units]
}
if {$mode eq "unit"} {
  write_reference -findings $out_dir/ref.findings $out_dir/ref.v
}
read_sdc $sdc

if {$mode eq "unit"} {
  synthesize -stages $out_dir/stages
} else {
  synthesize
}

# netlist
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_worst_slack -max > $out_dir/worst_slack.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# figures by unit
if {$mode eq "unit"} {
  set units {}
}
# paths from the reset input are reported apart, because the static report leaves its tree unbuffered
set flops [get_cells -filter "!is_macro" [all_registers -cells -edge_triggered]]
set latches [all_registers -cells -level_sensitive]
set data_starts [concat [all_registers -clock_pins] [delete_from_list [all_inputs] [get_ports {clk rst_n}]]]
set reset_starts [get_ports rst_n]
set rows {}
lappend rows [format "%-12s %9s %12s %8s %10s %10s  %s" unit cells area flops wns reset_wns macros]
set unit_total 0
foreach {instance module} $units {
  # a flat netlist names only registers and macros by their unit
  set cells [unit_cells $instance]
  set area 0.0
  set kinds [dict create]
  foreach cell $cells {
    set area [expr {$area + [get_property $cell area]}]
    if {[get_property $cell is_macro]} {
      dict incr kinds [get_property $cell ref_name]
    }
  }
  set bits 0
  foreach cell $flops {
    set name [get_full_name $cell]
    if {[string match "${instance}.*" $name] || [string match "${instance}/*" $name]} {
      incr bits
    }
  }
  incr unit_total [llength $cells]

  report_checks -path_count 5 -from $data_starts -to $cells > $out_dir/paths_$module.txt
  set summary [path_summary [read_text $out_dir/paths_$module.txt]]
  write_text $out_dir/paths_$module.summary "$summary\n"
  set wns [lindex [split $summary "\n"] 0 0]
  if {$wns eq ""} {
    set wns none
  }
  report_checks -path_count 5 -from $reset_starts -to $cells > $out_dir/reset_paths_$module.txt
  set reset_summary [path_summary [read_text $out_dir/reset_paths_$module.txt]]
  write_text $out_dir/reset_paths_$module.summary "$reset_summary\n"
  set reset_wns [lindex [split $reset_summary "\n"] 0 0]
  if {$reset_wns eq ""} {
    set reset_wns none
  }

  set macro_text {}
  dict for {kind count} $kinds {
    lappend macro_text "$count $kind"
  }
  if {$mode eq "units"} {
    lappend rows [format "%-12s %9d %12.1f %8d %10s %10s  %s" $module [llength $cells] $area $bits $wns $reset_wns \
      [join $macro_text ", "]]
  } else {
    lappend rows [format "%-12s %9s %12s %8d %10s %10s  %s" $module - - $bits $wns $reset_wns [join $macro_text ", "]]
  }
}

set all_cells [get_cells *]
set area 0.0
set kinds [dict create]
foreach cell $all_cells {
  set area [expr {$area + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    dict incr kinds [get_property $cell ref_name]
  }
}
set summary [path_summary [read_text $out_dir/paths.txt]]
write_text $out_dir/paths.summary "$summary\n"
report_checks -path_count 5 -from $data_starts > $out_dir/data_paths.txt
set data_summary [path_summary [read_text $out_dir/data_paths.txt]]
write_text $out_dir/data_paths.summary "$data_summary\n"
report_checks -path_count 5 -from $reset_starts > $out_dir/reset_paths.txt
set reset_summary [path_summary [read_text $out_dir/reset_paths.txt]]
write_text $out_dir/reset_paths.summary "$reset_summary\n"
set macro_text {}
dict for {kind count} $kinds {
  lappend macro_text "$count $kind"
}
lappend rows [format "%-12s %9d %12.1f %8d %10s %10s  %s" $top [llength $all_cells] $area [llength $flops] \
  [lindex [split $data_summary "\n"] 0 0] [lindex [split $reset_summary "\n"] 0 0] [join $macro_text ", "]]
if {$mode eq "units"} {
  lappend rows "cells outside the units: [expr {[llength $all_cells] - $unit_total}]"
}
lappend rows "latches: [llength $latches]"
write_text $out_dir/units.txt "[join $rows "\n"]\n"
puts [join $rows "\n"]
