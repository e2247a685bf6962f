# Decoder SRAM placement

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set halo [expr {round([tcl::mathfunc::max {*}$::env(MACRO_PLACE_HALO)] * $dbu)}]
set first_row [lindex [$block getRows] 0]
set site_width [[$first_row getSite] getWidth]
set row_height [[$first_row getSite] getHeight]
lassign [$first_row getOrigin] row_x row_y

# Keep macro edges clear of the TopMetal1 stripes
# A stripe that ends within the SRAM grid's halo of a macro loses its vias to
# the Metal1 rails beside the macro. The stripes of VDD and VSS alternate every
# half pitch from the offset, and the clearance covers half a stripe (2.2 um
# in pdn.tcl) and that halo (2 um).
set stripe_origin [expr {[$core xMin] + round($::env(POWER_STRIPE_OFFSET) * $dbu)}]
set stripe_step [expr {round($::env(POWER_STRIPE_PITCH) * $dbu / 2)}]
set clearance [expr {round(3.5 * $dbu)}]

# Space the macros a stripe pitch and two clearances apart
# The cell rows between two macros then always cross a whole VDD and a whole
# VSS stripe, whatever the phase of the stripes, so their Metal1 rails never
# float.
set spacing [expr {max(round($::env(MACRO_ROW_SPACING) * $dbu),
  round($::env(POWER_STRIPE_PITCH) * $dbu) + 2 * $clearance)}]

proc clear_of_stripes {left right} {
  global stripe_origin stripe_step clearance
  foreach edge [list $left $right] {
    set nearest [expr {$stripe_origin + round(double($edge - $stripe_origin) / $stripe_step) * $stripe_step}]
    if {abs($edge - $nearest) < $clearance} {
      return 0
    }
  }
  return 1
}

# Move a macro along its row to the next spot clear of the stripes
proc clear_spot {x width direction} {
  global site_width stripe_step dbu
  set step [expr {$direction eq "up" ? $site_width : -$site_width}]
  for {set moved 0} {abs($moved) <= $stripe_step} {incr moved $step} {
    if {[clear_of_stripes [expr {$x + $moved}] [expr {$x + $moved + $width}]]} {
      return [expr {$x + $moved}]
    }
  }
  error "place_decoder: no spot near [expr {double($x) / $dbu}] um is clear of the power stripes"
}

proc snap {value origin step direction} {
  set steps [expr {double($value - $origin) / $step}]
  set steps [expr {$direction eq "up" ? ceil($steps) : floor($steps)}]
  return [expr {$origin + int($steps) * $step}]
}

proc plain_name {name} {
  return [string map {\\ ""} $name]
}

# List the macros of each unit
# The decoder's ports all lie on its top edge (PLACE_PINS_ARGS in the layout
# settings), where the instance's front end meets them, so no macro stands
# there. The root table's four form a block of two columns in the bottom-left
# corner, and the graph store's eight follow it along the bottom edge in two
# rows of four. The root table's cells then gather above its banks, beside
# the growth engine's. The peeling engine stands in two stacks halfway up the
# right edge. A group is a block of columns, and each column
# lists its instances from the bottom up.
set wide RM_IHPSG13_2P_512x32_c2_bm_bist
set narrow RM_IHPSG13_2P_512x16_c2_bm_bist
set macro_path g_macro.g_row\[0\]
set groups {}
set columns {}
foreach pair {{0 1} {2 3}} {
  set column {}
  foreach bank $pair {
    lappend column "u_root.u_banks.g_bank\[$bank\].u_ram.$macro_path.g_column\[0\].g_512x32.u_sram"
  }
  lappend columns $column
}
lappend groups [list root $wide left bottom $columns]
set columns {}
foreach bank {0 1 2 3} {
  set column {}
  foreach half {0 1} {
    lappend column "u_graph.g_bank\[$bank\].u_ram.$macro_path.g_column\[$half\].g_512x32.u_sram"
  }
  lappend columns $column
}
lappend groups [list graph $wide root bottom $columns]
set columns {}
foreach pair {{0 1} {2 3}} {
  set column {}
  foreach bank $pair {
    lappend column \
      "u_peel.g_bank\[$bank\].u_ram.$macro_path.g_column\[0\].g_512x16.u_sram" \
      "u_peel.g_bank\[$bank\].u_lane.u_queue.$macro_path.g_column\[0\].g_512x16.u_sram"
  }
  lappend columns $column
}
lappend groups [list peel $narrow right middle $columns]

