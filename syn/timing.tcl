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
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
puts $report "time unit: [sta::unit_scale_abbreviation time][sta::unit_suffix time]"
puts $report "worst setup slack: [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $report "total negative slack: [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $report "standard cells: $cells"
puts $report "macros: $macros"
puts $report [format "area um2: %.1f" $area]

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
  if {![[lindex $pins end] is_top_level_port]} {
    incr depth -1
  }
  puts $report [format "path: %s %d %s %s" \
    [sta::format_time [$path_end slack] 1] $depth \
    [get_full_name [lindex $pins end]] [get_full_name [$path_end pin]]]
}
close $report

report_checks -path_delay max -group_path_count 10 -fields {fanout} -digits 1 \
  > $::env(REPORTS_DIR)/knp_synth_paths.rpt
