# CLOCK
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# I/O BUDGETS
# Every port is launched or captured by a flop on clk in the neighbouring
# block. We give that block 30% of the period on either side, which leaves
# 70% for the first or last stage inside lm_top. The minimum delays stand
# for the clock-to-output of the outside flop, 5% of the period, and an
# outside capture flop with no hold requirement.
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min 0

# The outside launch flop hangs on the same chip clock tree as ours, so its
# edge reaches the port late by about our own insertion delay. Without that
# allowance the input delays are taken from the ideal edge while our capture
# flops see the propagated one, and the flow pads every input with hold
# buffers that then cost the setup budget. The allowance is added to both
# input delays and is smaller than the insertion delay of our tree at the
# slow corner.
set io_clock_latency 100
set input_max [expr {$input_max + $io_clock_latency}]
set input_min [expr {$input_min + $io_clock_latency}]

# When a unit of lm_top is laid out on its own, its ports face the other
# units and the glue of lm_top instead of the outside. They get the same
# budgets as the ports of lm_top, which is the split the units were designed
# to (a flop at every unit output, 70% of the period for the first stage of
# an input). Its reset is then the synchronizer output, which is launched by
# a flop on clk and is timed like any other input.
set design_name [current_design]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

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

# FUSES
# The fuse values are loaded before rst_n is released and do not change until
# the next power-up, so no path from them is exercised in mission mode. The
# sequencer's base floor adds them to the guardband in one stage, which is
# only correct once they are stable, and the architecture states that they are.
set fuse_ports [get_ports -quiet {fuse_lm_vf_offset* fuse_lm_agb_min* fuse_lm_agb_max*}]
if {[llength $fuse_ports] > 0} {
  set_false_path -from $fuse_ports
}
