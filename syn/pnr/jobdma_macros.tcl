# Macro placement of ank_jobdma
#
# The register files have all their pins in one column on a long side, and
# their M4 supply straps end 0.024 um inside that column. Where a track runs
# over the pin column or its outer edge, the router takes the pins with a
# via or a wire end that reaches past the pin towards a strap, a spacing
# fault that it cannot mend because both shapes are fixed. Whether it does
# depends on where the pin column falls on the M3 and M5 track grids, which
# repeat every 0.144 um. In trials the columns routed clean with the outer
# pin edge at 0.132 um past a multiple of 0.144 um from the die origin, in
# either orientation, and the left-facing ones failed at 0.036 um, so every
# column is put at 0.132 um. The pins also sit on tracks of their own layer.
#
# Each buffer's macros go into two columns back to back, the left one with
# its pins to the left and the right one with its pins to the right, and the
# pairs are spread evenly across the core, so every pin side faces a wide
# channel of cells and none faces the die edge or the back of another macro.

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

set back_gap [expr {round(0.54 * $dbu)}]
set stack_gap [expr {round(1.08 * $dbu)}]
set channel_min [expr {round(10.0 * $dbu)}]
set column_period [expr {round(0.144 * $dbu)}]
set column_phase [expr {round(0.132 * $dbu)}]

# Macros of each buffer, in column order
set buffers [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {^(.*)\.u_ram\..*g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]} $name -> buffer row column]} {
    error "macro $name is not in a RAM wrapper"
  }
  dict lappend buffers $buffer [list [expr {$row * 100 + $column}] $inst]
}

# Outer edge of a master's signal pin column, the centre of a pin and the
# layer of the pins
proc pin_column {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL"} {
          return [list [$box xMin] [expr {([$box yMin] + [$box yMax]) / 2}] $layer]
        }
      }
    }
  }
  error "master [$master getName] has no signal pin"
}

# Track grid of a layer as origin and step
proc track_pattern {layer axis} {
  set grid [$::block findTrackGrid $layer]
  if {$grid eq "NULL"} {
    error "no tracks on [$layer getName]"
  }
  if {$axis eq "x"} {
    lassign [$grid getGridPatternX 0] origin count step
  } else {
    lassign [$grid getGridPatternY 0] origin count step
  }
  return [list $origin $step]
}

# Nearest value to coordinate such that coordinate + offset - origin is
# phase modulo step
proc align {coordinate offset pattern phase} {
  lassign $pattern origin step
  set error [expr {($coordinate + $offset - $origin - $phase) % $step}]
  if {$error > $step / 2} {
    return [expr {$coordinate - $error + $step}]
  }
  return [expr {$coordinate - $error}]
}

set buffer_names [lsort [dict keys $buffers]]
set pair_count [llength $buffer_names]

# Widest macro sets the column pitch
set column_width 0
foreach buffer $buffer_names {
  foreach entry [dict get $buffers $buffer] {
    set column_width [expr {max($column_width, [[[lindex $entry 1] getMaster] getWidth])}]
  }
}

set core_width [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]
set pair_width [expr {2 * $column_width + $back_gap}]
set channel [expr {($core_width - $pair_count * $pair_width) / ($pair_count + 1)}]
if {$channel < $channel_min} {
  error "channels of [format %.1f [expr {double($channel) / $dbu}]] um between the macro pairs are too narrow"
}

# One pair of columns per buffer
set pair_x [$core xMin]
foreach buffer $buffer_names {
  set pair_x [expr {$pair_x + $channel}]
  set macros {}
  foreach entry [lsort -integer -index 0 [dict get $buffers $buffer]] {
    lappend macros [lindex $entry 1]
  }
  set half [expr {([llength $macros] + 1) / 2}]
  set columns [list [lrange $macros 0 [expr {$half - 1}]] [lrange $macros $half end]]

  foreach column $columns side {left right} {
    # Stack centred in the core
    set stack_height [expr {-$stack_gap}]
    foreach inst $column {
      set stack_height [expr {$stack_height + [[$inst getMaster] getHeight] + $stack_gap}]
    }
    set y [expr {[$core yMin] + ($core_height - $stack_height) / 2}]

    foreach inst $column {
      set master [$inst getMaster]
      lassign [pin_column $master] pin_edge pin_y pin_layer
      set along [track_pattern $pin_layer y]

      if {$side eq "left"} {
        set orientation R0
        set x [align $pair_x $pin_edge [list 0 $column_period] $column_phase]
      } else {
        set orientation MY
        set x [expr {$pair_x + $column_width + $back_gap}]
        set x [align $x [expr {[$master getWidth] - $pin_edge}] [list 0 $column_period] $column_phase]
      }
      set y_placed [align $y $pin_y $along 0]

      place_macro -macro_name [$inst getName] \
        -location [list [expr {double($x) / $dbu}] [expr {double($y_placed) / $dbu}]] \
        -orientation $orientation -exact
      set y [expr {$y + [$master getHeight] + $stack_gap}]
    }
  }
  set pair_x [expr {$pair_x + $pair_width}]
}
