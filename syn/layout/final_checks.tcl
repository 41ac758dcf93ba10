# Writes the figures that the checks after layout read: size, the worst setup
# and hold slack of each corner, and the signal nets without a routed wire.

set report_file $::env(REPORTS_DIR)/6_checks.rpt
set channel [open $report_file w]
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]

proc box_area {box micron} {
  return [expr {double([$box dx]) * [$box dy] / $micron / $micron}]
}

# Size
set cells 0
set registers 0
set macros 0
set macro_area 0.0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
    if {[$master isSequential]} {
      incr registers
    }
  }
}
set die_area [box_area [$block getDieArea] $micron]
set core_area [box_area [$block getCoreArea] $micron]
puts $channel [format "cells %d" $cells]
puts $channel [format "registers %d" $registers]
puts $channel [format "macros %d" $macros]
puts $channel [format "macro_area_um2 %.1f" $macro_area]
puts $channel [format "cell_area_um2 %.1f" $cell_area]
puts $channel [format "core_area_um2 %.1f" $core_area]
puts $channel [format "die_area_um2 %.1f" $die_area]
puts $channel [format "utilization_percent %.1f" \
  [expr {100.0 * ($macro_area + $cell_area) / $core_area}]]

# Slack of each corner, and the hold slack between registers alone, which
# leaves out the ports
proc register_hold_slack {corner} {
  set paths [find_timing_paths -path_delay min -corner $corner \
    -from [all_registers] -to [all_registers] -group_path_count 1]
  if {[llength $paths] == 0} {
    return 0.0
  }
  return [get_property [lindex $paths 0] slack]
}

foreach corner $::env(CORNERS) {
  puts $channel [format "setup_slack %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold_slack %s %.2f" $corner [worst_slack -min -corner $corner]]
  puts $channel [format "register_hold_slack %s %.2f" $corner [register_hold_slack $corner]]
}

# A net of two or more pins needs a wire. Power nets are drawn by the grid.
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $channel "unrouted_net [$net getName]"
    }
  } else {
    incr routed
  }
}
puts $channel "routed_nets $routed"
puts $channel "unrouted_nets $unrouted"
close $channel
puts "checks after layout written to $report_file"
