# Synthesis of one module at the ASAP7 slow corner
#   gatesyn tools/synth.tcl TOP OUT_DIR [PARAM=VALUE ..]
# With SYNTH_LAYOUT=1 the netlist is built for the layout flow and eqcheck.

lassign $argv top out_dir
set params [lrange $argv 2 end]

set rtl_lists {rtl/ank_mimo_s.f rtl/ank_mimo_j.f}
set sdc_file syn/ank.sdc
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set threads [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 2}]
set for_layout [expr {[info exists env(SYNTH_LAYOUT)] && $env(SYNTH_LAYOUT) eq "1"}]

file mkdir $out_dir
set_thread_count $threads

# Slow corner cells, then the macros
#
# The standard cells go first because the first library sets the time unit,
# and the macro libraries are in ns. The barred cells are those the layout
# flow bars on this platform.
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*]
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs

proc read_lines {path} {
  set channel [open $path]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

set macro_files {}
set macro_names {}
foreach model [read_lines rtl/macros.f] {
  if {[string trim $model] eq ""} {
    continue
  }
  set name [file rootname [file tail $model]]
  lappend macro_names $name
  lappend macro_files $lib_dir/$name.lib
}
read_liberty $macro_files

# Sources in file list order
proc list_files {path} {
  set files {}
  foreach line [read_lines $path] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend files {*}[list_files [string trim [string range $line 3 end]]]
    } else {
      lappend files $line
    }
  }
  return $files
}

# The macro models are left out, so the Liberty cells of the same names stand
# in for them as black boxes.
set sources {}
foreach rtl_list $rtl_lists {
  foreach path [list_files $rtl_list] {
    if {[file rootname [file tail $path]] ni $macro_names && $path ni $sources} {
      lappend sources $path
    }
  }
}

set read_options [list -top $top]
foreach assignment $params {
  lappend read_options -parameter $assignment
}
# Layout netlist
#
# Registers keep the polarity of the source so that eqcheck can pair them, and
# the flow gets real tie cells and port buffers because it reads the netlist as
# it stands.
if {$for_layout} {
  set_design_rules -same_polarity -keep_tap_names
  set_tie_cells -per_port -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
  set_port_buffer BUFx2_ASAP7_75t_R
}

read_rtl {*}$read_options $sources
set_reset_inputs i_rst_n

read_sdc $sdc_file
if {$for_layout} {
  write_reference -findings $out_dir/reference.found $out_dir/reference.v
  synthesize -effort medium -stages $out_dir/stages
} else {
  synthesize -effort medium
}

# Reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_estimate -path_count 1 > $out_dir/estimate.txt
report_checks -path_count 1 > $out_dir/worst_path.txt
report_checks -path_count 20 -format end > $out_dir/worst_ends.txt
write_netlist $out_dir/netlist.v
