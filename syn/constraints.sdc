# CLOCK
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# I/O BUDGETS
# Every port is launched or captured by a flop on clk in the neighbouring
# block. We give that block 30% of the period on either side, which leaves
# 70% for the first or last stage inside lm_top.
set input_max [expr {0.30 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]

# The outside launch flop hangs on the same chip clock tree as ours, so its
# edge reaches the port late by about our own insertion delay. Without that
# allowance the input delays are taken from the ideal edge while our capture
# flops see the propagated one, and the flow pads every input with hold
# buffers that then cost the setup budget. The maximum input delay takes
# the slow-corner allowance, which is smaller than our insertion delay at
# WC (120 ps to the earliest flop of lm_valert, 164 ps in lm_vfseq and 165
# ps in lm_snsif).
set io_clock_latency_max 100
set input_max [expr {$input_max + $io_clock_latency_max}]

# MINIMUM DELAYS
# The outside flop's clock comes earliest and its clock-to-output is
# shortest at the fast corner, so the minimum delays take BC figures. They
# apply at WC as well, where our longer trees make the inputs' hold checks
# bind. The hold allowance is the shortest capturing tree at BC, 63.5 ps
# to the earliest flop of the routed lm_valert (65 to 163 ps in the other
# routed units), rounded down. make pnr-port-hold fails where a capture
# flop of the port is clocked sooner at BC.
set io_clock_latency_min 60

# The outside launch flop's clock-to-output is that of the fastest flop of
# the library at BC, 32.2 ps (DFFHQNx1, CLK to QN, 5 ps clock slew, 0.72 fF
# load), rounded down.
set clock_to_output_min 32

# An outside capture flop needs the largest hold time of the rising-edge
# flops at BC with clock and data slews up to 40 ps, 18.3 ps (DFFASRHQNx1),
# rounded up. Its clock edge comes the same allowance late as that of an
# outside launch flop, which makes hold harder, so the minimum output delay
# is the negated sum.
set capture_hold 20

set input_min [expr {$clock_to_output_min + $io_clock_latency_min}]
set output_min [expr {-($capture_hold + $io_clock_latency_min)}]

set design_name [current_design]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# UNIT PORT BUDGETS
# A unit laid out on its own keeps the budgets above on the ports that are
# ports of lm_top. Its other ports face a neighbouring unit, and each such
# net is split by what drives and receives it, so that the two sides add up
# to the period. A registered unit output (suffix _q or a stage suffix) has
# only its clock-to-output and the wire to the pin, 20% of the period. The
# receiving unit then has the other 80%. The unregistered unit-to-unit
# output (the sequencer's open regulator request to lm_snsif) is split
# evenly. A unit's reset input is the
# synchronizer flop's output and is budgeted like any registered input.
#
# The shares are set on the data path alone. The chip clock tree is
# balanced between neighbouring units, so the flop that launches such a net
# and the flop that captures it are clocked at the same time, whatever the
# insertion delay of either unit's tree. The port delays hold the other
# unit's share, and a maximum delay of one period that ignores clock
# latency replaces the setup check. An output is then timed from the clock
# pin of its launch flop, and an input up to the data pin of its capture
# flop. The minimum delays and the hold checks stay on the clock.
set flop_share [expr {0.20 * $clk_period}]
set comb_share [expr {0.50 * $clk_period}]

# A clock gate sits near the root of the unit's tree and samples its enable
# ahead of the unit's flops, with which the neighbouring launch flop is
# balanced. The paths from unit inputs to gate enables are shortened by
# gate_lead, about the largest such lead seen at the slow corner (393 ps in
# lm_regs and 404 ps in lm_pmeter after global routing). make pnr takes any
# larger lead of a routed unit off the slack of those paths.
set gate_lead 400

proc unit_port_share {port flop_share comb_share} {
  regsub {\[.*$} [get_full_name $port] {} base
  if {[regexp {^(clk|test_mode|apb_.*|sns_lm_.*|core_lm_.*|clk_lm_.*|therm_lm_.*|vr_lm_.*|fuse_lm_.*|lm_.*)$} $base]} {
    return ""
  }
  if {[regexp {(^rst_n|_q|_s[0-9])$} $base]} {
    return $flop_share
  }
  return $comb_share
}

if {$design_name ne "lm_top"} {
  set unit_inputs {}
  foreach port [all_inputs -no_clocks] {
    set share [unit_port_share $port $flop_share $comb_share]
    if {$share ne ""} {
      set_input_delay -clock clk -max $share $port
      lappend unit_inputs $port
    }
  }
  set unit_outputs {}
  foreach port [all_outputs] {
    set share [unit_port_share $port $flop_share $comb_share]
    if {$share ne ""} {
      set_output_delay -clock clk -max [expr {$clk_period - $share}] $port
      lappend unit_outputs $port
    }
  }

  # Exceptions on the port lists
  if {[llength $unit_inputs] > 0} {
    set_max_delay -ignore_clock_latency -from $unit_inputs $clk_period
  }
  if {[llength $unit_outputs] > 0} {
    set_max_delay -ignore_clock_latency -to $unit_outputs $clk_period
  }
  set gate_cells [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"]
  set gate_enables [get_pins -quiet -of_objects $gate_cells -filter "direction == input && name == ENA"]
  if {[llength $unit_inputs] > 0 && [llength $gate_enables] > 0} {
    set_max_delay -ignore_clock_latency -from $unit_inputs -to $gate_enables \
      [expr {$clk_period - $gate_lead}]
  }
}

# RESET AND TEST
# rst_n asserts asynchronously and is released through the two-flop reset
# synchronizer, so no timed path starts at the port.
if {$design_name eq "lm_top"} {
  set_false_path -from [get_ports rst_n]
}

# test_mode is a strap that is held low in mission mode and changed only
# with the clock stopped, so it is not timed here.
set test_ports [get_ports -quiet test_mode]
if {[llength $test_ports] > 0} {
  set_false_path -from $test_ports
}

# REGULATOR ALERT
# vr_lm_alert is asynchronous to clk, and each bit is sampled only by the
# first flop of its two-flop synchronizer in lm_valert. The throttle bound
# of N + 4 cycles (Regulator alert, Filter and trip) counts from the edge
# at the port and holds while the edge reaches that flop within a period.
# The path is bound to a quarter of the period, well inside that, on the
# data path alone with no input delay and no clock latency. It is left out
# of the hold check, since an asynchronous input has no hold relation to
# clk. The ports of lm_valert that face other units are all registered at
# their source and take the flop share above.
set alert_max [expr {0.25 * $clk_period}]
set alert_ports [get_ports -quiet vr_lm_alert*]
if {[llength $alert_ports] > 0} {
  set_input_delay -clock clk -max 0 $alert_ports
  set_input_delay -clock clk -min 0 $alert_ports
  set_max_delay -ignore_clock_latency -from $alert_ports $alert_max
  set_false_path -hold -from $alert_ports
}

# FUSES
# The fuse values are loaded before rst_n is released and do not change until
# the next power-up, so no path from them is exercised in mission mode. The
# sequencer's base floor adds them to the guardband in one stage, which is
# only correct once they are stable, and the architecture states that they are.
set fuse_ports [get_ports -quiet {fuse_lm_vf_offset* fuse_lm_agb_min* fuse_lm_agb_max*}]
if {[llength $fuse_ports] > 0} {
  set_false_path -from $fuse_ports
}
