source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(PNR_RAM_STAGE)
set out [open $::env(REPORTS_DIR)/ram_paths_$stage.rpt w]

# LOAD
if {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
} elseif {$stage eq "grt"} {
  load_design 5_1_grt.odb 5_1_grt.sdc
  set_propagated_clock [all_clocks]
  estimate_parasitics -global_routing
} elseif {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # Before placement the reset and the high-fanout nets have no buffer trees,
  # so they are timed with the rules of the block timing script. Paths from
  # i_rst_n are not timed, and a net past 32 loads carries 32 of its average
  # loads, each at most one BUFx4 input.
  set_false_path -from [get_ports i_rst_n]
  set fanout_limit 32
  set buffer_load [get_property [lindex [get_lib_pins */BUFx4_ASAP7_75t_R/A] 0] capacitance]
  set scene [sta::cmd_scene]
  foreach net [get_nets -hierarchical *] {
    set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
    set fanout [llength $loads]
    if {$fanout > $fanout_limit} {
      set pin_load [sta::capacitance_sta_ui [$net pin_capacitance $scene max]]
      set load [expr {min($pin_load / $fanout, $buffer_load)}]
      set_load -subtract_pin_load [expr {$load * $fanout_limit}] $net
    }
  }
} else {
  error "PNR_RAM_STAGE must be synth, grt or final, not $stage"
}

# RAM INSTANCES
# Every tile is named below the wrapper instance u_macro, so the RAM is the
# part of the name before it.
set rams [dict create]
foreach tile [get_cells -hierarchical -filter "ref_name == fakeregfile_128x64"] {
  set name [get_full_name $tile]
  set cut [string first "u_macro" $name]
  if {$cut < 1} {
    error "tile $name is not below a u_macro wrapper"
  }
  dict lappend rams [string trimright [string range $name 0 [expr {$cut - 1}]] "./"] $tile
}
if {[dict size $rams] == 0} {
  error "no fakeregfile_128x64 tiles in the design"
}

proc worst {args} {
  set ends [find_timing_paths -path_delay max -scenes WC -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
  if {[llength $ends] == 0} {
    return [list - - -]
  }
  set path_end [lindex $ends 0]
  set arrival [get_property [lindex [get_property $path_end points] end] arrival]
  return [list [format %.1f $arrival] [format %.1f [get_property $path_end slack]] \
    [get_full_name [get_property $path_end endpoint]]]
}

proc tile_pins {tiles patterns} {
  set pins {}
  foreach tile $tiles {
    foreach pattern $patterns {
      lappend pins {*}[get_pins -quiet [get_full_name $tile]/$pattern]
    }
  }
  return $pins
}

# ARRIVALS
# Read data is timed to the flop or RAM pin that takes it, through the row mux.
# Address, enables and write data are timed to the macro pins.
puts $out [format "%-8s %-60s %5s %9s %9s %9s %9s %9s %9s" stage ram tiles \
  read_arr read_slk addr_arr addr_slk wdata_arr wdata_slk]
foreach ram [lsort [dict keys $rams]] {
  set tiles [dict get $rams $ram]
  lassign [worst -through [tile_pins $tiles {rdata_out*}]] read_arrival read_slack
  lassign [worst -to [tile_pins $tiles {raddr_in* waddr_in* ren_in wen_in}]] addr_arrival addr_slack
  lassign [worst -to [tile_pins $tiles {wdata_in* wmask_in*}]] data_arrival data_slack
  puts $out [format "%-8s %-60s %5d %9s %9s %9s %9s %9s %9s" $stage $ram [llength $tiles] \
    $read_arrival $read_slack $addr_arrival $addr_slack $data_arrival $data_slack]
}
close $out
