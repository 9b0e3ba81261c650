# Elaborate one top through read_slang; fail on any latch, combinational loop,
# multiply driven net or undriven bit. Environment: ELAB_TOP, ELAB_FLIST,
# ELAB_PARAMS (N=V,... or empty), ELAB_OUT (netlist written and scanned).
set gparams {}
foreach param [split $::env(ELAB_PARAMS) ,] {
  if {$param ne ""} { lappend gparams -G $param }
}
yosys read_slang -Irtl -f $::env(ELAB_FLIST) --top $::env(ELAB_TOP) {*}$gparams
yosys hierarchy -check -top $::env(ELAB_TOP)
yosys proc
yosys flatten
yosys opt_clean
# Multiple drivers, combinational loops, used wires without a driver, latches.
yosys check -assert -nolatches
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr} \
  {t:$_DLATCH*} {t:$_SR_*}
# read_slang ties a bit that nothing assigns to a constant x, which check does
# not report: an x bit in a module-level connection is an undriven bit. (An x
# inside a cell is the value of an out-of-range index, not an undriven net.)
yosys write_rtlil $::env(ELAB_OUT)
set dump [open $::env(ELAB_OUT) r]
set undriven [lsearch -all -inline -regexp [split [read $dump] "\n"] \
  {^  connect .*[0-9]+'[01xz]*x}]
close $dump
if {[llength $undriven] > 0} {
  puts "ERROR: undriven bits in [llength $undriven] connections:"
  foreach line $undriven { puts "  [string trim $line]" }
  exit 1
}
puts "elab clean: $::env(ELAB_TOP) $::env(ELAB_PARAMS)"
