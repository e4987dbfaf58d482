# INPUTS
set flow_results $::env(SYN_RESULTS)
set report_file $::env(SYN_STA_REPORT)

foreach lib $::env(SYN_WC_LIBS) {
  read_liberty $lib
}
read_verilog $flow_results/1_2_yosys.v
link_design $::env(SYN_TOP)
read_sdc $flow_results/1_synth.sdc

# The reset net has no buffer tree before placement, so its one driver sees the
# pins of every control flop and its delay means nothing yet. Paths from i_rst_n
# are timed after placement instead.
set_false_path -from [get_ports i_rst_n]

# HIGH-FANOUT NETS
# Synthesis leaves nets that drive many pins (RAM addresses, write data, mux
# selects, enables) unbuffered, and their unbuffered delay is tens of
# nanoseconds. Every net above 32 loads is given the load of four BUFx4 inputs
# instead, the first stage of the tree that placement builds. The delay of the
# rest of the tree is not included.
set fanout_limit 32
set tree_load [expr {4 * [get_property [lindex [get_lib_pins */BUFx4_ASAP7_75t_R/A] 0] capacitance]}]
set_max_fanout $fanout_limit [current_design]
sta::redirect_string_begin
report_check_types -max_fanout -violators
set violators [sta::redirect_string_end]
set fanout_nets 0
set fanout_missed 0
foreach line [split $violators "\n"] {
  if {![regexp {^(\S+)\s+[0-9]+\s+[0-9]+\s+-?[0-9]} $line -> name]} {
    continue
  }
  set pins [get_pins -quiet $name]
  if {[llength $pins] != 0} {
    set nets [get_nets -quiet -of_objects $pins]
  } else {
    set nets [get_nets -quiet $name]
  }
  if {[llength $nets] != 0} {
    set_load -subtract_pin_load $tree_load $nets
    incr fanout_nets
  } else {
    incr fanout_missed
  }
}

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
puts $out "fanout_nets $fanout_nets"
puts $out "fanout_missed $fanout_missed"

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

# REGISTERED INPUTS
# Every bit of the event port must end at flops of the port's own unit, so an
# endpoint in another unit or an output port means a missing input register.
puts $out "== PORTS"
puts $out [format "%-24s %10s %6s %9s %7s %7s" port slack cells endpoints outputs outside]
set port_pattern i_ev_*
if {[info exists ::env(SYN_REG_INPUTS)]} {
  set port_pattern $::env(SYN_REG_INPUTS)
}
set port_unit u_ingress
if {[info exists ::env(SYN_PORT_UNIT)]} {
  set port_unit $::env(SYN_PORT_UNIT)
}
if {[get_cells -quiet $port_unit] == ""} {
  set port_unit ""
}
set port_names {}
foreach port [get_ports -quiet $port_pattern] {
  if {[get_property $port direction] == "input"} {
    lappend port_names [get_full_name $port]
  }
}
foreach port [lsort -dictionary $port_names] {
  set ends [find_timing_paths -path_delay max -from [get_ports $port] \
    -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
  set max_cells 0
  set to_outputs 0
  set outside 0
  foreach path_end $ends {
    set cells 0
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      if {[get_property $pin direction] == "output" && ![$pin is_top_level_port]} {
        incr cells
      }
    }
    if {$cells > $max_cells} {
      set max_cells $cells
    }
    set endpoint [get_property $path_end endpoint]
    if {[$endpoint is_top_level_port]} {
      incr to_outputs
    } elseif {$port_unit != "" && [string first "$port_unit/" [get_full_name $endpoint]] != 0} {
      incr outside
    }
  }
  set slack inf
  if {[llength $ends] != 0} {
    set slack [format %.1f [get_property [lindex $ends 0] slack]]
  }
  puts $out [format "%-24s %10s %6d %9d %7d %7d" $port $slack $max_cells [llength $ends] \
    $to_outputs $outside]
}

puts $out "== END"
close $out

# DETAIL
# The worst path of each group in full, for the designers.
report_checks -path_delay max -group_path_count 1 -fields {fanout capacitance slew} \
  -digits 1 >> $report_file
