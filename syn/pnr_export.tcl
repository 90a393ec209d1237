foreach var {EXPORT_LIBS EXPORT_ODB EXPORT_SDC EXPORT_RC EXPORT_PARASITICS EXPORT_OUT} {
  if {![info exists ::env($var)] || $::env($var) eq ""} {
    puts "pnr export: $var is not set"
    exit 1
  }
}
set out $::env(EXPORT_OUT)
file mkdir $out

foreach lib $::env(EXPORT_LIBS) {
  read_liberty $lib
}
read_db $::env(EXPORT_ODB)
read_sdc $::env(EXPORT_SDC)
source $::env(EXPORT_RC)

# ESTIMATED PARASITICS
# A stage before detailed routing has no extracted parasitics, so they are
# estimated from the placement or the global route and written as SPEF. The
# corner timing then runs on the same netlist and SPEF inputs as after routing.
estimate_parasitics -$::env(EXPORT_PARASITICS) -spef_file $out/parasitics.spef
write_verilog $out/netlist.v
puts "pnr export: netlist and parasitics written to $out"
exit 0
