# Decoder placement

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set channel [expr {round($::env(MACRO_BLOCK_CHANNEL) * $dbu)}]
set gap [expr {round($::env(MACRO_BLOCK_GAP) * $dbu)}]
set pitch [expr {round($::env(POWER_STRIPE_PITCH) * $dbu)}]
set offset [expr {round($::env(POWER_STRIPE_OFFSET) * $dbu)}]
set site_width [[[lindex [$block getRows] 0] getSite] getWidth]

# Find the centre of a master's lowest VDD stripe on TopMetal2
# The stripes are the narrowest horizontal VDD shapes there, narrower than the ring.
proc lowest_power_stripe {master} {
  set stripes {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "POWER"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getName] ne "TopMetal2" || [$box getDX] <= [$box getDY]} {
          continue
        }
        lappend stripes [list [$box getDY] [expr {([$box yMin] + [$box yMax]) / 2}]]
      }
    }
  }
  if {[llength $stripes] == 0} {
    error "place_blocks: [$master getName] has no horizontal VDD stripe on TopMetal2"
  }
  set width [lindex [lsort -integer -index 0 $stripes] 0 0]
  set lowest ""
  foreach stripe $stripes {
    lassign $stripe height centre
    if {$height == $width && ($lowest eq "" || $centre < $lowest)} {
      set lowest $centre
    }
  }
  return $lowest
}

# Place the blocks side by side along the bottom of the core
# Each block is raised to the next position where its own TopMetal2 stripes
# lie on those of the instance's grid, VDD on VDD, because pdn_blocks.tcl
# joins the two grids along those lines.
set x [expr {[$core xMin] + $channel}]
set core_vdd [expr {[$core yMin] + $offset + $pitch / 2}]
foreach name $::env(MACRO_BLOCKS) {
  set found 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master getName] ne $name} {
      continue
    }
    incr found
    set x [expr {($x + $site_width - 1) / $site_width * $site_width}]
    set block_vdd [lowest_power_stripe $master]
    set y [expr {[$core yMin] + $channel}]
    set shift [expr {($core_vdd - $y - $block_vdd) % $pitch}]
    set y [expr {$y + ($shift + $pitch) % $pitch}]
    if {$x + [$master getWidth] > [$core xMax] || $y + [$master getHeight] > [$core yMax]} {
      error "place_blocks: [$inst getName] does not fit in the core"
    }
    $inst setOrient R0
    $inst setOrigin $x $y
    $inst setPlacementStatus FIRM
    puts [format "place_blocks: %s (%s) at %.3f %.3f um" [$inst getName] $name \
      [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
    set x [expr {$x + [$master getWidth] + $gap}]
  }
  if {$found == 0} {
    error "place_blocks: no instance of $name"
  }
}

# Place the SRAM macros of the front end in rows along the top of the core
# Their pins lie on their bottom edge, so in orientation R0 they face the
# cells of the strip below them. The short macros form the top row and the
# tall ones a second row under it, each row centred, with room between the
# macros for their halos and the wires that pass. The flow's macro placer
# finds every macro fixed and leaves them.
set spacing [expr {round($::env(MACRO_ROW_SPACING) * $dbu)}]
set short {}
set tall {}
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [$block getInsts]] {
  set master [$inst getMaster]
  if {![$master isBlock] || [$inst getPlacementStatus] eq "FIRM"} {
    continue
  }
  if {[$master getHeight] > 2 * [$master getWidth] / 3} {
    lappend tall $inst
  } else {
    lappend short $inst
  }
}
set row_top [$core yMax]
foreach row [list $short $tall] {
  if {[llength $row] == 0} {
    continue
  }
  set width [expr {([llength $row] - 1) * $spacing}]
  set height 0
  foreach inst $row {
    set width [expr {$width + [[$inst getMaster] getWidth]}]
    set height [expr {max($height, [[$inst getMaster] getHeight])}]
  }
  if {$width > [$core dx]} {
    error "place_blocks: a row of [llength $row] SRAM macros is wider than the core"
  }
  set x [expr {([$core xMin] + [$core xMax] - $width) / 2}]
  set y [expr {$row_top - $height}]
  foreach inst $row {
    set x [expr {$x / $site_width * $site_width}]
    $inst setOrient R0
    $inst setOrigin $x $y
    $inst setPlacementStatus FIRM
    puts [format "place_blocks: %s at %.3f %.3f um" [$inst getName] \
      [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
    set x [expr {$x + [[$inst getMaster] getWidth] + $spacing}]
  }
  set row_top [expr {$y - $spacing}]
}
