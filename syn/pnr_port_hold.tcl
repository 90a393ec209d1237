foreach var {STA_LIBS STA_NETLIST STA_SPEF STA_SDC STA_TOP STA_PORT STA_OUT} {
  if {![info exists ::env($var)] || $::env($var) eq ""} {
    puts "port hold: $var is not set"
    exit 1
  }
}
set out $::env(STA_OUT)
file mkdir $out

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
read_spef $::env(STA_SPEF)
set_propagated_clock [all_clocks]
set_cmd_units -time ps

# The allowance is the variable of the constraints that the minimum input
# delays carry, read back once they are applied so that the check follows
# them.
if {![info exists ::io_clock_latency_min]} {
  puts "port hold: the constraints define no io_clock_latency_min"
  exit 1
}
set ports [get_ports -quiet $::env(STA_PORT)]
if {[llength $ports] == 0} {
  puts "port hold: $::env(STA_TOP) has no port $::env(STA_PORT)"
  exit 1
}

# PATHS FROM THE PORT
# The worst path to every endpoint, with the capture clock path, for the
# hold and the setup check
foreach {check delay} {hold min setup max} {
  report_checks -from $ports -path_delay $delay -group_path_count 1000000 \
    -endpoint_path_count 1 -digits 6 -format json > $out/${check}_paths.json
  report_checks -from $ports -path_delay $delay -format full_clock_expanded \
    -fields {fanout cap slew} -digits 1 > $out/${check}_path.rpt
}

# FAN-OUT
# Every cell the port reaches through combinational arcs, up to and
# including the capture flops. The list also holds the top instance, which
# has no library cell.
set fh [open $out/fanout.tsv w]
puts $fh "cell\tlib_cell\tbuffer"
foreach cell [get_fanout -from $ports -flat -only_cells] {
  set lib_cell [get_property $cell liberty_cell]
  if {$lib_cell eq "NULL" || $lib_cell eq ""} {
    continue
  }
  puts $fh "[get_full_name $cell]\t[get_name $lib_cell]\t[get_property $lib_cell is_buffer]"
}
close $fh

set fh [open $out/cells.tsv w]
puts $fh "cell\tlib_cell"
foreach cell [get_cells *] {
  puts $fh "[get_full_name $cell]\t[get_property $cell ref_name]"
}
close $fh

# UNIT TREE
# The earliest clock arrival at any flop of the unit, clock gates left out
set gate_cells {}
foreach cell [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"] {
  dict set gate_cells [get_full_name $cell] 1
}
set unit_arrival ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[dict exists $gate_cells [get_full_name [get_cells -of_objects $pin]]]} {
    continue
  }
  set arrival [get_property $pin arrival_min_rise]
  if {$arrival ne "" && ($unit_arrival eq "" || $arrival < $unit_arrival)} {
    set unit_arrival $arrival
  }
}

set fh [open $out/allowance.txt w]
puts $fh "port $::env(STA_PORT)"
puts $fh "allowance $::io_clock_latency_min"
puts $fh "unit_arrival [expr {$unit_arrival eq "" ? "none" : $unit_arrival}]"
puts $fh "time_unit ps"
close $fh

puts "port hold: reports written to $out"
exit 0
