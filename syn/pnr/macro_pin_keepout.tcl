# Tracks over a macro's pin edge closed to the router, run before the detailed route

# The pin column of such a macro sits halfway between two tracks of the
# layer above (macro_pin_tracks.tcl), so the nearest track over the macro
# lies half a pitch from the pin centre, just behind the pin edge. Where a
# net runs along the macro and the tracks outside the edge are taken, the
# router enters the pin from that track, and the via's landing reaches the
# supply strap that begins one track behind the pin. We cover each track
# between the pin column and the macro's own obstruction with an obstruction
# one wire wide, so that the router must leave the pin outwards.

set block [ord::get_db_block]
set keepout_masters $::env(MACRO_PIN_KEEPOUT)

# Box of a shape of the master, placed as the instance is
proc keepout_place_box {inst x0 y0 x1 y1} {
  set box [$inst getBBox]
  switch [$inst getOrient] {
    R0 { return [list [expr {[$box xMin] + $x0}] [expr {[$box yMin] + $y0}] [expr {[$box xMin] + $x1}] [expr {[$box yMin] + $y1}]] }
    MX { return [list [expr {[$box xMin] + $x0}] [expr {[$box yMax] - $y1}] [expr {[$box xMin] + $x1}] [expr {[$box yMax] - $y0}]] }
    MY { return [list [expr {[$box xMax] - $x1}] [expr {[$box yMin] + $y0}] [expr {[$box xMax] - $x0}] [expr {[$box yMin] + $y1}]] }
    R180 { return [list [expr {[$box xMax] - $x1}] [expr {[$box yMax] - $y1}] [expr {[$box xMax] - $x0}] [expr {[$box yMax] - $y0}]] }
  }
  return {}
}

