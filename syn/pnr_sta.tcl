foreach var {STA_LIBS STA_NETLIST STA_SPEF STA_SDC STA_OUT} {
  if {![info exists ::env($var)] || $::env($var) eq ""} {
    puts "pnr sta: $var is not set"
    exit 1
  }
}
set out $::env(STA_OUT)
file mkdir $out

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
set top lm_top
if {[info exists ::env(STA_TOP)] && $::env(STA_TOP) ne ""} {
  set top $::env(STA_TOP)
}
read_verilog $::env(STA_NETLIST)
link_design $top
read_sdc $::env(STA_SDC)
read_spef $::env(STA_SPEF)

# Before clock-tree synthesis the clock net is one unbuffered net, so the
# clock stays ideal. From the clock tree on, its latencies are propagated.
if {[info exists ::env(STA_PROPAGATED)] && $::env(STA_PROPAGATED)} {
  set_propagated_clock [all_clocks]
}

# The reset tree is buffered now, so the recovery and removal checks of the
# synchronized reset are timed along with every data path.
set sta_recovery_removal_checks_enabled 1
set_cmd_units -time ps

# CHECK GROUPS
set register_pins [all_registers -data_pins]
set async_pins [all_registers -async_pins]
set gate_cells [get_cells -hierarchical -filter "ref_name =~ ICG*"]
set gate_pins [get_pins -of_objects $gate_cells -filter "direction == input && name == ENA"]
set sync_cells [get_cells -hierarchical u_rst_sync*]

proc worst_to {pins delay} {
  if {[llength $pins] == 0} {
    return "none"
  }
  set path_ends [find_timing_paths -to $pins -path_delay $delay -group_path_count 1 \
    -endpoint_path_count 1]
  if {[llength $path_ends] == 0} {
    return "none"
  }
  return [format "%.4f" [get_property [lindex $path_ends 0] slack]]
}

# SUMMARY
set fh [open $out/summary.rpt w]
puts $fh "setup_wns [sta::format_time [sta::worst_slack_cmd max] 4]"
puts $fh "setup_tns [sta::format_time [sta::total_negative_slack_cmd max] 4]"
puts $fh "hold_wns [sta::format_time [sta::worst_slack_cmd min] 4]"
puts $fh "hold_tns [sta::format_time [sta::total_negative_slack_cmd min] 4]"
puts $fh "recovery_wns [worst_to $async_pins max]"
puts $fh "removal_wns [worst_to $async_pins min]"
puts $fh "gate_setup_wns [worst_to $gate_pins max]"
puts $fh "gate_hold_wns [worst_to $gate_pins min]"
puts $fh "register_pins [llength $register_pins]"
puts $fh "async_pins [llength $async_pins]"
puts $fh "gate_cells [llength $gate_cells]"
puts $fh "sync_cells [llength $sync_cells]"
puts $fh "time_unit ps"
close $fh

# ROUTING
# A driver whose net has loads but no extracted network is unrouted, and one
# whose network does not reach every load is open. Unannotated drivers of
# nets without loads (unused inputs, clock-tree dummy loads) need no wire.
# The report names a pin with its escapes, and a port by its bus bit.
proc load_count {name} {
  set pin [get_pins -quiet $name]
  if {[llength $pin] > 0} {
    set net [get_nets -quiet -of_objects $pin]
  } elseif {[llength [get_ports -quiet $name]] > 0} {
    set net [get_nets -quiet $name]
  } else {
    return -1
  }
  if {[llength $net] == 0 || $net eq "NULL"} {
    return 0
  }
  set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
  set outputs [get_ports -quiet -of_objects $net -filter "direction == output"]
  return [expr {[llength $loads] + [llength $outputs]}]
}

report_parasitic_annotation -report_unannotated > $out/annotation.rpt
set fh [open $out/annotation.rpt]
set lines [split [read $fh] "\n"]
close $fh
set fh [open $out/drivers.tsv w]
puts $fh "driver\tannotation\tloads"
set kind ""
foreach line $lines {
  if {[regexp {^Found [0-9]+ unannotated drivers\.$} $line]} {
    set kind none
  } elseif {[regexp {^Found [0-9]+ partially unannotated drivers\.$} $line]} {
    set kind partial
  } elseif {[regexp {^ (\S+)$} $line -> name] && $kind ne ""} {
    puts $fh "$name\t$kind\t[load_count $name]"
  }
}
close $fh

