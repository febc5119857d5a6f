source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Before placement the reset is one unbuffered net with a load on every
# control flop, so its paths are left to the placed design.
set_false_path -from [get_ports i_rst_n]

set report [open $::env(REPORTS_DIR)/knp_synth_timing.rpt w]

# totals
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set flops 0
set macros 0
set macro_bits 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    # the macro size is read from the fakeram or fakeregfile name (words x bits)
    if {[regexp {^fake(?:ram[0-9]*|regfile)_([0-9]+)x([0-9]+)$} [$master getName] -> words bits]} {
      set macro_bits [expr {$macro_bits + $words * $bits}]
    } else {
      puts $report "unknown macro: [$master getName]"
    }
  } else {
    incr cells
    if {[$master isSequential]} {
      incr flops
    }
  }
}
puts $report "time unit: [sta::unit_scale_abbreviation time][sta::unit_suffix time]"
puts $report "worst setup slack: [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $report "total negative slack: [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $report "standard cells: $cells"
puts $report "flops: $flops"
puts $report "macros: $macros"
puts $report "macro bits: $macro_bits"
puts $report [format "area um2: %.1f" $area]

# a flop path begins at the clock port
proc path_start {pins} {
  set start [lindex $pins end]
  if {[get_full_name $start] == "i_clk"} {
    set start [lindex $pins end-1]
  }
  return $start
}

# worst path to each of the worst endpoints
puts $report "paths: slack, logic depth, start point, end point"
set paths [find_timing_paths -path_delay max -group_path_count 200 -endpoint_path_count 1]
foreach path_end $paths {
  set pins [[$path_end path] pins]
  set depth 0
  foreach pin $pins {
    if {[sta::pin_direction $pin] == "output" && ![$pin is_top_level_port]} {
      incr depth
    }
  }
  # the launching flop counts as a driver
  set start [path_start $pins]
  if {![$start is_top_level_port]} {
    incr depth -1
  }
  puts $report [format "path: %s %d %s %s" \
    [sta::format_time [$path_end slack] 1] $depth \
    [get_full_name $start] [get_full_name [$path_end pin]]]
}

# worst endpoint of each unit; a flat netlist keeps the unit in the cell name
# and a hierarchical one in the instance path
set flop_inputs [get_pins -quiet -hierarchical */D]
foreach unit {u_bpu u_btb u_perc u_ind u_ftq u_itlb u_icache u_align u_dec u_uc u_uq u_regs} {
  set unit_pins {}
  foreach pin $flop_inputs {
    set name [get_full_name $pin]
    if {[string match "${unit}.*" $name] || [string match "${unit}/*" $name]} {
      lappend unit_pins $pin
    }
  }
  if {[llength $unit_pins] == 0} {
    puts $report "unit: $unit none"
    continue
  }
  set unit_path [find_timing_paths -path_delay max -to $unit_pins -group_path_count 1]
  set unit_pins [[[lindex $unit_path 0] path] pins]
  puts $report [format "unit: %s %s %s %s" $unit \
    [sta::format_time [[lindex $unit_path 0] slack] 1] \
    [get_full_name [path_start $unit_pins]] [get_full_name [lindex $unit_pins 0]]]
}
# failing endpoints grouped by the units that their worst path passes
proc unit_of {name} {
  if {[regexp {^(u_[a-z0-9]+)[./]} $name -> unit]} {
    return $unit
  }
  return "top"
}
set chains [dict create]
foreach path_end [find_timing_paths -path_delay max -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0] {
  set chain {}
  foreach pin [lreverse [[$path_end path] pins]] {
    if {[get_full_name $pin] == "i_clk"} {
      continue
    }
    set unit [unit_of [get_full_name $pin]]
    if {$unit != [lindex $chain end] && ($unit != "top" || [$pin is_top_level_port])} {
      lappend chain $unit
    }
  }
  set key [join $chain ">"]
  set slack [$path_end slack]
  if {![dict exists $chains $key] || $slack < [lindex [dict get $chains $key] 0]} {
    set count [expr {[dict exists $chains $key] ? [lindex [dict get $chains $key] 1] : 0}]
    dict set chains $key [list $slack [expr {$count + 1}]]
  } else {
    dict set chains $key [list [lindex [dict get $chains $key] 0] \
      [expr {[lindex [dict get $chains $key] 1] + 1}]]
  }
}
dict for {key value} $chains {
  puts $report [format "chain: %s %d %s" [sta::format_time [lindex $value 0] 1] \
    [lindex $value 1] $key]
}
close $report

report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1 \
  > $::env(REPORTS_DIR)/knp_synth_paths.rpt
