# Synthesis of the self-test design with the layout settings of synth.tcl
#   gatesyn tools/eq_selftest/synth.tcl OUT_DIR

set out_dir [lindex $argv 0]
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out_dir

set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*]
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs
read_liberty $lib_dir/fakeram7_256x32.lib

set_design_rules -same_polarity -keep_tap_names
read_rtl -top eq_selftest tools/eq_selftest/eq_selftest.sv
set_reset_inputs i_rst_n
write_reference -findings $out_dir/reference.found $out_dir/reference.v
synthesize -effort medium -stages $out_dir/stages
write_netlist $out_dir/netlist.v
