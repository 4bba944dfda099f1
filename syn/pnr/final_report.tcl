# Slack at each corner, size and unrouted nets, for the layout report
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
close $channel

report_design_area >> $layout_report
