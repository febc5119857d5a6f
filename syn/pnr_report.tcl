source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# parasitics extracted from the routed wires
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/knp_pnr.rpt w]
puts $report "time unit: [sta::unit_scale_abbreviation time][sta::unit_suffix time]"
foreach {check corner min_max} {setup WC max hold BC min setup BC max hold WC min} {
  set slack [worst_slack -corner $corner -$min_max]
  puts $report [format "%s slack %s: %.1f" $check $corner $slack]
}

# a net with two or more pins and no wire is unrouted
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets: $unrouted"

set cells 0
set macros 0
foreach inst [$block getInsts] {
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
  report_checks -path_delay max -corner $corner -fields {fanout} -digits 1 \
    > $::env(REPORTS_DIR)/knp_pnr_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -fields {fanout} -digits 1 \
    > $::env(REPORTS_DIR)/knp_pnr_hold_$corner.rpt
}
