# The register files have their signal pins on M4 at one edge, 0.024 um wide, with the macro's
# own M4 supply bars 0.024 um inside them. Where a vertical M5 track crosses a pin, the router drops
# its via there, and the via's M4 enclosure reaches the bars. Each macro is therefore moved by
# less than half a track so that its pins sit on M4 tracks and midway between two M5 tracks.

proc macro_track_grid { block layer_name axis } {
  foreach grid [$block getTrackGrids] {
    if { [[$grid getTechLayer] getName] != $layer_name } {
      continue
    }
    if { $axis == "x" } {
      set count [$grid getNumGridPatternsX]
    } else {
      set count [$grid getNumGridPatternsY]
    }
    if { $count != 1 } {
      error "macro_tracks: $layer_name has $count $axis track patterns, one expected"
    }
    if { $axis == "x" } {
      lassign [$grid getGridPatternX 0] origin lines step
    } else {
      lassign [$grid getGridPatternY 0] origin lines step
    }
    return [list $origin $step]
  }
  error "macro_tracks: no tracks on $layer_name"
}

# shift that brings a position to the target phase of a track pattern, the nearest first
proc macro_track_shifts { position origin step phase } {
  set offset [expr { ($position - $origin - $phase) % $step }]
  if { 2 * $offset > $step } {
    return [list [expr { $step - $offset }] [expr { -$offset }]]
  }
  return [list [expr { -$offset }] [expr { $step - $offset }]]
}

proc macro_overlaps { block inst xlo ylo xhi yhi } {
  foreach other [$block getInsts] {
    if { $other == $inst || ![[$other getMaster] isBlock] } {
      continue
    }
    set box [$other getBBox]
    if { $xlo < [$box xMax] && [$box xMin] < $xhi && $ylo < [$box yMax] && [$box yMin] < $yhi } {
      return 1
    }
  }
  return 0
}

proc macro_tracks_align { } {
  set block [ord::get_db_block]
  lassign [macro_track_grid $block M5 x] m5_origin m5_step
  lassign [macro_track_grid $block M4 y] m4_origin m4_step
  set core [$block getCoreArea]
  set moved 0

  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }

    # signal pins on M4, all at one x
    set pin_x {}
    set pin_y {}
    foreach iterm [$inst getITerms] {
      if { [$iterm getSigType] != "SIGNAL" } {
        continue
      }
      set box [$iterm getBBox]
      lappend pin_x [expr { ([$box xMin] + [$box xMax]) / 2 }]
      lappend pin_y [expr { ([$box yMin] + [$box yMax]) / 2 }]
    }
    if { [llength [lsort -unique $pin_x]] != 1 } {
      error "macro_tracks: [$inst getName] has its pins at more than one x"
    }
    set x_shifts [macro_track_shifts [lindex $pin_x 0] $m5_origin $m5_step [expr { $m5_step / 2 }]]
    set y_shifts [macro_track_shifts [lindex $pin_y 0] $m4_origin $m4_step 0]
    foreach y [lrange $pin_y 1 end] {
      if { ($y - [lindex $pin_y 0]) % $m4_step != 0 } {
        error "macro_tracks: [$inst getName] has pins off the M4 pitch of one another"
      }
    }

    # nearest shift that stays in the core and clear of other macros
    set box [$inst getBBox]
    set placed 0
    foreach dx $x_shifts {
      foreach dy $y_shifts {
        set xlo [expr { [$box xMin] + $dx }]
        set ylo [expr { [$box yMin] + $dy }]
        set xhi [expr { [$box xMax] + $dx }]
        set yhi [expr { [$box yMax] + $dy }]
        if { $xlo < [$core xMin] || $ylo < [$core yMin] || $xhi > [$core xMax] || $yhi > [$core yMax] } {
          continue
        }
        if { [macro_overlaps $block $inst $xlo $ylo $xhi $yhi] } {
          continue
        }
        set status [$inst getPlacementStatus]
        set origin [$inst getLocation]
        $inst setPlacementStatus PLACED
        $inst setLocation [expr { [lindex $origin 0] + $dx }] [expr { [lindex $origin 1] + $dy }]
        $inst setPlacementStatus $status
        if { $dx != 0 || $dy != 0 } {
          incr moved
        }
        set placed 1
        break
      }
      if { $placed } {
        break
      }
    }
    if { !$placed } {
      error "macro_tracks: [$inst getName] has no free place on the tracks"
    }
  }
  puts "macro_tracks: $moved macros moved onto the tracks"
}

macro_tracks_align
