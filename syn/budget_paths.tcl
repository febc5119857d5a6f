source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set_false_path -from [get_ports i_rst_n]

# the pin properties below need the timing graph, which this builds
report_worst_slack -max

proc unit_of {name} {
  if {[regexp {^(u_[a-z0-9]+)[./]} $name -> unit]} {
    return $unit
  }
  return "top"
}

proc worst_arrival {pin} {
  set arrival ""
  foreach edge {rise fall} {
    set time [get_property $pin arrival_max_$edge]
    if {$time != "" && ($arrival == "" || $time > $arrival)} {
      set arrival $time
    }
  }
  return $arrival
}

proc worst_required {pin} {
  set required ""
  foreach edge {rise fall} {
    set time [get_property $pin arrival_max_$edge]
    set slack [get_property $pin slack_max_$edge]
    if {$time == "" || $slack == "" || $slack >= 1e8} {
      continue
    }
    if {$required == "" || $time + $slack < $required} {
      set required [expr {$time + $slack}]
    }
  }
  return $required
}

# pins of every net between units, knp_ifu ports and knp_ifu logic
set pins [dict create]
set driver [dict create]
foreach net [get_nets *] {
  set units [dict create]
  set net_pins [get_pins -quiet -of_objects $net]
  set net_ports [get_ports -quiet -of_objects $net]
  foreach pin $net_pins {
    dict set units [unit_of [get_full_name $pin]] 1
  }
  if {[llength $net_ports] > 0} {
    dict set units port 1
  }
  if {[dict size $units] < 2} {
    continue
  }
  set rows {}
  foreach pin $net_pins {
    set name [get_full_name $pin]
    lappend rows [list $name [unit_of $name] [get_property $pin direction] \
      [worst_arrival $pin] [worst_required $pin] $pin]
  }
  foreach port $net_ports {
    lappend rows [list [get_full_name $port] port [get_property $port direction] "" ""]
  }
  set net_name [get_full_name $net]
  dict set pins $net_name $rows
  foreach row $rows {
    lassign $row name unit direction arrival
    if {$direction == "output" && $arrival != ""} {
      dict set driver $net_name $row
    }
  }
}

