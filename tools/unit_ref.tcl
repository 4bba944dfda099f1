# Equivalence reference of one module, with the given modules left as boxes
#   gatesyn tools/unit_ref.tcl MODULE OUT_FILE BOX_MODULES [PARAM=VALUE ..]
#
# BOX_MODULES is one word with the names parted by blanks. A box gets one name
# for each set of parameters (box__hash), and OUT_FILE.boxes gives its ports
# and, in a comment, the module and parameters behind that name.

lassign $argv top out boxes
set params [lrange $argv 3 end]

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

read_rtl {*}$read_options $sources
write_reference -findings $out.found $out
