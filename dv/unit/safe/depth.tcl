# Longest flop-to-flop path of lm_safe in two-input gates.
yosys -import

set defs {}
if {[info exists ::env(DEFS)]} {
  foreach d [split [string trim $::env(DEFS)]] {
    if {$d ne ""} { lappend defs $d }
  }
}
yosys read_slang {*}$defs --top lm_safe rtl/common/lm_pkg.sv rtl/lib/lm_first_set.sv \
  rtl/safe/lm_safe_record.sv rtl/safe/lm_safe_pick.sv rtl/safe/lm_safe_log.sv rtl/safe/lm_safe.sv
yosys synth -top lm_safe -flatten
yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX -D 100
yosys ltp -noff
