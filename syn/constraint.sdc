current_design $::env(DESIGN_NAME)

set clock_period 2604
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# port budgets as fractions of the period
# the back end gets 30% in both directions, as the budgets of the architecture
# assume. AXI, walker and APB partners register both sides of their links, so
# 20% covers their clock-to-output and the wire. The reset comes from a
# synchronizer flop outside the block and gets the same 20%. The boot address
# is static but feeds the next-PC mux beside the redirect target, so it is
# held to the back-end figure. Every minimum delay is 5%, the shortest
# clock-to-output of a partner flop.
set backend_fraction 0.30
set link_fraction 0.20
set hold_fraction 0.05

set backend_patterns {i_boot_addr* i_redirect* i_commit_valid i_commit* i_csr* i_uop_ready
  o_commit_ready o_uop*}
set link_patterns {i_rst_n i_axi_* i_ptw_* i_apb_* o_axi_* o_ptw_* o_apb_*
  i_psel i_penable i_pwrite i_paddr* i_pwdata* o_prdata* o_pready o_pslverr}

proc matching_ports {patterns} {
  set ports {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend ports $port
    }
  }
  return $ports
}

proc other_ports {ports taken} {
  set names {}
  foreach port $taken {
    dict set names [get_full_name $port] 1
  }
  set others {}
  foreach port $ports {
    set name [get_full_name $port]
    if {$name != "i_clk" && ![dict exists $names $name]} {
      lappend others $port
    }
  }
  return $others
}

proc split_ports {ports} {
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {[get_property $port direction] == "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  return [list $inputs $outputs]
}

proc set_port_budget {ports fraction {clock core_clock}} {
  global clock_period hold_fraction
  lassign [split_ports $ports] inputs outputs
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$clock_period * $fraction}] -clock $clock $inputs
    set_input_delay -min [expr {$clock_period * $hold_fraction}] -clock $clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$clock_period * $fraction}] -clock $clock $outputs
    set_output_delay -min [expr {$clock_period * $hold_fraction}] -clock $clock $outputs
  }
}

set backend_ports [matching_ports $backend_patterns]
set link_ports [matching_ports $link_patterns]

# whole design
if {$::env(DESIGN_NAME) == "knp_ifu"} {
  set unit_ports [other_ports [concat [all_inputs] [all_outputs]] \
    [concat $backend_ports $link_ports]]
  set_port_budget $backend_ports $backend_fraction
  set_port_budget $link_ports $link_fraction
  set_port_budget $unit_ports 0.40
} else {
  # I/O clock of a unit alone
  # In the joined design the flop that launches or captures a unit's port
  # sits on the same clock tree as the unit's own flops. The trees of the
  # unit layouts reach their flops 190 ps to 330 ps after the clock port at
  # the slow corner, so the partner flops are placed at the middle of that
  # span on a virtual clock. Before clock tree synthesis the core clock
  # carries the same ideal latency, which leaves the synthesis timing of
  # every port as it was.
  set io_latency 260
  create_clock -name io_clock -period $clock_period
  set_clock_latency -source $io_latency [get_clocks io_clock]
  set_clock_latency $io_latency [get_clocks core_clock]

  # unit port budgets from the joined timing
  # Each row gives a unit, a port and a time in ps: the input delay of an
  # input, or the time by which an output must be valid, so that its output
  # delay is the period less that time. The reason is the chain of units on
  # the worst path through the port in the joined netlist of make synth, and
  # that path's slack. A boundary crossed by such a path costs 50 ps of wire,
  # so an input is budgeted 50 ps after the output that drives it, and the
  # two sides of every boundary leave the wire its 50 ps out of the period.
  # The slack left after the wires is shared along the path in proportion to
  # the delay before each boundary. Ports driven straight from a top-level
  # port take that port's budget. A port that no path crosses is read by no
  # other unit or reads nothing, and gets no delay on an output and its
  # minimum delay on an input. The times are those of the revision of the
  # whole-design run named in the synthesis document, and a path that fails
  # there fails in one of the units that it passes. make synth-budgets
  # writes the table from the results of make synth.
  source $::env(KNP_ROOT)/syn/knp_budgets.tcl

  set taken {}
  foreach row $unit_budgets {
    lassign $row unit patterns time
    if {$unit != $::env(DESIGN_NAME)} {
      continue
    }
    if {[llength [matching_ports $patterns]] == 0} {
      error "unit budget of $unit names no port: $patterns"
    }
    set ports [other_ports [matching_ports $patterns] $taken]
    lassign [split_ports $ports] inputs outputs
    if {[llength $inputs] > 0} {
      set_input_delay -max $time -clock io_clock $inputs
      set_input_delay -min [expr {$clock_period * $hold_fraction}] -clock io_clock $inputs
    }
    if {[llength $outputs] > 0} {
      set_output_delay -max [expr {$clock_period - $time}] -clock io_clock $outputs
      set_output_delay -min [expr {$clock_period * $hold_fraction}] -clock io_clock $outputs
    }
    set taken [concat $taken $ports]
  }

  set backend_ports [other_ports $backend_ports $taken]
  set link_ports [other_ports $link_ports $taken]
  set_port_budget $backend_ports $backend_fraction io_clock
  set_port_budget $link_ports $link_fraction io_clock

  set unbudgeted [other_ports [concat [all_inputs] [all_outputs]] \
    [concat $taken $backend_ports $link_ports]]
  if {[llength $unbudgeted] > 0} {
    set names {}
    foreach port $unbudgeted {
      lappend names [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    }
    error "no budget for ports of $::env(DESIGN_NAME): [lsort -unique $names]"
  }

  # reset-gated valid outputs
  # Each of these outputs is a flop that resets to zero, ANDed with i_rst_n
  # only to hold it low in the first cycle of a reset. The unit that takes it
  # is reset by the same i_rst_n in that cycle, and when the reset ends the
  # flop is already low, so no edge of i_rst_n passes the gate into a flop
  # that is out of reset. These ports feed other units only.
  set reset_gated {
    knp_align {o_grp_valid o_pd_redirect_valid}
    knp_icache {o_blk_valid o_miss}
    knp_uc {o_valid o_redirect_valid o_miss}
  }
  if {[dict exists $reset_gated $::env(DESIGN_NAME)]} {
    set_false_path -from [get_ports i_rst_n] \
      -to [get_ports [dict get $reset_gated $::env(DESIGN_NAME)]]
  }

  # monitor outputs
  # These ports are read by testbenches only and left open in knp_ifu, so no
  # path of the joined design ends at them. Their budget row reads no path,
  # which would time a path from a late input through the unit against the
  # whole cycle.
  set monitor_outputs {
    knp_perc {o_mon_*}
    knp_uc {o_line_wr*}
  }
  if {[dict exists $monitor_outputs $::env(DESIGN_NAME)]} {
    set_false_path -to [get_ports [dict get $monitor_outputs $::env(DESIGN_NAME)]]
  }
}
