# Macro placement in back-to-back columns, for any block with RAM macros
#
# The RAM macros of this platform have all their pins in one column on a long
# side, and their M4 supply straps end 0.024 um inside that column. Where a
# track runs over the pin column or its outer edge, the router takes the pins
# with a via or a wire end that reaches past the pin towards a strap, a
# spacing fault that it cannot mend because both shapes are fixed. Whether it
# does depends on where the pin column falls on the M3 and M5 track grids,
# which repeat every 0.144 um. In trials on ank_jobdma the columns routed
# clean with the outer pin edge at 0.132 um past a multiple of 0.144 um from
# the die origin, in either orientation, and the left-facing ones failed at
# 0.036 um, so every column is put at 0.132 um. The pins also sit on tracks of
# their own layer.
#
# Each RAM's macros go into two columns back to back, the left one with its
# pins to the left and the right one with its pins to the right, so every pin
# side faces a wide channel of cells and none faces the die edge or the back
# of another macro. The pairs are spread evenly across the core in as few
# tiers as leave channels of at least channel_min, and the tiers evenly over
# its height.

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

set back_gap [expr {round(0.54 * $dbu)}]
set stack_gap [expr {round(1.08 * $dbu)}]
set channel_min [expr {round(10.0 * $dbu)}]
set column_period [expr {round(0.144 * $dbu)}]
set column_phase [expr {round(0.132 * $dbu)}]

# Macros of each RAM, in column order
set buffers [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {^(.*)\.g_macros\..*g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]} $name -> buffer row column]} {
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

# Two columns of one RAM, the first half of its macros on the left
proc split_columns {entries} {
  set macros {}
  foreach entry [lsort -integer -index 0 $entries] {
    lappend macros [lindex $entry 1]
  }
  set half [expr {([llength $macros] + 1) / 2}]
  return [list [lrange $macros 0 [expr {$half - 1}]] [lrange $macros $half end]]
}

proc stack_height {column} {
  set height [expr {-$::stack_gap}]
  foreach inst $column {
    set height [expr {$height + [[$inst getMaster] getHeight] + $::stack_gap}]
  }
  return $height
}

set core_width [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]

# Width and height of each pair, from its own widest and tallest column
set pairs {}
set total_width 0
foreach buffer [lsort [dict keys $buffers]] {
  set columns [split_columns [dict get $buffers $buffer]]
  set column_width 0
  set height 0
  foreach column $columns {
    foreach inst $column {
      set column_width [expr {max($column_width, [[$inst getMaster] getWidth])}]
    }
    set height [expr {max($height, [stack_height $column])}]
  }
  set width [expr {2 * $column_width + $back_gap}]
  lappend pairs [list $buffer $columns $column_width $width $height]
  set total_width [expr {$total_width + $width}]
}

# Pairs in order into tiers of about equal width: a pair goes to the tier in
# which its middle falls
proc split_tiers {pairs total_width tier_count} {
  set tiers [lrepeat $tier_count {}]
  set before 0
  foreach pair $pairs {
    set width [lindex $pair 3]
    set tier [expr {min($tier_count - 1, int(($before + $width / 2.0) * $tier_count / $total_width))}]
    lset tiers $tier [concat [lindex $tiers $tier] [list $pair]]
    set before [expr {$before + $width}]
  }
  return $tiers
}

# Fewest tiers whose channels are all wide enough
set layout {}
for {set tier_count 1} {$tier_count <= [llength $pairs]} {incr tier_count} {
  set tiers [split_tiers $pairs $total_width $tier_count]
  set band [expr {$core_height / $tier_count}]
  set fits 1
  foreach tier $tiers {
    set width 0
    set height 0
    foreach pair $tier {
      set width [expr {$width + [lindex $pair 3]}]
      set height [expr {max($height, [lindex $pair 4])}]
    }
    set channel [expr {($core_width - $width) / ([llength $tier] + 1)}]
    if {[llength $tier] == 0 || $channel < $channel_min || $band - $height < $channel_min} {
      set fits 0
      break
    }
  }
  if {$fits} {
    set layout $tiers
    break
  }
}
if {$layout eq {}} {
  error "the macros leave no channels of [expr {double($channel_min) / $dbu}] um in any number of tiers"
}
puts "macro_columns: [llength $pairs] RAMs in [llength $layout] tiers"

# One pair of columns per RAM, each column centred in its tier's band
set band [expr {$core_height / [llength $layout]}]
set band_y [$core yMin]
foreach tier $layout {
  set width 0
  foreach pair $tier {
    set width [expr {$width + [lindex $pair 3]}]
  }
  set channel [expr {($core_width - $width) / ([llength $tier] + 1)}]

  set pair_x [$core xMin]
  foreach pair $tier {
    lassign $pair buffer columns column_width pair_width
    set pair_x [expr {$pair_x + $channel}]

    foreach column $columns side {left right} {
      set y [expr {$band_y + ($band - [stack_height $column]) / 2}]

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
  set band_y [expr {$band_y + $band}]
}
