# The macro placer set these macros side by side with their pin edges a few um apart, and
# the router could not reach all of the pins. They are placed here back to back in pairs,
# every pin edge facing a channel of standard cells, with room above and below for the
# unit's pins.

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
foreach name {BDC_MACRO_MARGIN BDC_MACRO_GAP} {
  if {![info exists ::env($name)]} {
    error "bdc_macro_place: $name is not set"
  }
}
set margin [expr {round($::env(BDC_MACRO_MARGIN) * $dbu)}]
set gap [expr {round($::env(BDC_MACRO_GAP) * $dbu)}]
set keepout 0
if {[info exists ::env(BDC_MACRO_PIN_KEEPOUT)]} {
  set keepout [expr {round($::env(BDC_MACRO_PIN_KEEPOUT) * $dbu)}]
}
set m5 [$tech findLayer M5]
set via_keepout -1
if {[info exists ::env(BDC_MACRO_VIA_KEEPOUT)] && $::env(BDC_MACRO_VIA_KEEPOUT) ne ""} {
  set via_keepout [expr {round($::env(BDC_MACRO_VIA_KEEPOUT) * $dbu)}]
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
if {$count == 0} {
  error "bdc_macro_place: no macro in the design"
}

set width 0
set height 0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set width [expr {max($width, [$master getWidth])}]
  set height [expr {max($height, [$master getHeight])}]
}

# centre of the first M4 signal pin of a master
proc bdc_pin_centre {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] eq "M4"} {
          return [list [expr {([$box xMin] + [$box xMax]) / 2}] \
            [expr {([$box yMin] + [$box yMax]) / 2}]]
        }
      }
    }
  }
  error "bdc_macro_place: no M4 signal pin on [$master getName]"
}

# nearest x of an M4 supply shape of a master, the pin edge being at x = 0
proc bdc_rail_start {master} {
  set start [$master getWidth]
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] eq "M4"} {
          set start [expr {min($start, [$box xMin])}]
        }
      }
    }
  }
  return $start
}

# x extent of the first M4 signal pin of a master
proc bdc_pin_span {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] eq "M4"} {
          return [list [$box xMin] [$box xMax]]
        }
      }
    }
  }
  error "bdc_macro_place: no M4 signal pin on [$master getName]"
}

# whether a line of a track pattern falls within low to high
proc bdc_line_within {low high origin pitch} {
  set steps [expr {int(ceil(double($low - $origin) / $pitch))}]
  return [expr {$origin + $steps * $pitch <= $high}]
}

# lowest position from value up at which a pin offset by offset sits on a track
proc bdc_snap {value offset origin pitch} {
  set steps [expr {int(ceil(double($value + $offset - $origin) / $pitch))}]
  return [expr {$origin + $steps * $pitch - $offset}]
}

# grid
set core_width [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]
set pairs [expr {($count + 1) / 2}]
set rows [expr {($core_height - 2 * $margin) / ($height + $gap)}]
if {$rows < 1} {
  error "bdc_macro_place: core of [expr {$core_height / $dbu}] um holds no row of macros"
}
set columns [expr {($pairs + $rows - 1) / $rows}]
set rows [expr {($pairs + $columns - 1) / $columns}]
set channel [expr {($core_width - (2 * $width + $gap) * $columns) / ($columns + 1)}]
if {$channel < 10 * $dbu} {
  error "bdc_macro_place: channels of [expr {double($channel) / $dbu}] um between macro columns"
}

# The supply rails of these macros on M4 end 24 nm from the signal pins, so a via dropped
# onto a pin from M5 collides with them. Each pin is centred on an M4 track and halfway
# between two M5 tracks, where the router reaches it along M4 from the channel.
lassign [[$block findTrackGrid [$tech findLayer M4]] getGridPatternY 0] row_origin - row_pitch
lassign [[$block findTrackGrid [$tech findLayer M5]] getGridPatternX 0] column_origin - column_pitch
set column_origin [expr {$column_origin + $column_pitch / 2}]

