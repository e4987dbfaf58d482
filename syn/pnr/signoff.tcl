set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# TIMING PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [worst_slack -corner $corner $min_max]
    set tns [total_negative_slack -corner $corner $min_max]
    puts $out [format "timing %s %s worst %.1f tns %.1f" $corner $check $worst $tns]
  }
}

# TIMING AT THE PORTS
# Worst slack of paths that start at an input port or end at an output port,
# which are the unit boundaries of a unit run. A side with no timed path is
# written as "none", which the report refuses.
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slacks {}
    foreach {side ports} [list from $inputs to [all_outputs]] {
      set paths [find_timing_paths -$side $ports -path_delay $min_max -corner $corner \
                   -group_path_count 1 -sort_by_slack]
      if {[llength $paths] == 0} {
        lappend slacks none
      } else {
        lappend slacks [format "%.1f" [get_property [lindex $paths 0] slack]]
      }
    }
    puts $out [format "ports %s %s inputs %s outputs %s" $corner $check {*}$slacks]
  }
}

# CELLS AND AREA
# Fillers, tap cells and other physical-only masters are left out of the cell
# count and the utilization.
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW}} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "cell_area %.1f" $cell_area]
puts $out [format "macro_area %.1f" $macro_area]
puts $out [format "core_area %.1f" $core_area]
puts $out [format "die_area %.1f" $die_area]
puts $out [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ROUTED NETS
# A signal net with fewer than two pins needs no wire.
set nets 0
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  } else {
    lappend unrouted [$net getName]
  }
}
puts $out "nets $nets"
puts $out "routed_nets $routed"
foreach name [lrange $unrouted 0 19] {
  puts $out "unrouted $name"
}
close $out