# unit outputs that reach a net through knp_ifu logic, and the delay of
# that logic, summed as the latest input of each cell to its output
proc glue_sources {net depth} {
  global pins driver output_nets
  if {$depth > 4 || ![dict exists $driver $net]} {
    return {}
  }
  lassign [dict get $driver $net] name unit direction arrival
  if {$unit != "top" || ![string match */* $name]} {
    return {}
  }
  set inputs {}
  set latest ""
  foreach pin [get_pins -of_objects [get_cells [file dirname $name]]] {
    set input_net [get_nets -quiet -of_objects $pin]
    if {[get_property $pin direction] != "input" || $input_net == ""} {
      continue
    }
    set input_net [get_full_name $input_net]
    if {![dict exists $pins $input_net]} {
      continue
    }
    lappend inputs $input_net
    set time [expr {[dict exists $driver $input_net] ? [lindex [dict get $driver $input_net] 3] : 0}]
    if {$latest == "" || $time > $latest} {
      set latest $time
    }
  }
  if {$latest == ""} {
    set latest $arrival
  }
  set delay [expr {$arrival - $latest}]
  set sources {}
  foreach input_net $inputs {
    if {[dict exists $output_nets $input_net]} {
      lappend sources $input_net $delay
    } else {
      foreach {source more} [glue_sources $input_net [expr {$depth + 1}]] {
        lappend sources $source [expr {$more + $delay}]
      }
    }
  }
  return $sources
}

set in [open $::env(KNP_BUDGET_PORTS) r]
set ports {}
set output_nets [dict create]
while {[gets $in line] >= 0} {
  lassign [split $line "\t"] inst port direction net
  lappend ports [list $inst $port $direction $net]
  if {$direction == "output" && $net != ""} {
    dict set output_nets $net 1
  }
}
close $in

set out [open $::env(KNP_BUDGET_PATHS) w]

# worst arrival and required time of every unit port bit
set worst [dict create]
foreach entry $ports {
  lassign $entry inst port direction net
  if {![dict exists $pins $net]} {
    continue
  }
  set drivers {}
  set loads {}
  set tops {}
  foreach row [dict get $pins $net] {
    lassign $row name unit pin_direction
    if {$unit == "port"} {
      lappend tops [regsub {\[[0-9]+\]$} $name {}]
    }
    if {$pin_direction == "output" || ($unit == "port" && $pin_direction == "input")} {
      lappend drivers $row
    } else {
      lappend loads $row
    }
  }
  set arrival ""
  foreach row $drivers {
    set time [lindex $row 3]
    if {$time != "" && ($arrival == "" || $time > $arrival)} {
      set arrival $time
    }
  }
  set required ""
  set load ""
  set facing 0
  foreach row $loads {
    lassign $row name unit pin_direction time limit pin
    if {$direction == "output"} {
      set inside [expr {$unit != $inst && $unit != "port"}]
      if {$inside} {
        set facing 1
      }
    } else {
      set inside [expr {$unit == $inst}]
    }
    if {$inside && $limit != "" && ($required == "" || $limit < $required)} {
      set required $limit
      set load $pin
    }
  }
  if {$direction == "input"} {
    set facing [expr {!([llength $drivers] == 1 && [lindex $drivers 0 1] == "port")}]
  }
  puts $out [join [list bit $inst $port $direction $net $arrival $required $facing \
    [join [lsort -unique $tops] ,]] "\t"]

  set group "$inst/[regsub {\[[0-9]+\]$} $port {}]"
  if {$arrival != "" && $required != ""} {
    set slack [expr {$required - $arrival}]
    if {![dict exists $worst $group] || $slack < [lindex [dict get $worst $group] 0]} {
      dict set worst $group [list $slack $load]
    }
  }

  # unit outputs behind knp_ifu logic, with the delay of that logic
  if {$direction == "input"} {
    foreach {source delay} [glue_sources $net 0] {
      puts $out [join [list glue $net $source $delay] "\t"]
    }
  }
}

# units along the worst path through the worst bit of each port
dict for {group value} $worst {
  set load [lindex $value 1]
  set ends [find_timing_paths -through $load -path_delay max \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] == 0} {
    continue
  }
  set units {}
  foreach pin [lreverse [[[lindex $ends 0] path] pins]] {
    set name [get_full_name $pin]
    if {$name == "i_clk"} {
      continue
    }
    set unit [expr {[$pin is_top_level_port] ? "port" : [unit_of $name]}]
    if {$unit != [lindex $units end]} {
      lappend units $unit
    }
  }
  puts $out [join [list path {*}[split $group /] {*}$units] "\t"]
}
close $out

# delay from i_rst_n to every unit output that it reaches through the
# unit's own logic
# The reset is timed again with an input delay far beyond any other
# arrival, so a pin whose latest arrival exceeds it lies in its fanout.
# Every net between units is cut at its loads, because a reset that reaches
# an output through another unit enters the unit at a budgeted input.
set reset_offset 100000
set reset_port [get_ports i_rst_n]
set cut {}
dict for {net rows} $pins {
  if {[lsearch -exact -index 0 $rows i_rst_n] >= 0} {
    continue
  }
  set sources {}
  foreach row $rows {
    if {[lindex $row 2] == "output"} {
      lappend sources [lindex $row 1]
    }
  }
  foreach row $rows {
    lassign $row name unit pin_direction arrival required pin
    if {$unit != "port" && $pin_direction == "input" && $unit ni $sources} {
      lappend cut $pin
    }
  }
}
set_disable_timing $cut
unset_path_exceptions -from $reset_port
set_input_delay $reset_offset -clock [get_clocks core_clock] $reset_port
set out [open $::env(KNP_BUDGET_PATHS) a]
foreach entry $ports {
  lassign $entry inst port direction net
  if {$direction != "output" || ![dict exists $pins $net]} {
    continue
  }
  set delay ""
  foreach row [dict get $pins $net] {
    lassign $row name unit pin_direction arrival required pin
    if {$unit != $inst || $pin_direction != "output"} {
      continue
    }
    set time [worst_arrival $pin]
    if {$time != "" && $time >= $reset_offset && ($delay == "" || $time - $reset_offset > $delay)} {
      set delay [expr {$time - $reset_offset}]
    }
  }
  if {$delay != ""} {
    puts $out [join [list reset $inst $port $delay] "\t"]
  }
}
close $out
