# Macro halo check

# Count the cells that overlap the halo around any macro
proc count_halo_intrusions {block halo_x halo_y} {
  set dbu [$block getDbUnitsPerMicron]
  set reach_x [expr {round($halo_x * $dbu)}]
  set reach_y [expr {round($halo_y * $dbu)}]

  # Collect each macro's box grown by the halo
  set zones {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getType] ne "BLOCK"} {
      continue
    }
    set box [$inst getBBox]
    lappend zones [list [expr {[$box xMin] - $reach_x}] [expr {[$box yMin] - $reach_y}] \
      [expr {[$box xMax] + $reach_x}] [expr {[$box yMax] + $reach_y}]]
  }

  # Test every other cell against the zones
  set intrusions 0
  if {[llength $zones] == 0} {
    return 0
  }
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getType] eq "BLOCK"} {
      continue
    }
    set box [$inst getBBox]
    set left [$box xMin]
    set bottom [$box yMin]
    set right [$box xMax]
    set top [$box yMax]
    foreach zone $zones {
      lassign $zone zone_left zone_bottom zone_right zone_top
      if {$left < $zone_right && $right > $zone_left && $bottom < $zone_top && $top > $zone_bottom} {
        incr intrusions
        break
      }
    }
  }
  return $intrusions
}
