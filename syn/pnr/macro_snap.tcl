# =============================================================================
# macro_snap.tcl
# Put the macros' signal pins on their routing tracks
# =============================================================================

# A macro whose signal pins lie off the tracks of their layer is moved by
# less than half a pitch across its pin edge until they lie on them, because
# the router reaches an off-track pin only by an off-grid stub. The placer
# normally leaves them on the tracks already. The layer above is left alone:
# a via on the pin itself, which that alignment invites, lands beside the
# macro's power rails.

proc track_pattern {block layer axis} {
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL"} {
    error "macro_snap: no track grid on [$layer getName]"
  }
  if {$axis eq "y"} {
    set coordinates [$grid getGridY]
  } else {
    set coordinates [$grid getGridX]
  }
  if {[llength $coordinates] < 2} {
    error "macro_snap: no $axis tracks on [$layer getName]"
  }
  set first [lindex $coordinates 0]
  set pitch [expr {[lindex $coordinates 1] - $first}]
  return [list $first $pitch]
}

# Signed shift of at most half a pitch that puts value on the pattern
proc track_shift {value pattern} {
  lassign $pattern first pitch
  set shift [expr {($first - $value) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  return $shift
}

# Layer and centre of one signal pin of the placed instance
proc pin_centre {inst} {
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
          continue
        }
        set rect [$iterm getBBox]
        return [list $layer [expr {([$rect xMin] + [$rect xMax]) / 2}] \
                  [expr {([$rect yMin] + [$rect yMax]) / 2}]]
      }
    }
  }
  return {}
}

set block [ord::get_db_block]
set macros 0
set moved 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin [pin_centre $inst]
  if {$pin eq ""} {
    continue
  }
  incr macros
  lassign $pin layer x y

  set dx 0
  set dy 0
  if {[$layer getDirection] eq "HORIZONTAL"} {
    set dy [track_shift $y [track_pattern $block $layer y]]
  } else {
    set dx [track_shift $x [track_pattern $block $layer x]]
  }

  if {$dx != 0 || $dy != 0} {
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] left bottom
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$left + $dx}] [expr {$bottom + $dy}]
    $inst setPlacementStatus $status
    incr moved
  }
}

puts "macro_snap: $moved of $macros macros moved onto the tracks of their pins"
