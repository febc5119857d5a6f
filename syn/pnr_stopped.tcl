source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(KNP_STAGE)
load_design $stage.odb $stage.sdc

# The flow keeps no parasitics of its global routes, so a database saved
# after global routing is routed again. Before that, wires are estimated
# from placement, and the clock is ideal until a clock tree exists.
if {[string index $stage 0] >= 4} {
  set_propagated_clock [all_clocks]
}
if {$stage == "5_1_grt"} {
  global_route {*}$::env(GLOBAL_ROUTE_ARGS)
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
}

set report [open $::env(REPORTS_DIR)/knp_pnr_stopped.rpt w]
puts $report "stage: $stage"
puts $report "time unit: [sta::unit_scale_abbreviation time][sta::unit_suffix time]"
foreach {check corner min_max} {setup WC max hold BC min setup BC max hold WC min} {
  puts $report [format "%s slack %s: %.1f" $check $corner [worst_slack -corner $corner -$min_max]]
  puts $report [format "%s total negative slack %s: %.1f" $check $corner \
    [total_negative_slack -corner $corner -$min_max]]
}

set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] ni {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    incr cells
  }
}
puts $report "standard cells: $cells"
puts $report "macros: $macros"
close $report

foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -fields {fanout} -digits 1 -group_path_count 5 \
    > $::env(REPORTS_DIR)/knp_pnr_stopped_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -fields {fanout} -digits 1 -group_path_count 5 \
    > $::env(REPORTS_DIR)/knp_pnr_stopped_hold_$corner.rpt
}
