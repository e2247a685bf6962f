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

# List the macros in columns along the bottom edge
# The decoder's ports all lie on its top edge (PLACE_PINS_ARGS in the layout
# settings), where the instance's front end meets them, so every macro keeps
# to the bottom edge and leaves the top to the cells that the ports reach.
# Each column is a unit, a master and its instances, the first one nearest
# the core edge. The graph store's banks stand in the middle with the root
# table's bank of the same number on top, nearest the cells of the find
# stage, and the peeling banks stand two on each side.
set wide RM_IHPSG13_2P_512x32_c2_bm_bist
set narrow RM_IHPSG13_2P_512x16_c2_bm_bist
set macro_path g_macro.g_row\[0\]
proc peel_column {bank} {
  global narrow macro_path
  return [list peel $narrow [list \
    "u_peel.g_bank\[$bank\].u_ram.$macro_path.g_column\[0\].g_512x16.u_sram" \
    "u_peel.g_bank\[$bank\].u_lane.u_queue.$macro_path.g_column\[0\].g_512x16.u_sram"]]
}
set columns [list [peel_column 0] [peel_column 1]]
foreach bank {0 1 2 3} {
  lappend columns [list graph $wide [list \
    "u_graph.g_bank\[$bank\].u_ram.$macro_path.g_column\[0\].g_512x32.u_sram" \
    "u_graph.g_bank\[$bank\].u_ram.$macro_path.g_column\[1\].g_512x32.u_sram" \
    "u_root.u_banks.g_bank\[$bank\].u_ram.$macro_path.g_column\[0\].g_512x32.u_sram"]]
}
lappend columns [peel_column 2] [peel_column 3]

# Match the netlist's macros to the list
set expected {}
foreach column $columns {
  lassign $column unit master names
  foreach name $names {
    dict set expected $name $master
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

# Place the columns from the left, the pins of every macro towards the core
# Every pin of these macros lies on the bottom edge of the master, so each
# macro is mirrored (MX) and its pins face up. The macros of a column face
# the back of the one above them across a channel of the spacing, which
# holds cells and routes out through the gaps between the columns.
set x [snap [expr {[$core xMin] + $halo}] $row_x $site_width up]
foreach column $columns {
  lassign $column unit master names
  set master_width [[[dict get $macros [lindex $names 0]] getMaster] getWidth]
  set master_height [[[dict get $macros [lindex $names 0]] getMaster] getHeight]
  set x [clear_spot $x $master_width up]
  set y [snap [expr {[$core yMin] + $halo}] $row_y $row_height up]
  foreach name $names {
    set inst [dict get $macros $name]
    $inst setOrient MX
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    set y [snap [expr {$y + $master_height + $spacing}] $row_y $row_height up]
  }
  set x [snap [expr {$x + $master_width + $spacing}] $row_x $site_width up]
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
foreach column $columns {
  lassign $column unit master names
  foreach name $names {
    set inst [dict get $macros $name]
    set box [$inst getBBox]
    puts [format "place_decoder: %-5s %-80s %8.2f %8.2f %8.2f %8.2f %s" $unit $name \
      [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] \
      [expr {double([$box xMax]) / $dbu}] [expr {double([$box yMax]) / $dbu}] [$inst getOrient]]
  }
}
