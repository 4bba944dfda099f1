# Synthesis of one module at the ASAP7 slow corner
#   gatesyn tools/synth.tcl TOP OUT_DIR [PARAM=VALUE ..]
# With SYNTH_LAYOUT=1 the netlist is built for the layout flow and eqcheck,
# with the modules of SYNTH_KEEP_MODULES and SYNTH_SHARED_MODULES kept.
# SYNTH_SPLIT_SDC names constraints that are read after the release ones, as
# the split runs across unit boundaries do.

lassign $argv top out_dir
set params [lrange $argv 2 end]

set sdc_file syn/ank.sdc
set threads [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 2}]
set for_layout [expr {[info exists env(SYNTH_LAYOUT)] && $env(SYNTH_LAYOUT) eq "1"}]
set units [expr {[info exists env(SYNTH_KEEP_MODULES)] ? $env(SYNTH_KEEP_MODULES) : ""}]
set shared [expr {[info exists env(SYNTH_SHARED_MODULES)] ? $env(SYNTH_SHARED_MODULES) : ""}]
set split_sdc [expr {[info exists env(SYNTH_SPLIT_SDC)] ? $env(SYNTH_SPLIT_SDC) : ""}]

file mkdir $out_dir
set_thread_count $threads
source [file join [file dirname [info script]] design_inputs.tcl]

set read_options [list -top $top]
foreach assignment $params {
  lappend read_options -parameter $assignment
}

# Layout netlist
#
# Registers keep the polarity of the source so that eqcheck can pair them, and
# the flow gets real tie cells and port buffers because it reads the netlist as
# it stands.
#
# The units of SYNTH_KEEP_MODULES stay modules with the ports of the text, each
# built in place with the times of the whole block, so that eq_units.py can
# prove each one against its own RTL. Those of SYNTH_SHARED_MODULES are built
# once for all their places, so a unit that repeats needs few proofs. Nothing
# crosses their borders, so constants and unread outputs at a unit's ports
# keep their logic.
if {$for_layout} {
  set_design_rules -same_polarity -keep_tap_names
  set_tie_cells -per_port -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
  set_port_buffer BUFx2_ASAP7_75t_R
  if {[llength $units] > 0} {
    set_keep_hierarchy -in_place {*}$units
  }
  if {[llength $shared] > 0} {
    set_keep_hierarchy -ports {*}$shared
  }
}

read_rtl {*}$read_options $sources
set_reset_inputs i_rst_n

read_sdc $sdc_file
if {$split_sdc ne ""} {
  read_sdc $split_sdc
}

# Reset timing
#
# The estimate buffers the reset net as layout will, so we lift the false path
# from i_rst_n before synthesize. Lifted after it, the reset would reach
# report_checks but not the estimate or FLOW-040. The layout netlist keeps the
# exception, and the layout flow lifts it at clock tree synthesis.
if {!$for_layout} {
  unset_path_exceptions -from [get_ports i_rst_n]
}

# The stages guide the proof of a block that is taken whole. They follow the
# flat design, so they are of no use to the proof of a kept unit.
if {$for_layout && [llength $units] + [llength $shared] == 0} {
  synthesize -effort medium -stages $out_dir/stages
} else {
  synthesize -effort medium
}

# Reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 1 > $out_dir/worst_path.txt
report_checks -path_count 20 -format end > $out_dir/worst_ends.txt

# Worst reset paths, into registers and to outputs
proc reset_heading {report title} {
  set channel [open $report a]
  puts $channel "== $title"
  close $channel
}

if {!$for_layout} {
  set reset_report $out_dir/reset.txt
  set reset_port [get_ports i_rst_n]
  close [open $reset_report w]
  reset_heading $reset_report "from i_rst_n"
  report_checks -from $reset_port >> $reset_report
  reset_heading $reset_report "from i_rst_n to outputs"
  report_checks -from $reset_port -to [all_outputs] >> $reset_report
  reset_heading $reset_report "ends from i_rst_n"
  report_checks -from $reset_port -path_count 20 -format end >> $reset_report
  reset_heading $reset_report "ends from i_rst_n to outputs"
  report_checks -from $reset_port -to [all_outputs] -path_count 20 -format end >> $reset_report
}

# Worst slack at each port bus, by ideal clock, for the split runs
if {$split_sdc ne ""} {
  set port_slack [dict create]
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    set bus [regsub {\[\d+\]$} [get_full_name $port] ""]
    set slack [get_property $port slack_max]
    if {![dict exists $port_slack $bus] || $slack < [dict get $port_slack $bus]} {
      dict set port_slack $bus $slack
    }
  }
  set channel [open $out_dir/port_slack.txt w]
  dict for {bus slack} $port_slack {
    puts $channel [format "%-24s %s" $bus [expr {$slack > 1e29 ? "untimed" : [format %.0f $slack]}]]
  }
  close $channel
}

if {$for_layout} {
  write_netlist $out_dir/netlist_hier.v
  write_netlist -flat -paths $out_dir/netlist.v
} else {
  write_netlist $out_dir/netlist.v
}
