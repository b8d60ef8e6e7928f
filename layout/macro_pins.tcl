# fakeregfile_128x64 has its pins in one column on M4, 24 nm from the ends of its own supply
# strips, so a via dropped onto a pin puts its M4 enclosure against a strip. Each macro moves
# sideways by at most half a track, until its pin column lies midway between two M5 tracks. No
# via then lands on a pin, and the router enters every pin on M4 from outside.
proc center_pin_columns {} {
  set block [ord::get_db_block]

  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }

    # pin column
    set layer ""
    set layers {}
    set left ""
    set right ""
    foreach iterm [$inst getITerms] {
      if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
        continue
      }
      foreach mpin [[$iterm getMTerm] getMPins] {
        foreach shape [$mpin getGeometry] {
          set layer [$shape getTechLayer]
          if {[$layer getName] ni $layers} {
            lappend layers [$layer getName]
          }
        }
      }
      set box [$iterm getBBox]
      if {$left eq "" || [$box xMin] < $left} {
        set left [$box xMin]
      }
      if {$right eq "" || [$box xMax] > $right} {
        set right [$box xMax]
      }
    }
    if {[llength $layers] != 1 || [$layer getDirection] ne "HORIZONTAL"} {
      puts "macro pins: [$inst getName] has no pins on one horizontal layer, left in place"
      continue
    }
    if {$right - $left > 2 * [$layer getWidth]} {
      puts "macro pins: [$inst getName] has no single pin column, left in place"
      continue
    }

    # tracks of the via layer's upper metal
    set upper [[$layer getUpperLayer] getUpperLayer]
    set grid [$block findTrackGrid $upper]
    lassign [$grid getGridPatternX 0] origin count step
    set offset [expr {(($left + $right) / 2 - $origin) % $step}]
    set shift [expr {$step / 2 - $offset}]
    set other [expr {$shift > 0 ? $shift - $step : $shift + $step}]

    # the shorter move that keeps clear of the other macros
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    set moved 0
    foreach move [list $shift $other] {
      $inst setLocation [expr {$x + $move}] $y
      if {![overlaps_macro $block $inst]} {
        set moved 1
        break
      }
    }
    if {!$moved} {
      $inst setLocation $x $y
    }
    $inst setPlacementStatus $status
    if {$moved} {
      puts "macro pins: [$inst getName] moved [expr {$move / double([$block getDbUnitsPerMicron])}] um,\
        column midway between [$upper getName] tracks"
    } else {
      puts "macro pins: [$inst getName] left in place, too near another macro"
    }
  }
}

proc overlaps_macro {block inst} {
  set box [$inst getBBox]
  foreach neighbour [$block getInsts] {
    if {$neighbour eq $inst || ![[$neighbour getMaster] isBlock]} {
      continue
    }
    set other [$neighbour getBBox]
    if {[$box xMin] < [$other xMax] && [$other xMin] < [$box xMax] &&
        [$box yMin] < [$other yMax] && [$other yMin] < [$box yMax]} {
      return 1
    }
  }
  return 0
}

center_pin_columns
