# Elaborate the whole block and fail on latches, loops, undriven or multiply driven nets.
yosys -import

set defs {}
if {[info exists ::env(DEFS)]} {
  foreach d [split [string trim $::env(DEFS)]] {
    if {$d ne ""} { lappend defs $d }
  }
}
set file_list rtl/lm_top.f
if {[info exists ::env(RTL_F)] && $::env(RTL_F) ne ""} {
  set file_list $::env(RTL_F)
}
set files {}
set fh [open $file_list r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} { continue }
  lappend files $line
}
close $fh

# The clock-gate latch is the one intended latch. Its synthesis view is the
# library cell, so elaboration reads it as a black box.
set files [lsearch -all -inline -not -exact $files rtl/lib/lm_clk_gate.sv]
yosys read_slang {*}$defs --top lm_top {*}$files syn/lm_clk_gate_bb.sv
yosys hierarchy -check -top lm_top
yosys proc
yosys flatten

# Latches, loops and undriven nets are checked before any cleanup, because
# opt_clean deletes logic that reaches no output and would hide them.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert

# UNDRIVEN NETS
# read_slang drives an unassigned variable or output with x through a $buf,
# which check does not report, so those buffers are found in a dump.
set dump_channel [file tempfile dump_path elab_buf.il]
close $dump_channel
yosys tee -q -o $dump_path dump t:\$buf
set fh [open $dump_path r]
set dump [read $fh]
close $fh
file delete $dump_path
set undriven {}
set source ""
foreach line [split $dump "\n"] {
  regexp {^\s*connect \\A (.*)$} $line -> source
  if {[regexp {^\s*connect \\Y (.*)$} $line -> sink] && [regexp {'[01]*x} $source]} {
    lappend undriven $sink
  }
}
if {[llength $undriven] > 0} {
  error "undriven nets: [join $undriven {, }]"
}

# INITIAL VALUES
# Checked after cleanup, so the dead register that read_slang makes for a
# static variable declared inside a loop is not reported.
yosys opt_clean
yosys check -assert -noinit
