# Routed design figures

set report_path $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_path w]

# Record worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set kind [expr {$check eq "max" ? "setup" : "hold"}]
    set paths [find_timing_paths -path_delay $check -corner $corner -group_path_count 1 \
      -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "signoff: no timed $kind path at the $corner corner"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    set path [lindex $paths 0]
    puts $report [format "slack %s %s %.4f %s %s" $kind $corner $slack \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    puts [format "signoff: %s %s worst slack %.3f ns" $corner $kind $slack]
  }
}

# Record the worst paths between the clocks
# The constraints time only the buses of the register crossing between the two
# clocks, by a maximum and a minimum delay, and cut the synchronizer inputs.
# Each direction gets a line at each corner with its worst setup and hold slack,
# the number of ends that a setup path reaches and the worst setup path.
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_full_name $clock]
}
foreach launch $clock_names {
  foreach capture $clock_names {
    if {$launch eq $capture} {
      continue
    }
    foreach corner $::env(CORNERS) {
      # Read each search before the next, which frees its paths
      set setup_paths [find_timing_paths -from [get_clocks $launch] -to [get_clocks $capture] \
        -path_delay max -corner $corner -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
      set ends [llength $setup_paths]
      set setup none
      set start -
      set end -
      if {$ends > 0} {
        set path [lindex $setup_paths 0]
        set setup [format %.4f [get_property $path slack]]
        set start [get_full_name [get_property $path startpoint]]
        set end [get_full_name [get_property $path endpoint]]
      }
      set hold_paths [find_timing_paths -from [get_clocks $launch] -to [get_clocks $capture] \
        -path_delay min -corner $corner -group_path_count 1 -sort_by_slack]
      set hold none
      if {[llength $hold_paths] > 0} {
        set hold [format %.4f [get_property [lindex $hold_paths 0] slack]]
      }
      puts $report [format "crossing %s %s %s %s %s %d %s %s" $launch $capture $corner $setup $hold \
        $ends $start $end]
      puts [format "signoff: %s to %s at the %s corner, setup %s, hold %s, %d ends" $launch $capture \
        $corner $setup $hold $ends]
    }
  }
}

# Name the unit that holds a pin
# The netlist is flat, so a cell keeps its instance path in its name, with
# dots between the levels. The longest listed path that prefixes it wins. A
# unit placed as a hard macro is a cell of its own name.
proc pin_unit {pin units} {
  if {[get_property $pin is_port]} {
    return port
  }
  set name [get_full_name [get_cells -of_objects $pin]]
  set found block
  foreach unit $units {
    if {($name eq $unit || [string first "$unit." $name] == 0)
        && [string length $unit] > [string length $found]} {
      set found $unit
    }
  }
  return $found
}

# Record the worst paths between units
# Each timed end keeps its worst path, so a path between units is seen where it
# is the worst into its end. Every failing end is listed, with its units.
set units [expr {[info exists ::env(SIGNOFF_UNITS)] ? $::env(SIGNOFF_UNITS) : ""}]
set path_count [expr {[info exists ::env(SIGNOFF_PATHS)] ? $::env(SIGNOFF_PATHS) : 5000}]
if {[llength $units] > 0} {
  foreach corner $::env(CORNERS) {
    foreach check {max min} {
      set kind [expr {$check eq "max" ? "setup" : "hold"}]
      set paths [find_timing_paths -path_delay $check -corner $corner \
        -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
      set found 0
      set last ""
      foreach path $paths {
        set slack [get_property $path slack]
        set last $slack
        set start [get_property $path startpoint]
        set end [get_property $path endpoint]
        set from [pin_unit $start $units]
        set to [pin_unit $end $units]
        if {$slack < 0} {
          puts $report [format "failing %s %s %.4f %s %s %s %s" $kind $corner $slack \
            [get_full_name $start] [get_full_name $end] $from $to]
        }
        if {!$found && $from ne $to && $from ne "port" && $to ne "port"} {
          set found 1
          puts $report [format "between %s %s %.4f %s %s %s %s" $kind $corner $slack \
            [get_full_name $start] [get_full_name $end] $from $to]
        }
      }
      if {!$found} {
        puts $report [format "between %s %s none %d %s" $kind $corner [llength $paths] $last]
      }
    }
  }
}

# Record the worst paths into and out of each hard macro block
# A path into a block ends at a checked input of its timing model, and a path
# out of it starts at the block's clock and passes an output, so each block
# gets its worst slack in both directions at each check and corner, with the
# number of its pins that a timed path reaches.
set hard_blocks {}
if {[info exists ::env(MACRO_BLOCKS)]} {
  foreach inst [[ord::get_db_block] getInsts] {
    if {[lsearch -exact $::env(MACRO_BLOCKS) [[$inst getMaster] getName]] >= 0} {
      lappend hard_blocks [$inst getName]
    }
  }
}
foreach name $hard_blocks {
  set cell [get_cells $name]
  set inputs {}
  set outputs {}
  foreach pin [get_pins -of_objects $cell] {
    set direction [get_property $pin direction]
    if {[get_property $pin is_clock]} {
      continue
    }
    if {$direction eq "input"} {
      lappend inputs $pin
    } elseif {$direction eq "output"} {
      lappend outputs $pin
    }
  }
  foreach corner $::env(CORNERS) {
    foreach check {max min} {
      set kind [expr {$check eq "max" ? "setup" : "hold"}]

      # Into the block, one path for each checked input
      set paths [find_timing_paths -to $inputs -path_delay $check -corner $corner \
        -group_path_count [llength $inputs] -endpoint_path_count 1 -sort_by_slack]
      set ends {}
      foreach path $paths {
        lappend ends [get_full_name [get_property $path endpoint]]
      }
      set ends [lsort -unique $ends]
      if {[llength $paths] > 0} {
        set path [lindex $paths 0]
        puts $report [format "block %s %s %s in %.4f %d %d %s %s" $name $kind $corner \
          [get_property $path slack] [llength $ends] [llength $inputs] \
          [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
      } else {
        puts $report [format "block %s %s %s in none 0 %d - -" $name $kind $corner [llength $inputs]]
      }

      # Out of the block, through each output
      set worst ""
      set timed 0
      foreach pin $outputs {
        set paths [find_timing_paths -through $pin -path_delay $check -corner $corner \
          -group_path_count 1]
        if {[llength $paths] == 0} {
          continue
        }
        incr timed
        set path [lindex $paths 0]
        if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
          set worst $path
        }
      }
      if {$worst ne ""} {
        puts $report [format "block %s %s %s out %.4f %d %d %s %s" $name $kind $corner \
          [get_property $worst slack] $timed [llength $outputs] \
          [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
      } else {
        puts $report [format "block %s %s %s out none 0 %d - -" $name $kind $corner [llength $outputs]]
      }
    }
  }
}

# Record clock periods
foreach clock [all_clocks] {
  puts $report [format "clock %s %.4f" [get_full_name $clock] [get_property $clock period]]
}

# Count cells and their area, macros apart
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
    continue
  }
  set signal_pins 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      incr signal_pins
    }
  }
  if {$signal_pins > 0} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $report "cells $cells"
puts $report [format "cell_area %.1f" $cell_area]
puts $report "macros $macros"
puts $report [format "macro_area %.1f" $macro_area]
puts "signoff: $cells cells, $macros macros"

# Count signal nets that have pins to join but no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "signoff: net [$net getName] has no wire"
  }
}
puts $report "unrouted $unrouted"
puts "signoff: $unrouted signal nets without wires"

close $report
puts "signoff: figures in $report_path"
