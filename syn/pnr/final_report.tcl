# Slack at each corner, size, unrouted nets, clocks and constraint checks, for the
# layout report
set layout_report $::env(REPORTS_DIR)/6_layout.rpt
set channel [open $layout_report w]

# Slacks in ps
proc picoseconds {seconds} {
  return [format "%.1f" [expr {$seconds * 1e12}]]
}

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $channel "corner $corner"
  puts $channel "setup slack [picoseconds [sta::worst_slack_scene $scene max]]"
  puts $channel "setup tns [picoseconds [sta::total_negative_slack_scene_cmd $scene max]]"
  puts $channel "hold slack [picoseconds [sta::worst_slack_scene $scene min]]"
}

# Cells without fillers and taps
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] ni {CORE_SPACER CORE_WELLTAP}} {
    incr cells
  }
}
puts $channel "cells $cells"

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted nets $unrouted"

# Clocks as timed
foreach clock [all_clocks] {
  set sources [llength [get_property $clock sources]]
  puts $channel "clock [get_name $clock] period [get_property $clock period] sources $sources"
}

# Ports without delays, registers without a clock, ends without a check and
# loops, each of which the slacks above would pass over
set check_report $::env(REPORTS_DIR)/6_constraint_check.rpt
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints \
  -loops -multiple_clock -generated_clocks > $check_report
set check_channel [open $check_report]
set warnings 0
foreach line [split [read $check_channel] "\n"] {
  if {[string match "Warning*" $line]} {
    incr warnings
  }
}
close $check_channel
puts $channel "constraint warnings $warnings"
close $channel

# Constraints as timed, for the report's check of exceptions and port delays
write_sdc -no_timestamp $::env(REPORTS_DIR)/6_layout.sdc

report_design_area >> $layout_report
