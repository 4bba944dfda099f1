# Gate netlist to AIGER for dsec, run by eq_step.py under yosys -c
#
# Cells come from their Liberty functions and macros stay boxes, whose input
# pins become outputs and output pins inputs, so that both netlists are compared
# at the macro pins. Every register starts at 0.
yosys -import

set netlist $::env(GATE_AIG_NETLIST)
set top $::env(GATE_AIG_TOP)
set output $::env(GATE_AIG_OUT)

foreach library $::env(GATE_AIG_CELL_LIBS) {
  read_liberty -ignore_miss_func $library
}
foreach library $::env(GATE_AIG_MACRO_LIBS) {
  read_liberty -lib $library
}
read_verilog $netlist

# Tap, fill and decap cells have no function
delete $top/t:TAPCELL_* $top/t:FILLER* $top/t:DECAP*
hierarchy -check -top $top

# Macro pins as ports
expose -evert t:fakeram7_* t:fakeregfile_*

flatten
setundef -undriven -zero
setundef -init -zero
async2sync
dffunmap
opt_clean
aigmap
opt_clean
stat
write_aiger -zinit -symbols $output
