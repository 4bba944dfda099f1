# Libraries and sources of the design, read alike by synth.tcl and unit_ref.tcl
#
# After this file, cell_libs and macro_libs hold the Liberty files that were
# read and sources the RTL files in file list order.

# RTL_LISTS names other file lists, as for the self-test of the equivalence steps
set rtl_lists [expr {[info exists env(RTL_LISTS)] ? $env(RTL_LISTS) : {rtl/ank_mimo_s.f rtl/ank_mimo_j.f}}]
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM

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

set macro_libs {}
set macro_names {}
foreach model [read_lines rtl/macros.f] {
  if {[string trim $model] eq ""} {
    continue
  }
  set name [file rootname [file tail $model]]
  lappend macro_names $name
  lappend macro_libs $lib_dir/$name.lib
}
read_liberty $macro_libs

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
