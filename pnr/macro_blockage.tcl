# the register-file macros carry M4 power straps that end 0.048 um inside their edge, and a
# signal wire routed along that edge breaks the end-of-line spacing to them, so M4 is blocked
# in a strip along each macro edge that has no signal pins
set block [ord::get_db_block]
set m4 [[ord::get_db_tech] findLayer M4]
set strip [ord::microns_to_dbu 0.2]
set blocked 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left [$box xMin]
  set right [$box xMax]
  set pin_x 0
  set pins 0
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ni {POWER GROUND}} {
      set pin_box [$iterm getBBox]
      incr pin_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
      incr pins
    }
  }
  set sides {left right}
  if {$pins > 0} {
    set pin_x [expr {$pin_x / $pins}]
    if {$pin_x - $left < $right - $pin_x} {
      set sides {right}
    } else {
      set sides {left}
    }
  }
  foreach side $sides {
    if {$side eq "right"} {
      odb::dbObstruction_create $block $m4 [expr {$right - $strip / 2}] [$box yMin] [expr {$right + $strip}] [$box yMax]
    } else {
      odb::dbObstruction_create $block $m4 [expr {$left - $strip}] [$box yMin] [expr {$left + $strip / 2}] [$box yMax]
    }
    incr blocked
  }
}
puts "macro edge blockages on M4: $blocked"
