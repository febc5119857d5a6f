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

# A unit synthesized alone keeps the budgets of the top-level ports it
# carries. Its other ports face flops of the neighbouring units and get no
# delay, so paths that cross units are only seen in the full design.
set unit_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay 0 -clock core_clock $unit_inputs
set_output_delay 0 -clock core_clock [all_outputs]

set backend_inputs [get_ports -quiet {i_boot_addr* i_redirect* i_commit_valid i_commit* i_csr* i_uop_ready}]
set backend_outputs [get_ports -quiet {o_commit_ready o_uop*}]
set link_inputs [get_ports -quiet {i_rst_n i_axi_* i_ptw_* i_apb_*}]
set link_outputs [get_ports -quiet {o_axi_* o_ptw_* o_apb_*}]

set_input_delay -max [expr {$clock_period * $backend_fraction}] -clock core_clock $backend_inputs
set_input_delay -min [expr {$clock_period * $hold_fraction}] -clock core_clock $backend_inputs
set_output_delay -max [expr {$clock_period * $backend_fraction}] -clock core_clock $backend_outputs
set_output_delay -min [expr {$clock_period * $hold_fraction}] -clock core_clock $backend_outputs

set_input_delay -max [expr {$clock_period * $link_fraction}] -clock core_clock $link_inputs
set_input_delay -min [expr {$clock_period * $hold_fraction}] -clock core_clock $link_inputs
set_output_delay -max [expr {$clock_period * $link_fraction}] -clock core_clock $link_outputs
set_output_delay -min [expr {$clock_period * $hold_fraction}] -clock core_clock $link_outputs