# Match the netlist's macros to the list
set expected {}
foreach group $groups {
  lassign $group unit master across up columns
  foreach column $columns {
    foreach name $column {
      dict set expected $name $master
    }
  }
}
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [plain_name [$inst getName]]
  if {![dict exists $expected $name]} {
    error "place_decoder: unexpected macro $name ([$master getName])"
  }
  if {[$master getName] ne [dict get $expected $name]} {
    error "place_decoder: $name is a [$master getName], expected [dict get $expected $name]"
  }
  dict set macros $name $inst
}
foreach name [dict keys $expected] {
  if {![dict exists $macros $name]} {
    error "place_decoder: macro $name is missing"
  }
}
puts "place_decoder: found [dict size $macros] macros"

# Place each group
# Every pin of these macros lies on the bottom edge of the master, so each
# macro is mirrored (MX) and its pins face up. A macro faces the back of the
# one above it across a channel of the spacing, which holds cells and routes
# out at the ends and through the gaps between the columns. A group starts at
# the left or right edge of the core, or a spacing to the right of the group
# that it names, and stands on the bottom edge or is centred on the height of
# the core.
set right_edges {}
foreach group $groups {
  lassign $group unit master across up columns
  set master_width [[[dict get $macros [lindex $columns 0 0]] getMaster] getWidth]
  set master_height [[[dict get $macros [lindex $columns 0 0]] getMaster] getHeight]
  set stack_height [expr {[llength [lindex $columns 0]] * ($master_height + $spacing) - $spacing}]
  set direction up
  switch $across {
    left {
      set x [snap [expr {[$core xMin] + $halo}] $row_x $site_width up]
    }
    right {
      set direction down
      set columns [lreverse $columns]
      set x [snap [expr {[$core xMax] - $halo - $master_width}] $row_x $site_width down]
    }
    default {
      set x [snap [expr {[dict get $right_edges $across] + $spacing}] $row_x $site_width up]
    }
  }
  switch $up {
    bottom {
      set bottom [snap [expr {[$core yMin] + $halo}] $row_y $row_height up]
    }
    middle {
      set bottom [snap [expr {([$core yMin] + [$core yMax] - $stack_height) / 2}] $row_y $row_height up]
    }
  }
  set right_edge 0
  foreach column $columns {
    set x [clear_spot $x $master_width $direction]
    set y $bottom
    foreach name $column {
      set inst [dict get $macros $name]
      $inst setOrient MX
      $inst setLocation $x $y
      $inst setPlacementStatus FIRM
      set y [snap [expr {$y + $master_height + $spacing}] $row_y $row_height up]
    }
    set right_edge [expr {max($right_edge, $x + $master_width)}]
    if {$direction eq "up"} {
      set x [snap [expr {$x + $master_width + $spacing}] $row_x $site_width up]
    } else {
      set x [snap [expr {$x - $spacing - $master_width}] $row_x $site_width down]
    }
  }
  dict set right_edges $unit $right_edge
}

# Check the placement
# Every macro must keep a halo from the core edge, and every two macros a
# spacing, so that no group runs into another.
set placed [dict values $macros]
foreach inst $placed {
  set box [$inst getBBox]
  if {[$box xMin] < [$core xMin] + $halo || [$box yMin] < [$core yMin] + $halo
      || [$box xMax] > [$core xMax] - $halo || [$box yMax] > [$core yMax] - $halo} {
    error "place_decoder: [plain_name [$inst getName]] is not a halo inside the core"
  }
  if {([$box xMin] - $row_x) % $site_width != 0 || ([$box yMin] - $row_y) % $row_height != 0} {
    error "place_decoder: [plain_name [$inst getName]] is off the placement grid"
  }
  if {![clear_of_stripes [$box xMin] [$box xMax]]} {
    error "place_decoder: [plain_name [$inst getName]] has an edge on a power stripe"
  }
}
for {set i 0} {$i < [llength $placed]} {incr i} {
  set box [[lindex $placed $i] getBBox]
  for {set j [expr {$i + 1}]} {$j < [llength $placed]} {incr j} {
    set other [[lindex $placed $j] getBBox]
    if {[$box xMin] < [$other xMax] + $spacing && [$other xMin] < [$box xMax] + $spacing
        && [$box yMin] < [$other yMax] + $spacing && [$other yMin] < [$box yMax] + $spacing} {
      error "place_decoder: [plain_name [[lindex $placed $i] getName]] and\
        [plain_name [[lindex $placed $j] getName]] are closer than [expr {double($spacing) / $dbu}] um"
    }
  }
}

# Report the placement
foreach group $groups {
  lassign $group unit master across up columns
  foreach column $columns {
    foreach name $column {
      set inst [dict get $macros $name]
      set box [$inst getBBox]
      puts [format "place_decoder: %-5s %-80s %8.2f %8.2f %8.2f %8.2f %s" $unit $name \
        [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] \
        [expr {double([$box xMax]) / $dbu}] [expr {double([$box yMax]) / $dbu}] [$inst getOrient]]
    }
  }
}