# Where a pin lies level with a supply rail, a via dropped from M5 onto the pin's wire
# between the pin and the rail, or just outside the pin edge, leaves the wire too near the
# rail or shorted to it. A V4 obstruction from the keep-out outside the pin edge to the
# start of the rails makes the router reach the pin along M4 alone.
proc bdc_via_keepout {block inst side keepout} {
  set inner [bdc_rail_start [$inst getMaster]]
  set box [$inst getBBox]
  if {$side eq "MY"} {
    set x_min [expr {[$box xMax] - $inner}]
    set x_max [expr {[$box xMax] + $keepout}]
  } else {
    set x_min [expr {[$box xMin] - $keepout}]
    set x_max [expr {[$box xMin] + $inner}]
  }
  set cut [[[ord::get_db] getTech] findLayer V4]
  odb::dbObstruction_create $block $cut $x_min [$box yMin] $x_max [$box yMax]
}

# The router took a line of the cross pattern of M4 that fell inside a pin, near its
# inner end, as the access point of that pin, and left spacing faults at every such pin
# edge. Where BDC_MACRO_CLEAR_PINS is set, a macro moves on by M5 tracks until its pins
# hold no such line.
set clear_pins [expr {[info exists ::env(BDC_MACRO_CLEAR_PINS)] && $::env(BDC_MACRO_CLEAR_PINS)}]
if {$clear_pins} {
  lassign [[$block findTrackGrid [$tech findLayer M4]] getGridPatternX 0] cross_origin - cross_pitch
}

set bottom [expr {[$core yMin] + ($core_height - $rows * ($height + $gap)) / 2}]
set index 0
for {set column 0} {$column < $columns} {incr column} {
  set left [expr {[$core xMin] + $channel * ($column + 1) + (2 * $width + $gap) * $column}]
  set next_y $bottom
  for {set row 0} {$row < $rows} {incr row} {
    set x $left
    set top $next_y
    foreach side {R0 MY} {
      if {$index >= $count} {
        break
      }
      set inst [lindex $macros $index 1]
      set master [$inst getMaster]
      lassign [bdc_pin_centre $master] pin_x pin_y
      if {$side eq "MY"} {
        set pin_x [expr {[$master getWidth] - $pin_x}]
      }
      set x [bdc_snap $x $pin_x $column_origin $column_pitch]
      if {$clear_pins} {
        lassign [bdc_pin_span $master] pin_low pin_high
        if {$side eq "MY"} {
          lassign [list [expr {[$master getWidth] - $pin_high}] [expr {[$master getWidth] - $pin_low}]] \
            pin_low pin_high
        }
        set moves 0
        while {[bdc_line_within [expr {$x + $pin_low}] [expr {$x + $pin_high}] $cross_origin \
                  $cross_pitch]} {
          if {[incr moves] > 3} {
            error "bdc_macro_place: no M5 track leaves the pins of [$inst getName] clear"
          }
          set x [expr {$x + $column_pitch}]
        }
      }
      set y [bdc_snap $next_y $pin_y $row_origin $row_pitch]
      set top [expr {max($top, $y + [$master getHeight] + $gap)}]
      $inst setOrient $side
      $inst setLocation $x $y
      $inst setPlacementStatus FIRM

      # M5 keepout over the pin edge
      if {$keepout > 0} {
        set edge [expr {$x + $pin_x}]
        odb::dbObstruction_create $block $m5 [expr {$edge - $keepout}] $y \
          [expr {$edge + $keepout}] [expr {$y + [$master getHeight]}]
      }
      if {$via_keepout >= 0} {
        bdc_via_keepout $block $inst $side $via_keepout
      }
      set x [expr {$x + [$master getWidth] + $gap}]
      incr index
    }
    set next_y $top
  }
  if {$next_y > [$core yMax]} {
    error "bdc_macro_place: column $column ends above the core"
  }
}
puts "bdc_macro_place: $count macros in $columns columns of $rows pairs,\
  channels of [expr {double($channel) / $dbu}] um"
if {$keepout > 0} {
  puts "bdc_macro_place: M5 kept [expr {double($keepout) / $dbu}] um clear on each side of the pin edges"
}
if {$via_keepout >= 0} {
  puts "bdc_macro_place: no V4 within [expr {double($via_keepout) / $dbu}] um outside a pin\
    edge, nor between the pins and the rails"
}
