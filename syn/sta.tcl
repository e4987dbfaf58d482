# INPUTS
set flow_results $::env(SYN_RESULTS)
set report_file $::env(SYN_STA_REPORT)

foreach lib $::env(SYN_WC_LIBS) {
  read_liberty $lib
}
read_verilog $flow_results/1_2_yosys.v
link_design qlb_top
read_sdc $flow_results/1_synth.sdc

# The reset net has no buffer tree before placement, so its one driver sees the
# pins of every control flop and its delay means nothing yet. Paths from i_rst_n
# are timed after placement instead.
set_false_path -from [get_ports i_rst_n]

# PATH GROUPS
# One group for each top-level unit, by the unit that holds the endpoint, so a
# failing group names the unit to pipeline.
proc unit_of {name} {
  set parts [split $name {/.}]
  if {[llength $parts] < 2} {
    return top
  }
  return [lindex $parts 0]
}

set unit_cells [dict create]
set seen [dict create]
foreach cell [concat [all_registers -cells] [get_cells -hierarchical -filter "ref_name =~ fake*"]] {
  set name [get_full_name $cell]
  if {![dict exists $seen $name]} {
    dict set seen $name 1
    dict lappend unit_cells [unit_of $name] $cell
  }
}
set units [lsort [dict keys $unit_cells]]
foreach unit $units {
  group_path -name $unit -to [dict get $unit_cells $unit]
}
group_path -name outputs -to [all_outputs]

# SUMMARY
set out [open $report_file w]
puts $out "== SUMMARY"
sta::redirect_string_begin
report_worst_slack -max -digits 1
report_wns -max -digits 1
report_tns -max -digits 1
set totals [sta::redirect_string_end]
foreach key {worst wns tns} {
  if {![regexp "$key slack\[^-0-9\]*(-?\[0-9.\]+)" $totals -> value]
      && ![regexp "$key\[^-0-9\]*(-?\[0-9.\]+)" $totals -> value]} {
    error "cannot read $key from: $totals"
  }
  puts $out "$key $value"
}

puts $out "== GROUPS"
puts $out [format "%-20s %10s %12s %8s" group worst tns failing]
foreach group [concat $units outputs] {
  set ends [find_timing_paths -path_delay max -path_group $group \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  set tns 0.0
  foreach path_end $ends {
    set tns [expr {$tns + [get_property $path_end slack]}]
  }
  set worst [find_timing_paths -path_delay max -path_group $group -group_path_count 1]
  if {[llength $worst] == 0} {
    continue
  }
  puts $out [format "%-20s %10.1f %12.1f %8d" $group \
    [get_property [lindex $worst 0] slack] $tns [llength $ends]]
}

# WORST PATHS
# The 20 worst endpoints of each group, with the cells on the path and its
# largest fanout to tell long logic from an unbuffered net.
puts $out "== PATHS"
puts $out [format "%-12s %10s %6s %7s  %s -> %s" group slack cells fanout startpoint endpoint]
foreach group [concat $units outputs] {
  set ends [find_timing_paths -path_delay max -path_group $group \
    -group_path_count 20 -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $ends {
    set points [get_property $path_end points]
    set cells 0
    set max_fanout 0
    foreach point $points {
      set pin [get_property $point pin]
      if {[get_property $pin direction] == "output" && ![$pin is_top_level_port]} {
        incr cells
        set net [get_nets -of_objects $pin]
        if {[llength $net] != 0} {
          set fanout [llength [get_pins -of_objects $net -filter "direction == input"]]
          if {$fanout > $max_fanout} {
            set max_fanout $fanout
          }
        }
      }
    }
    puts $out [format "%-12s %10.1f %6d %7d  %s -> %s" $group \
      [get_property $path_end slack] $cells $max_fanout \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}
puts $out "== END"
close $out

# DETAIL
# The worst path of each group in full, for the designers.
report_checks -path_delay max -group_path_count 1 -fields {fanout capacitance slew} \
  -digits 1 >> $report_file
