# Power of the decoder macros

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set top_layer [$tech findLayer TopMetal2]

# List the power pin shapes of a master on one layer
proc power_boxes {master layer} {
  set boxes {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] eq $layer} {
          lappend boxes [list [$mterm getName] [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
        }
      }
    }
  }
  return $boxes
}

set masters {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $::env(MACRO_BLOCKS) [$master getName]] >= 0 && [lsearch -exact $masters $master] < 0} {
    lappend masters $master
  }
}
foreach master $masters {
  if {[llength [power_boxes $master $top_layer]] == 0} {
    error "pdn_blocks: [$master getName] has no power pin on TopMetal2"
  }
}

# Find the end of the instance's stripe on a line beside a block
proc facing_stripe {net layer y_min y_max edge side} {
  set best ""
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {[$box isVia] || [$box getTechLayer] ne $layer} {
        continue
      }
      if {[$box yMin] != $y_min || [$box yMax] != $y_max} {
        continue
      }
      if {$side eq "left" && [$box xMax] <= $edge} {
        if {$best eq "" || [$box xMax] > $best} {
          set best [$box xMax]
        }
      } elseif {$side eq "right" && [$box xMin] >= $edge} {
        if {$best eq "" || [$box xMin] < $best} {
          set best [$box xMin]
        }
      }
    }
  }
  return $best
}

# Join each horizontal power stripe of a block to the instance's stripe on its line
# The instance's core grid stops short of every macro. place_blocks.tcl put
# each block where its TopMetal2 stripes continue those of the instance, so a
# short piece of TopMetal2 on each side closes the gap. The piece crosses the
# margin between the outline and the decoder's ring, which the abstract marks
# as blocked because it blocks every layer that the decoder uses. The decoder
# routes its signals on Metal5 and below, so its TopMetal2 holds its power
# grid alone, all of it in its pins, and the margin is empty there.
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $masters $master] < 0} {
    continue
  }
  if {[$inst getOrient] ne "R0"} {
    error "pdn_blocks: [$inst getName] is not placed in orientation R0"
  }
  lassign [$inst getOrigin] origin_x origin_y
  set left_edge $origin_x
  set right_edge [expr {$origin_x + [$master getWidth]}]
  set joined [dict create VDD 0 VSS 0]
  set reach [expr {round($::env(MACRO_BLOCK_CHANNEL) * [$block getDbUnitsPerMicron])}]
  set lines 0
  foreach box [power_boxes $master $top_layer] {
    lassign $box pin x_min y_min x_max y_max
    if {$x_max - $x_min <= $y_max - $y_min} {
      continue
    }
    incr lines
    set iterm [$inst findITerm $pin]
    set net [$iterm getNet]
    if {$net eq "NULL"} {
      error "pdn_blocks: [$inst getName]/$pin is not connected"
    }
    set y_min [expr {$y_min + $origin_y}]
    set y_max [expr {$y_max + $origin_y}]
    set swire [lindex [$net getSWires] 0]
    set pin_left [expr {$origin_x + $x_min}]
    set pin_right [expr {$origin_x + $x_max}]
    set start [facing_stripe $net $top_layer $y_min $y_max $pin_left left]
    if {$start ne "" && $start >= $left_edge - $reach} {
      if {$start < $pin_left} {
        odb::dbSBox_create $swire $top_layer $start $y_min $pin_left $y_max STRIPE
      }
      dict incr joined [$net getName]
    }
    set end [facing_stripe $net $top_layer $y_min $y_max $pin_right right]
    if {$end ne "" && $end <= $right_edge + $reach} {
      if {$end > $pin_right} {
        odb::dbSBox_create $swire $top_layer $pin_right $y_min $end $y_max STRIPE
      }
      dict incr joined [$net getName]
    }
  }
  puts "pdn_blocks: [$inst getName] has $lines power stripes on TopMetal2, joined by [dict get $joined VDD] pieces on VDD and [dict get $joined VSS] on VSS"
  dict for {net count} $joined {
    if {$count == 0} {
      error "pdn_blocks: no stripe of [$inst getName] on $net meets the instance's grid"
    }
  }
}

# Check that every supply reaches every instance
foreach net {VDD VSS} {
  check_power_grid -net $net
}
