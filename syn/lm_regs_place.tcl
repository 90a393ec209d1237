# Rough placement and setup timing of lm_regs, with no clock tree or routing.
set out $::env(TIMING_DIR)
set platform $::env(FLOW_HOME)/platforms/asap7

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [glob $out/lib/*.lib] {
  read_liberty $lib
}
read_verilog $out/lm_regs_netlist.v
link_design lm_regs

# CONSTRAINTS
# Ports are taken as flops next to the block. The reset tree is built
# separately in a real flow, so reset is left out.
create_clock -name clk -period 1876 [get_ports clk]
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk [all_outputs]
set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_false_path -from [get_ports rst_n]

# REPORTS
proc report_group {title pattern} {
  set pins {}
  foreach cell [all_registers -cells] {
    if {[string match $pattern [get_full_name $cell]]} {
      lappend pins [get_pins -of_objects $cell -filter "direction == input && name == D"]
    }
  }
  puts "GROUP $title, [llength $pins] flops"
  if {[llength $pins] > 0} {
    report_checks -path_delay max -to $pins -format full -fields {fanout} -digits 1
  }
}

proc report_all {stage} {
  puts "STAGE $stage"
  report_group "check pipeline" "*u_check.*"
  report_group "shadow set" "*u_cfg.shadow_q*"
  report_group "active set" "*u_cfg.active_*"
  report_group "read data" "*u_apb.prdata_q*"
  report_group "counters" "*u_count.*"
  report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end
  report_wns
  report_tns
  report_design_area
}

# PLACEMENT
source $platform/setRC.tcl
initialize_floorplan -utilization 45 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $platform/openRoad/make_tracks.tcl
place_pins -hor_layers {M4 M6} -ver_layers {M5 M7} -min_distance 1 -min_distance_in_tracks
global_placement -density 0.55

# BUFFERING AND REPAIR
estimate_parasitics -placement
repair_design
estimate_parasitics -placement
report_all "after repair_design"
repair_timing -setup -skip_pin_swap -max_passes 200
estimate_parasitics -placement
report_all "after repair_timing"
