# Figures of the routed unit, one "key value" line each, for the layout summary.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/unit_figures.txt w]

# CELLS AND MACROS
# Fill, decap and tap cells are physical only and are not counted.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[regexp {^(FILLER|DECAP|TAPCELL)} $name]} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master getType] eq "BLOCK"} {
    incr macros
  } else {
    incr cells
  }
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "area_um2 [format %.1f $area]"

# SLACK AT EACH CORNER
foreach corner $::env(CORNERS) {
  puts $out "setup_slack_ps_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $out "hold_slack_ps_$corner [format %.1f [worst_slack -min -corner $corner]]"
}

# ROUTED NETS
# A signal net with two or more pins and no wire is open.
set nets 0
set open 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr open
  }
}
puts $out "signal_nets $nets"
puts $out "open_nets $open"
close $out
