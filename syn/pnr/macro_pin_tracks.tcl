# Macro pin columns kept between the tracks of the layer above, run after macro placement

# The router enters a macro pin that lies on a track of the next layer up
# with a via in the pin, and takes the wire out on that layer. The via's
# landing metal is wider than the pin. In fakeregfile_128x64 the M4 supply
# straps start one track (48 nm) behind the pin edge, so that landing metal
# comes within spacing of the strap beside each such pin, and the router
# cannot mend it. We move each macro by less than half a pitch so that the
# centre of its pin column sits halfway between two tracks of the layer
# above. The router then leaves a pin sideways on the pin layer and puts
# its via outside the macro, as it already did wherever a macro had landed
# off the tracks. Where the tracks outside are taken it can still use the
# first track behind the pin edge, which macro_pin_keepout.tcl closes in
# the units that list the macro.

set block [ord::get_db_block]

proc macro_pin_offset {inst} {
  set block [ord::get_db_block]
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
        set cut [$layer getUpperLayer]
        if {$cut eq "NULL" || [$cut getUpperLayer] eq "NULL"} {
          continue
        }
        set grid [$block findTrackGrid [$cut getUpperLayer]]
        if {$grid eq "NULL"} {
          continue
        }
        set box [$iterm getBBox]

        # Horizontal pin layer: the tracks above run up the die, so x moves
        if {[$layer getDirection] eq "HORIZONTAL"} {
          if {[$grid getNumGridPatternsX] == 0} {
            continue
          }
          lassign [$grid getGridPatternX 0] origin count step
          set centre [expr {([$box xMin] + [$box xMax]) / 2}]
          set along x
        } else {
          if {[$grid getNumGridPatternsY] == 0} {
            continue
          }
          lassign [$grid getGridPatternY 0] origin count step
          set centre [expr {([$box yMin] + [$box yMax]) / 2}]
          set along y
        }
        set phase [expr {($centre - $origin) % $step}]
        return [list $along [expr {$step / 2 - $phase}] [[$cut getUpperLayer] getName]]
      }
    }
  }
  return {}
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set offset [macro_pin_offset $inst]
  if {$offset eq {}} {
    puts "macro_pin_tracks: [$inst getName] has no signal pin below a track grid, left in place"
    continue
  }
  lassign $offset along shift layer
  lassign [$inst getLocation] x y
  if {$along eq "x"} {
    incr x $shift
  } else {
    incr y $shift
  }

  # Placement status back as the macro placer left it
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation $x $y
  $inst setPlacementStatus $status
  puts "macro_pin_tracks: [$inst getName] moved $shift dbu in $along, pins halfway between $layer tracks"
}
