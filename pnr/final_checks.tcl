# figures of the finished layout, one section per check, for pnr/report.py
# the flow runs hooks inside a proc, so the report name is global
if {![info exists ::checks_stage]} {
  set ::checks_stage 6
}
set ::checks_file $::env(REPORTS_DIR)/${::checks_stage}_checks.rpt
close [open $::checks_file w]

proc checks_section {name script} {
  set channel [open $::checks_file a]
  puts $channel "== $name"
  close $channel
  sta::redirect_file_append_begin $::checks_file
  uplevel 1 $script
  sta::redirect_file_end
}

checks_section "design area" {
  report_design_area
}

checks_section "cell usage" {
  report_cell_usage
}

foreach corner $::env(CORNERS) {
  checks_section "setup $corner" {
    report_checks -path_delay max -corner $corner -format end -group_path_count 1
  }
  checks_section "hold $corner" {
    report_checks -path_delay min -corner $corner -format end -group_path_count 1
  }
}

# a net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
# a net with wires can still be open, which only the router's own check finds
set routed [design_is_routed]
set channel [open $::checks_file a]
puts $channel "== routing"
puts $channel "unrouted nets $unrouted"
puts $channel "design routed $routed"
close $channel
