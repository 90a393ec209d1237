# Longest flop-to-flop path of lm_didt in two-input gates, with and without
# the 32-bit grant counters.
yosys -import

set defs {}
if {[info exists ::env(DEFS)]} {
  foreach d [split [string trim $::env(DEFS)]] {
    if {$d ne ""} { lappend defs $d }
  }
}
yosys read_slang {*}$defs --top lm_didt rtl/common/lm_pkg.sv rtl/didt/lm_didt_age.sv \
  rtl/didt/lm_didt_bucket.sv rtl/didt/lm_didt_rail.sv rtl/didt/lm_didt.sv
yosys synth -top lm_didt -flatten
yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX -D 100
yosys ltp -noff
yosys select -set counters w:*grants_q %ci1 t:*DFF* %i
yosys delete @counters
yosys opt_clean
yosys ltp -noff
