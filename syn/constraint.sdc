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

# A unit laid out alone sees its neighbours through the remaining ports. Each
# side of a path between two units gets 60% of the period, which leaves 20%
# for a path that crosses a unit without a flop, such as a ready or a field
# passed straight through.
set unit_fraction 0.40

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

proc set_port_budget {ports fraction} {
  global clock_period hold_fraction
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {[get_property $port direction] == "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$clock_period * $fraction}] -clock core_clock $inputs
    set_input_delay -min [expr {$clock_period * $hold_fraction}] -clock core_clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$clock_period * $fraction}] -clock core_clock $outputs
    set_output_delay -min [expr {$clock_period * $hold_fraction}] -clock core_clock $outputs
  }
}

set backend_ports [matching_ports $backend_patterns]
set link_ports [matching_ports $link_patterns]
set unit_ports [other_ports [concat [all_inputs] [all_outputs]] \
  [concat $backend_ports $link_ports]]

set_port_budget $backend_ports $backend_fraction
set_port_budget $link_ports $link_fraction
set_port_budget $unit_ports $unit_fraction