# Spans along a track box that supply wires on the layer cover
proc keepout_supply_spans {layer axis low high along_low along_high} {
  set spans {}
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach swire [$net getSWires] {
      foreach wire [$swire getWires] {
        if {[$wire isVia] || [[$wire getTechLayer] getName] ne [$layer getName]} {
          continue
        }
        if {$axis eq "x"} {
          set across_low [$wire xMin]
          set across_high [$wire xMax]
          set span [list [$wire yMin] [$wire yMax]]
        } else {
          set across_low [$wire yMin]
          set across_high [$wire yMax]
          set span [list [$wire xMin] [$wire xMax]]
        }
        lassign $span span_low span_high
        if {$across_high <= $low || $across_low >= $high || $span_high <= $along_low || $span_low >= $along_high} {
          continue
        }
        lappend spans $span
      }
    }
  }
  return $spans
}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || [$master getName] ni $keepout_masters} {
    continue
  }
  set name [$inst getName]
  if {[$inst getOrient] ni {R0 MX MY R180}} {
    puts "macro_pin_keepout: $name is turned [$inst getOrient], left open"
    continue
  }

  # Pin column: every signal pin shape on the first routing layer found
  set pin_layer NULL
  set column {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        set layer [$shape getTechLayer]
        if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
          continue
        }
        if {$pin_layer eq "NULL"} {
          set pin_layer $layer
        }
        if {[$layer getName] ne [$pin_layer getName]} {
          continue
        }
        set placed [keepout_place_box $inst [$shape xMin] [$shape yMin] [$shape xMax] [$shape yMax]]
        if {$column eq {}} {
          set column $placed
        } else {
          lassign $column cx0 cy0 cx1 cy1
          lassign $placed px0 py0 px1 py1
          set column [list [expr {min($cx0, $px0)}] [expr {min($cy0, $py0)}] [expr {max($cx1, $px1)}] [expr {max($cy1, $py1)}]]
        }
      }
    }
  }
  if {$pin_layer eq "NULL"} {
    puts "macro_pin_keepout: $name has no signal pin on a routing layer, left open"
    continue
  }
  set cut [$pin_layer getUpperLayer]
  if {$cut eq "NULL" || [$cut getUpperLayer] eq "NULL"} {
    puts "macro_pin_keepout: $name has no layer above its pins, left open"
    continue
  }
  set upper [$cut getUpperLayer]
  set grid [$block findTrackGrid $upper]
  set width [$upper getWidth]

  # A horizontal pin layer puts the column on a left or right edge and the
  # tracks above run along it, so x is the axis across the column
  set box [$inst getBBox]
  lassign $column cx0 cy0 cx1 cy1
  if {[$pin_layer getDirection] eq "HORIZONTAL"} {
    if {$grid eq "NULL" || [$grid getNumGridPatternsX] == 0} {
      puts "macro_pin_keepout: $name has no [$upper getName] tracks across its pins, left open"
      continue
    }
    lassign [$grid getGridPatternX 0] origin count step
    set low_edge [$box xMin]
    set high_edge [$box xMax]
    set column_low $cx0
    set column_high $cx1
    set along_low [$box yMin]
    set along_high [$box yMax]
    set axis x
  } else {
    if {$grid eq "NULL" || [$grid getNumGridPatternsY] == 0} {
      puts "macro_pin_keepout: $name has no [$upper getName] tracks across its pins, left open"
      continue
    }
    lassign [$grid getGridPatternY 0] origin count step
    set low_edge [$box yMin]
    set high_edge [$box yMax]
    set column_low $cy0
    set column_high $cy1
    set along_low [$box xMin]
    set along_high [$box xMax]
    set axis y
  }
  if {$column_low == $low_edge} {
    set inner $column_high
    set inward 1
  } elseif {$column_high == $high_edge} {
    set inner $column_low
    set inward -1
  } else {
    puts "macro_pin_keepout: $name has its pins off the macro edge, left open"
    continue
  }

  # Nearest edge of the macro's own obstruction on the pin layer, inwards
  set wall {}
  foreach obstruction [$master getObstructions] {
    set layer [$obstruction getTechLayer]
    if {$layer eq "NULL" || [$layer getName] ne [$pin_layer getName]} {
      continue
    }
    lassign [keepout_place_box $inst [$obstruction xMin] [$obstruction yMin] [$obstruction xMax] [$obstruction yMax]] ox0 oy0 ox1 oy1
    if {$axis eq "x"} {
      set near [expr {$inward > 0 ? $ox0 : $ox1}]
    } else {
      set near [expr {$inward > 0 ? $oy0 : $oy1}]
    }
    if {($near - $inner) * $inward <= 0} {
      continue
    }
    if {$wall eq {} || ($near - $wall) * $inward < 0} {
      set wall $near
    }
  }
  if {$wall eq {}} {
    puts "macro_pin_keepout: $name has no [$pin_layer getName] obstruction behind its pins, left open"
    continue
  }

  # Every track strictly between the pin column and that obstruction. A
  # supply stripe that lies on a track already closes it, so the obstruction
  # is left out where it would overlap one.
  set closed {}
  set first [expr {min($inner, $wall)}]
  set last [expr {max($inner, $wall)}]
  set track [expr {$origin + (($first - $origin) / $step) * $step}]
  while {$track <= $first} {
    incr track $step
  }
  for {} {$track < $last} {incr track $step} {
    set low [expr {$track - $width / 2}]
    set high [expr {$low + $width}]
    set open [list [list $along_low $along_high]]
    foreach stripe [keepout_supply_spans $upper $axis $low $high $along_low $along_high] {
      lassign $stripe stripe_low stripe_high
      set rest {}
      foreach span $open {
        lassign $span span_low span_high
        if {$stripe_low > $span_low} {
          lappend rest [list $span_low [expr {min($span_high, $stripe_low)}]]
        }
        if {$stripe_high < $span_high} {
          lappend rest [list [expr {max($span_low, $stripe_high)}] $span_high]
        }
      }
      set open $rest
    }
    foreach span $open {
      lassign $span span_low span_high
      if {$span_high <= $span_low} {
        continue
      }
      if {$axis eq "x"} {
        odb::dbObstruction_create $block $upper $low $span_low $high $span_high
      } else {
        odb::dbObstruction_create $block $upper $span_low $low $span_high $high
      }
    }
    if {$open eq {}} {
      lappend closed "$track (stripe)"
    } else {
      lappend closed $track
    }
  }
  puts "macro_pin_keepout: $name [$upper getName] tracks at $axis = [join $closed {, }] closed behind the pin edge at $inner"
}
