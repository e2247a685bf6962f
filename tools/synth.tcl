# Synthesis of the full design

set top      $::env(SYNTH_TOP)
set out_dir  $::env(SYNTH_DIR)
set threads  $::env(SYNTH_THREADS)

# Name the netlist after the block, which may be the top with other parameters
set name $top
if {[info exists ::env(SYNTH_NAME)] && $::env(SYNTH_NAME) ne ""} {
  set name $::env(SYNTH_NAME)
}
set parameters {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  set parameters $::env(SYNTH_PARAMETERS)
}

# Expand a file list, paths relative to the list under -F
proc read_filelist {path files_var includes_var} {
  upvar $files_var files
  upvar $includes_var includes
  set dir [file dirname $path]
  set handle [open $path]
  set text [read $handle]
  close $handle
  regsub -all -line {(//|#).*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -F {
        incr i
        read_filelist [file join $dir [lindex $words $i]] files includes
      }
      -f {
        incr i
        read_filelist [lindex $words $i] files includes
      }
      +incdir+* {
        foreach include [lrange [split $word +] 2 end] {
          if {$include ne ""} {
            lappend includes [file join $dir $include]
          }
        }
      }
      -* {
        error "unsupported option $word in $path"
      }
      default {
        lappend files [file join $dir $word]
      }
    }
  }
}

set files {}
set includes {}
read_filelist $::env(SYNTH_FILELIST) files includes
puts "synth: $top from [llength $files] files"
if {$name ne $top || [llength $parameters] > 0} {
  puts "synth: block $name, parameters [expr {[llength $parameters] ? $parameters : {as written}}]"
}

# Read libraries, slow corner, macros last
set_thread_count $threads
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_lef -tech $::env(SYNTH_LEF)
foreach lef $::env(SYNTH_CELL_LEFS) {
  read_lef -library $lef
}

# Bind instances laid out apart to the cells of their timing models
# SYNTH_MACRO_CELLS holds path=cell pairs. A configuration puts each cell in
# place of its instance, so the netlist keeps the instance under the cell's
# name, which the router's abstract of it carries. The cells' Liberty files
# come among SYNTH_LIBS.
set options {}
if {[info exists ::env(SYNTH_MACRO_CELLS)] && [string trim $::env(SYNTH_MACRO_CELLS)] ne ""} {
  set config_file $out_dir/macro_cells.sv
  set handle [open $config_file w]
  puts $handle "config macro_cells;"
  puts $handle "  design work.$top;"
  puts $handle "  default liblist work;"
  foreach pair $::env(SYNTH_MACRO_CELLS) {
    if {![regexp {^([A-Za-z_][A-Za-z0-9_.]*)=([A-Za-z_][A-Za-z0-9_]*)$} $pair -> path cell]} {
      error "SYNTH_MACRO_CELLS entry $pair is not path=cell"
    }
    puts $handle "  instance $top.$path use $cell #();"
    puts "synth: $path stands as cell $cell"
  }
  puts $handle "endconfig"
  close $handle
  lappend files $config_file
  lappend options -config macro_cells
}

# Read the design
foreach include $includes {
  lappend options -include $include
}
foreach parameter $parameters {
  if {![regexp {^[A-Za-z_][A-Za-z0-9_]*=\S+$} $parameter]} {
    error "SYNTH_PARAMETERS entry $parameter is not name=value"
  }
  lappend options -parameter $parameter
}
read_rtl -top $top -ignore_assertions {*}$options $files

# Keep register polarity so that the equivalence check can pair registers
set_design_rules -same_polarity -no_loops

# Group the cells by module, or build flat
# Logic is still optimised across module borders. In a large design a kept
# module that is repeated, such as the root table of both decoders, is built
# once, and FLOW-040 then gives the timing of the whole under ideal clocks
# instead of the layout estimate. make synth therefore takes its verdict from a
# flat build and counts the units in a second, grouped build.
set grouping modules
if {[info exists ::env(SYNTH_GROUPING)] && $::env(SYNTH_GROUPING) ne ""} {
  set grouping $::env(SYNTH_GROUPING)
}
switch -- $grouping {
  modules { set_keep_hierarchy -all -across }
  flat    {}
  default { error "SYNTH_GROUPING must be modules or flat, not $grouping" }
}
puts "synth: grouping $grouping"

link_design $top
read_sdc $::env(SYNTH_SDC)

# Keep registers by name where a unit's equivalence check cannot pair them
if {[info exists ::env(SYNTH_REGISTERS)] && $::env(SYNTH_REGISTERS) eq "keep"} {
  set_register_policy keep
}

# Build
synthesize -stages $out_dir/stages
report_results
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 20 > $out_dir/timing.txt
report_worst_slack -max > $out_dir/worst_slack.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
write_netlist -flat $out_dir/$name.v

# Rename the flat netlist's one module to the block
if {$name ne $top} {
  set handle [open $out_dir/$name.v]
  set text [read $handle]
  close $handle
  set count [regsub -all -line "^module ${top}\\(" $text "module ${name}(" text]
  if {$count != 1} {
    error "found $count modules named $top in $out_dir/$name.v, expected one"
  }
  set handle [open $out_dir/$name.v w]
  puts -nonewline $handle $text
  close $handle
}

if {$grouping eq "modules"} {
  write_netlist $out_dir/units.v
  puts "synth: netlist $out_dir/$name.v, grouped by module in $out_dir/units.v"
} else {
  puts "synth: netlist $out_dir/$name.v"
}
