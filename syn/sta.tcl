# INPUTS
set report_file $::env(SYN_STA_REPORT)

foreach lib $::env(SYN_WC_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

# A unit whose netlist is missing would link as an empty black box and drop
# every path through it, so each unit instance must hold cells.
set unit_modules {}
if {[info exists ::env(SYN_UNITS)]} {
  set unit_modules $::env(SYN_UNITS)
}
foreach module $unit_modules {
  set instances [get_cells -quiet -filter "ref_name == $module" *]
  if {[llength $instances] != 1} {
    error "expected one instance of $module in $::env(SYN_TOP), found [llength $instances]"
  }
  set name [get_full_name [lindex $instances 0]]
  if {![get_property [lindex $instances 0] is_hierarchical]} {
    error "$name ($module) has no netlist, it linked as a black box"
  }
}

# The reset net has no buffer tree before placement, so its one driver sees the
# pins of every control flop and its delay means nothing yet. Paths from i_rst_n
# are timed after placement instead.
set_false_path -from [get_ports i_rst_n]

# HIGH-FANOUT NETS
# Synthesis leaves nets that drive many pins (RAM addresses, write data, mux
# selects, enables) unbuffered, and their unbuffered delay is tens of
# nanoseconds. Placement builds a buffer tree for each net above 32 loads, so
# the driver keeps at most 32 pins, and a load heavier than a buffer input
# (such as a 5 fF macro pin) sits behind a buffer. Every such net is therefore
# timed with 32 of its average loads, each taken as at most one BUFx4 input. A
# net just above the limit with ordinary loads is then timed like the same net
# at the limit and never better, whatever the strength of its driver. The
# buffer stages below the first are not included, so the report prints the
# largest fanout on each path.
set fanout_limit 32
set buffer_load [get_property [lindex [get_lib_pins */BUFx4_ASAP7_75t_R/A] 0] capacitance]
set scene [sta::cmd_scene]
set_max_fanout $fanout_limit [current_design]
sta::redirect_string_begin
report_check_types -max_fanout -violators
set violators [sta::redirect_string_end]
set fanout_nets 0
set fanout_missed 0
set driver_fanout [dict create]

# A net one load over the limit prints no slack, so the line is matched on the
# fanout and every violator line must be read.
foreach line [split $violators "\n"] {
  if {![regexp {VIOLATED} $line]} {
    continue
  }
  if {![regexp {^(\S+)\s+[0-9]+\s+([0-9]+)\s} $line -> name fanout]} {
    error "cannot read the fanout violator line: $line"
  }
  set pins [get_pins -quiet $name]
  if {[llength $pins] != 0} {
    set nets [get_nets -quiet -of_objects $pins]
  } else {
    set nets [get_nets -quiet $name]
  }
  if {[llength $nets] == 1 && $fanout > $fanout_limit} {
    set net [lindex $nets 0]
    dict set driver_fanout $name $fanout
    set pin_load [sta::capacitance_sta_ui [$net pin_capacitance $scene max]]
    set load [expr {min($pin_load / $fanout, $buffer_load)}]
    set_load -subtract_pin_load [expr {$load * $fanout_limit}] $net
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
proc path_shape {path_end} {
  global driver_fanout
  set cells 0
  set max_fanout 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] == "output" && ![$pin is_top_level_port]} {
      incr cells
      set name [get_full_name $pin]
      if {[dict exists $driver_fanout $name]} {
        set fanout [dict get $driver_fanout $name]
      } else {
        set net [get_nets -of_objects $pin]
        set fanout 0
        if {[llength $net] != 0} {
          set fanout [llength [get_pins -of_objects $net -filter "direction == input"]]
        }
      }
      if {$fanout > $max_fanout} {
        set max_fanout $fanout
      }
    }
  }
  return [list $cells $max_fanout]
}

puts $out "== PATHS"
puts $out [format "%-12s %10s %6s %7s  %s -> %s" group slack cells fanout startpoint endpoint]
foreach group [concat $units outputs] {
  set ends [find_timing_paths -path_delay max -path_group $group \
    -group_path_count 20 -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $ends {
    lassign [path_shape $path_end] cells max_fanout
    puts $out [format "%-12s %10.1f %6d %7d  %s -> %s" $group \
      [get_property $path_end slack] $cells $max_fanout \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}

# PATHS BETWEEN UNITS
# Every path that leaves a top-level instance passes one of its output pins,
# so the worst endpoints through those pins are the paths between units.
puts $out "== CROSSING"
puts $out [format "%-16s %-16s %10s %6s %7s  %s -> %s" from to slack cells fanout startpoint endpoint]
set instances {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend instances [get_full_name $cell]
  }
}
foreach instance [lsort $instances] {
  set boundary [get_pins -quiet -filter "direction == output" $instance/*]
  if {[llength $boundary] == 0} {
    continue
  }
  set ends [find_timing_paths -path_delay max -through $boundary \
    -group_path_count 20 -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $ends {
    lassign [path_shape $path_end] cells max_fanout
    set endpoint [get_property $path_end endpoint]
    set to [unit_of [get_full_name $endpoint]]
    if {[$endpoint is_top_level_port]} {
      set to outputs
    }
    puts $out [format "%-16s %-16s %10.1f %6d %7d  %s -> %s" $instance $to \
      [get_property $path_end slack] $cells $max_fanout \
      [get_full_name [get_property $path_end startpoint]] [get_full_name $endpoint]]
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
