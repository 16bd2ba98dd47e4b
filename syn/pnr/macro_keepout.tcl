# The router can run M5 over a register file and drop a via onto one of its pins from a track just
# inside the macro, where the via's M4 enclosure shorts the macro's own supply bar beside the pin.
# The two M5 tracks inside each pin edge are therefore closed to signal wires along the macro,
# where no supply strap takes them already.
#
# The M5 track just outside the pin edge is closed as well. A via there covers only part of the pin
# and needs an M4 patch, which the router times against the bar as a shape of its own and cannot
# clear, and all the pins of a macro would share that one track. From the next track out, an M4
# wire runs along the pin's track over the whole pin.

proc macro_keepout_add { } {
  set block [ord::get_db_block]
  set layer [[ord::get_db_tech] findLayer M5]
  set half_width [expr { [$layer getWidth] / 2 }]
  set origin ""
  foreach grid [$block getTrackGrids] {
    if { [$grid getTechLayer] == $layer && [$grid getNumGridPatternsX] == 1 } {
      lassign [$grid getGridPatternX 0] origin lines step
    }
  }
  if { $origin == "" } {
    error "macro_keepout: M5 has no single pattern of vertical tracks"
  }

  # supply straps on M5, which already take the tracks within their spacing
  set straps {}
  foreach net [$block getNets] {
    if { [$net getSigType] ni {POWER GROUND} } {
      continue
    }
    foreach swire [$net getSWires] {
      foreach shape [$swire getWires] {
        if { ![$shape isVia] && [$shape getTechLayer] == $layer } {
          set spacing [$layer getSpacing [$shape getDX] [$shape getDY]]
          lappend straps [list [$shape xMin] [$shape yMin] [$shape xMax] [$shape yMax] \
            [expr { $half_width + $spacing }]]
        }
      }
    }
  }
  set count 0

  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }
    set box [$inst getBBox]

    # pin edge from the signal pins
    set left 0
    set right 0
    foreach iterm [$inst getITerms] {
      if { [$iterm getSigType] != "SIGNAL" } {
        continue
      }
      set pin [$iterm getBBox]
      if { [$pin xMin] == [$box xMin] } {
        incr left
      } elseif { [$pin xMax] == [$box xMax] } {
        incr right
      } else {
        error "macro_keepout: [$inst getName] has a pin off its left and right edges"
      }
    }
    if { $left > 0 && $right > 0 } {
      error "macro_keepout: [$inst getName] has pins on both edges"
    }
    if { $left > 0 } {
      set first [expr { [$box xMin] - $step }]
      set last [expr { [$box xMin] + 2 * $step }]
    } else {
      set first [expr { [$box xMax] - 2 * $step }]
      set last [expr { [$box xMax] + $step }]
    }

    # every track centre within two pitches inside the edge and one outside it
    set track [expr { $origin + (($first - $origin + $step - 1) / $step) * $step }]
    while { $track <= $last } {
      set taken 0
      foreach strap $straps {
        lassign $strap xlo ylo xhi yhi reach
        if { $xlo - $reach < $track && $track < $xhi + $reach && $ylo < [$box yMax] && [$box yMin] < $yhi } {
          set taken 1
        }
      }
      if { !$taken } {
        odb::dbObstruction_create $block $layer [expr { $track - $half_width }] [$box yMin] \
          [expr { $track + $half_width }] [$box yMax]
        incr count
      }
      set track [expr { $track + $step }]
    }
  }
  puts "macro_keepout: $count M5 tracks closed at macro pin edges"
}

macro_keepout_add
