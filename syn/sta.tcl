foreach var {STA_LIBS STA_NETLIST STA_SDC STA_OUT} {
  if {![info exists ::env($var)] || $::env($var) eq ""} {
    puts "sta: $var is not set"
    exit 1
  }
}
set out $::env(STA_OUT)

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design lm_top
read_sdc $::env(STA_SDC)

# PRE-PLACEMENT EXCEPTIONS
# The synchronized reset is not buffered before placement, so its recovery and
# removal checks would only measure the unbuffered fanout. It also reaches no
# data or clock-gate enable pin, and the paths through it are the asynchronous
# clear arcs of the flops, which act only while the reset is asserted. Data
# pins alone are timed here, and the layout flow times the buffered reset.
set sta_recovery_removal_checks_enabled 0
set reset_net [get_nets -quiet rst_sync_n]
if {$reset_net eq ""} {
  puts "sta: no net rst_sync_n at the top level"
  exit 1
}
set_false_path -through $reset_net

# SUMMARY
set_cmd_units -time ps
set fh [open $out/summary.rpt w]
puts $fh "wns [sta::format_time [sta::worst_slack_cmd max] 4]"
puts $fh "tns [sta::format_time [sta::total_negative_slack_cmd max] 4]"
puts $fh "hold_wns [sta::format_time [sta::worst_slack_cmd min] 4]"
puts $fh "time_unit ps"
close $fh

# WORST PATHS
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/paths.rpt

# CLOSE ENDPOINTS
# One line for each endpoint with less than a tenth of the period in hand,
# with the start of its worst path.
set clk_period [get_property [get_clocks clk] period]
set fh [open $out/endpoints.tsv w]
puts $fh "slack\tstart\tend"
set path_ends [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max [expr {0.1 * $clk_period}]]
foreach path_end $path_ends {
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $fh "$slack\t$start\t$end"
}
close $fh

# REGISTER SLACK
set fh [open $out/slacks.tsv w]
puts $fh "pin\tslack"
foreach pin [all_registers -data_pins] {
  puts $fh "[get_full_name $pin]\t[get_property $pin slack_max]"
}
close $fh

# CELLS
set fh [open $out/cells.tsv w]
puts $fh "instance\tcell\tarea"
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set lib_cell [get_property $inst liberty_cell]
  puts $fh "[get_full_name $inst]\t[get_name $lib_cell]\t[get_property $lib_cell area]"
}
close $fh

puts "sta: reports written to $out"
exit 0
