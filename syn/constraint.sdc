current_design $::env(DESIGN_NAME)

set clock_period 2604
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# clock uncertainty
# Setup carries 25 ps of cycle jitter, about 1% of the period, and 25 ps of
# skew for the clock tree that a synthesis netlist does not have yet. Once
# the tree is built its skew is propagated, and the same 25 ps then stands
# for on-chip variation, which the flow does not derate. Hold carries the
# skew margin alone, because a hold check launches and captures on one edge
# and sees no jitter.
set clock_jitter 25
set clock_skew_margin 25
set_clock_uncertainty -setup [expr {$clock_jitter + $clock_skew_margin}] [get_clocks core_clock]
set_clock_uncertainty -hold $clock_skew_margin [get_clocks core_clock]

# port drive and load
# Every input is driven by the platform's BUFx2, whose input edge is given
# 20 ps, the edge of a lightly loaded flop output at the slow corner. Every
# output drives 2.5 fF, four flop data inputs at the 0.62 fF of the fast
# corner liberty (DFFHQNx1, 0.52 fF at the slow corner). The wire to them is
# left to the port budgets.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y -input_transition_rise 20 \
  -input_transition_fall 20 [all_inputs -no_clocks]
set_load 2.5 [all_outputs]

# port budgets as fractions of the period
# The back end gets 30% in both directions, as the budgets of the
# architecture assume. AXI, walker and APB partners register both sides of
# their links, so 20% covers their clock-to-output and the wire. The reset
# comes from a synchronizer flop outside the block and gets the same 20%.
# The boot address is static but feeds the next-PC mux beside the redirect
# target, so it is held to the back-end figure.
set backend_fraction 0.30
set link_fraction 0.20

# minimum delays
# Every partner registers its side of the link. An input therefore changes
# no earlier than the shortest clock-to-output of the partner flop, 32 ps
# for DFFHQNx1 at the fast corner with its smallest load, and the wire is
# taken as zero. An output must hold until the hold time of the partner
# flop has passed, 24.1 ps for DFFHQNx1 at the slow corner with a falling
# 20 ps data edge and a 40 ps clock edge, so its minimum delay is the wire
# less that time.
set input_min_delay 30
set output_min_delay -25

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

proc port_delay {command limit delay ports} {
  global partner_clock
  if {[info exists partner_clock]} {
    $command $limit $delay -clock core_clock -reference_pin $partner_clock $ports
  } else {
    $command $limit $delay -clock core_clock $ports
  }
}

proc set_port_budget {ports fraction} {
  global clock_period input_min_delay output_min_delay
  lassign [split_ports $ports] inputs outputs
  if {[llength $inputs] > 0} {
    port_delay set_input_delay -max [expr {$clock_period * $fraction}] $inputs
    port_delay set_input_delay -min $input_min_delay $inputs
  }
  if {[llength $outputs] > 0} {
    port_delay set_output_delay -max [expr {$clock_period * $fraction}] $outputs
    port_delay set_output_delay -min $output_min_delay $outputs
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
  # partner flops of a unit alone
  # In the joined design the flop that launches or captures a unit's port
  # sits on the same clock tree as the unit's own flops. The trees of the
  # unit layouts reach their flops from about 50 ps to over 500 ps after
  # the clock port, so no fixed latency stands for a partner in every unit,
  # and a tree's latency scales with the corner. Every port of a unit is
  # therefore timed against the clock at one of its own flops, the first in
  # name order, at each corner. The skew margin of the clock uncertainty
  # places the partner later than that flop for setup and earlier for hold.
  # Before clock tree synthesis every clock pin is at the clock edge, so a
  # port meets its budget exactly.
  set flop_clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend flop_clocks [get_full_name $pin]
    }
  }
  if {[llength $flop_clocks] == 0} {
    error "no flop in $::env(DESIGN_NAME) to time its ports against"
  }
  set partner_clock [get_pins [lindex [lsort $flop_clocks] 0]]

  # unit port budgets from the joined timing
  # Each row gives a unit, a port and a time in ps: the input delay of an
  # input, or the time by which an output must be valid, so that its output
  # delay is the period less that time. The reason is the chain of units on
  # the worst path through the port in the joined netlist of make synth, and
  # that path's slack. A boundary crossed by such a path costs 50 ps of wire,
  # so an input is budgeted 50 ps after the output that drives it, and the
  # two sides of every boundary leave the wire its 50 ps out of the period.
  # Every unit on the path applies the setup uncertainty to its part, so
  # each takes 50 ps of the slack as well. The slack left after the wires
  # and the uncertainties is shared along the path in proportion to the
  # delay before each boundary. An output formed with i_rst_n is due no
  # earlier than the reset's arrival through its gate. Ports driven straight from a top-level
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
      port_delay set_input_delay -max $time $inputs
      port_delay set_input_delay -min $input_min_delay $inputs
    }
    if {[llength $outputs] > 0} {
      port_delay set_output_delay -max [expr {$clock_period - $time}] $outputs
      port_delay set_output_delay -min $output_min_delay $outputs
    }
    set taken [concat $taken $ports]
  }

  set backend_ports [other_ports $backend_ports $taken]
  set link_ports [other_ports $link_ports $taken]
  set_port_budget $backend_ports $backend_fraction
  set_port_budget $link_ports $link_fraction

  set unbudgeted [other_ports [concat [all_inputs] [all_outputs]] \
    [concat $taken $backend_ports $link_ports]]
  if {[llength $unbudgeted] > 0} {
    set names {}
    foreach port $unbudgeted {
      lappend names [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    }
    error "no budget for ports of $::env(DESIGN_NAME): [lsort -unique $names]"
  }

  # reset-gated outputs
  # Each output of reset_gated in the table is a flop that resets to zero,
  # ANDed with i_rst_n only to hold it low in the first cycle of a reset. The
  # unit that takes it is reset by the same i_rst_n in that cycle, and when
  # the reset ends the flop is already low, so no edge of i_rst_n passes the
  # gate into a flop that is out of reset. These ports feed other units
  # only. Every other output formed with i_rst_n is budgeted no earlier than
  # the reset's arrival through its gate, and its reset path stays timed.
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
