# Stages of one unit synthesized alone, as hints for its equivalence step
#   gatesyn tools/unit_stages.tcl MODULE OUT_DIR BOX_MODULES [PARAM=VALUE ..]
#
# The units below MODULE are boxes named by their parameters, as in the
# reference of unit_ref.tcl, so the stages lead from that reference to a
# netlist of the module alone. That netlist is not the one of the block, but
# its sums and products are built alike often enough to guide the search.

lassign $argv top out_dir boxes
set params [lrange $argv 3 end]

set threads [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 2}]
file mkdir $out_dir
set_thread_count $threads
source [file join [file dirname [info script]] design_inputs.tcl]

set read_options [list -top $top -boxes_by_parameters]
foreach box $boxes {
  if {$box ne $top} {
    lappend read_options -blackbox $box
  }
}
foreach assignment $params {
  lappend read_options -parameter $assignment
}

# Layout settings of synth.tcl
set_design_rules -same_polarity -keep_tap_names
set_tie_cells -per_port -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R

read_rtl {*}$read_options $sources
set_reset_inputs i_rst_n
read_sdc syn/ank.sdc
synthesize -effort medium -stages $out_dir/stages
report_cell_usage > $out_dir/cells.txt