# POWER
# Default switching activity on every net, the same at each corner
report_power -digits 6 > $out/power.rpt

# WORST PATHS
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/setup_paths.rpt
report_checks -path_delay min -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/hold_paths.rpt
if {[llength $gate_pins] > 0} {
  report_checks -to $gate_pins -path_delay min_max -digits 1 > $out/gate_paths.rpt
}
if {[llength $async_pins] > 0} {
  report_checks -to $async_pins -path_delay min_max -digits 1 > $out/reset_paths.rpt
}
set alert_ports [get_ports -quiet vr_lm_alert*]
if {[llength $alert_ports] > 0} {
  report_checks -from $alert_ports -path_delay min_max -digits 1 > $out/alert_paths.rpt
}

# FAILING ENDPOINTS
# One line for each endpoint with negative slack, with the start of its
# worst path, for the setup and the hold checks. OpenSTA prunes a search
# with -slack_max on slacks that keep the capture clock latency, which
# set_max_delay -ignore_clock_latency leaves out, so a path that misses
# such a bound is found only with a bound as large as the latest clock
# arrival. The search takes that bound and the slacks are filtered here.
set latest_clock 0.0
foreach pin [all_registers -clock_pins] {
  foreach property {arrival_max_rise arrival_max_fall} {
    set arrival [get_property $pin $property]
    if {$arrival ne "" && $arrival > $latest_clock} {
      set latest_clock $arrival
    }
  }
}
set fh [open $out/endpoints.tsv w]
puts $fh "check\tslack\tstart\tend"
foreach {check delay} {setup max hold min} {
  set path_ends [find_timing_paths -path_delay $delay -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max [expr {$latest_clock + 1.0}]]
  foreach path_end $path_ends {
    set slack [get_property $path_end slack]
    if {$slack >= 0} {
      continue
    }
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts $fh "$check\t$slack\t$start\t$end"
  }
}
close $fh

# GATE LEADS
# Every clock gate whose enable is reached from a unit-to-unit input, with
# the lead the constraints allow it, its clock arrival, the latest clock
# arrival at the unit's flops and the worst setup slack from those inputs.
set fh [open $out/gate_leads.tsv w]
puts $fh "gate\tallowance\tgate_clock\tflop_clock\tslack"
if {$top ne "lm_top"} {
  if {![info exists gate_lead] || ![info exists unit_inputs]} {
    puts "pnr sta: the constraints define no unit port budgets"
    exit 1
  }
  set gate_names {}
  foreach cell $gate_cells {
    dict set gate_names [get_full_name $cell] 1
  }
  set flop_clock 0.0
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[dict exists $gate_names [get_full_name [get_cells -of_objects $pin]]]} {
      continue
    }
    set arrival [get_property $pin arrival_max_rise]
    if {$arrival > $flop_clock} {
      set flop_clock $arrival
    }
  }
  # One search for all gates, since lm_regs has thousands of unit inputs.
  # The path ends are read out before any other query, which frees them.
  set gate_slacks {}
  if {[llength $unit_inputs] > 0 && [llength $gate_pins] > 0} {
    set path_ends [find_timing_paths -from $unit_inputs -to $gate_pins -path_delay max \
      -group_path_count [llength $gate_pins] -endpoint_path_count 1]
    foreach path_end $path_ends {
      lappend gate_slacks [get_full_name [get_property $path_end endpoint]] \
        [get_property $path_end slack]
    }
  }
  foreach {pin_name slack} $gate_slacks {
    set cell [get_cells -of_objects [get_pins $pin_name]]
    set gate_clock [get_pins -of_objects $cell -filter "direction == input && name == CLK"]
    set gate_arrival [get_property $gate_clock arrival_max_rise]
    puts $fh "[get_full_name $cell]\t$gate_lead\t$gate_arrival\t$flop_clock\t$slack"
  }
}
close $fh

puts "pnr sta: reports written to $out"
exit 0
