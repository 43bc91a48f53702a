set block [ord::get_db_block]
set tech [ord::get_db_tech]
set core [$block getCoreArea]

proc corners {box} {
  list [$box xMin] [$box yMin] [$box xMax] [$box yMax]
}

proc shifted {box dx} {
  lassign $box x0 y0 x1 y1
  list [expr {$x0 + $dx}] $y0 [expr {$x1 + $dx}] $y1
}

proc overlaps {a b} {
  lassign $a ax0 ay0 ax1 ay1
  lassign $b bx0 by0 bx1 by1
  expr {$ax0 < $bx1 && $bx0 < $ax1 && $ay0 < $by1 && $by0 < $ay1}
}

# macros and their halos
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set box [corners [$inst getBBox]]
    dict set macros $inst [list $box $box ""]
  }
}
foreach blockage [$block getBlockages] {
  set inst [$blockage getInstance]
  if {$inst ne "NULL" && [dict exists $macros $inst]} {
    dict set macros $inst [list [lindex [dict get $macros $inst] 0] [corners [$blockage getBBox]] $blockage]
  }
}

# every macro is shifted along x until the centre of its edge pins lies midway between two tracks of the
# vertical layer above. The router otherwise drops vias on the pins, and their enclosure comes too close to
# the power rails that the fakeregfile macros carry just behind the pins.
dict for {inst shapes} $macros {
  lassign $shapes box halo_box halo
  lassign $box left - right

  # pin layer and pin centre on the signal edge
  set centres {}
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == $left || [$pin xMax] == $right} {
      lappend centres [expr {([$pin xMin] + [$pin xMax]) / 2}]
      set layer [[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getTechLayer]
    }
  }
  set centres [lsort -unique -integer $centres]
  if {[llength $centres] != 1} {
    puts "macro_tracks: [$inst getName] left in place, its signal pins are not in one column on a side"
    continue
  }
  set above [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
  if {$above eq "NULL" || [$above getDirection] ne "VERTICAL"} {
    continue
  }
  lassign [[$block findTrackGrid $above] getGridPatternX 0] origin count pitch

  # smallest shift that keeps the macro in the core and its halo off the other macros
  set offset [expr {($centres - $origin - $pitch / 2) % $pitch}]
  set shifts [list [expr {-$offset}] [expr {$pitch - $offset}]]
  if {$pitch - $offset < $offset} {
    set shifts [lreverse $shifts]
  }
  set moved 0
  foreach dx $shifts {
    set new_box [shifted $box $dx]
    set new_halo_box [shifted $halo_box $dx]
    set clear [expr {[lindex $new_box 0] >= [$core xMin] && [lindex $new_box 2] <= [$core xMax]}]
    dict for {other other_shapes} $macros {
      lassign $other_shapes other_box other_halo_box
      if {$other ne $inst && ([overlaps $new_box $other_halo_box] || [overlaps $new_halo_box $other_box])} {
        set clear 0
      }
    }
    if {!$clear} {
      continue
    }

    # macro and halo move together
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {[lindex [$inst getLocation] 0] + $dx}] [lindex [$inst getLocation] 1]
    $inst setPlacementStatus $status
    if {$halo ne ""} {
      set soft [$halo isSoft]
      odb::dbBlockage_destroy $halo
      set halo [odb::dbBlockage_create $block {*}$new_halo_box $inst]
      if {$soft} {
        $halo setSoft
      }
    }
    dict set macros $inst [list $new_box $new_halo_box $halo]
    puts [format "macro_tracks: %s shifted %+.3f um to x %.3f" [$inst getName] [ord::dbu_to_microns $dx] \
      [ord::dbu_to_microns [lindex $new_box 0]]]
    set moved 1
    break
  }
  if {!$moved} {
    puts "macro_tracks: [$inst getName] left in place, no shift clears the other macros"
  }
}
