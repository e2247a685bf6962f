# Abstract timing check

# Time the paths through each port of the routed block or of its timing models
# ABSTRACT_CHECK_SIDE picks the view. The routed block is timed as the abstract
# step times it, with the routed parasitics and no source latency, so the two
# reports differ only by what the models leave out.
source $::env(SCRIPTS_DIR)/util.tcl
set side $::env(ABSTRACT_CHECK_SIDE)
set top $::env(DESIGN_NAME)
set results $::env(RESULTS_DIR)
set report_path $::env(REPORTS_DIR)/abstract_$side.rpt
set input_transition 0.15
if {[env_var_exists_and_non_empty ABSTRACT_CHECK_TRANSITION]} {
  set input_transition $::env(ABSTRACT_CHECK_TRANSITION)
}

# Read the routed constraints with one transition at every input
# A model holds each input pin as one lumped capacitance, so the driving cell
# of the constraints sees more load there than through the resistance of the
# routed port net, and its later and slower edge reads as hold slack that the
# block does not have (up to 0.044 ns on the decoder's long inputs). Both sides
# therefore drop the driving cells and take the same transition at the port.
proc read_check_constraints {results transition} {
  set handle [open $results/6_final.sdc]
  set lines [split [read $handle] \n]
  close $handle
  set kept {}
  set dropped 0
  foreach line $lines {
    if {[string match "set_driving_cell *" $line]} {
      incr dropped
    } else {
      lappend kept $line
    }
  }
  set path $::env(OBJECTS_DIR)/6_final_check.sdc
  set handle [open $path w]
  puts $handle [join $kept \n]
  close $handle
  read_sdc $path
  set_input_transition $transition [all_inputs -no_clocks]
  puts "check_abstract: $dropped driving cells replaced by a transition of $transition ns at every input"
}

if {$side eq "block"} {
  # Load the routed block as the flow's load_design does, but for the constraints
  source_env_var_if_exists PLATFORM_TCL
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  read_db {*}[hier_options] $results/6_final.odb
  read_check_constraints $results $input_transition
  if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
    source $::env(PLATFORM_DIR)/derate.tcl
  }
  if {[env_var_exists_and_non_empty LAYER_PARASITICS_FILE]} {
    source $::env(LAYER_PARASITICS_FILE)
  } else {
    source $::env(PLATFORM_DIR)/setRC.tcl
  }
  read_spef $results/6_final.spef
  set_propagated_clock [all_clocks]
  set_clock_latency -source 0 [all_clocks]
} elseif {$side eq "model"} {
  # Read each corner's model beside the cells that the constraints name
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  foreach corner $::env(CORNERS) {
    read_liberty -corner $corner $results/${top}_$corner.lib
  }

  # Wrap the model cell in a module with the block's own ports
  set handle [open $results/6_final.v]
  set netlist [read $handle]
  close $handle
  if {![regexp "module\\s+$top\\s*\\((\[^)\]*)\\);" $netlist -> port_list]} {
    error "check_abstract: no port list of $top in 6_final.v"
  }
  set declarations [regexp -all -inline -line {^\s*(?:input|output)\s[^;]*;} $netlist]
  set connections {}
  foreach port [split $port_list ,] {
    set port [string trim $port]
    lappend connections ".$port\($port\)"
  }
  set wrapper $::env(OBJECTS_DIR)/${top}_model.v
  set handle [open $wrapper w]
  puts $handle "module ${top}_model ([join [split $port_list \n] { }]);"
  puts $handle [join $declarations \n]
  puts $handle "  $top block ([join $connections {, }]);"
  puts $handle "endmodule"
  close $handle

  read_verilog $wrapper
  link_design ${top}_model
  read_check_constraints $results $input_transition
} else {
  error "check_abstract: ABSTRACT_CHECK_SIDE must be block or model, not $side"
}

# Record the worst slack through each port
set report [open $report_path w]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
puts $report "ports [llength $inputs] [llength $outputs]"
puts $report "input_transition $input_transition"
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set kind [expr {$check eq "max" ? "setup" : "hold"}]
    foreach direction {in out} {
      set ports [expr {$direction eq "in" ? $inputs : $outputs}]
      set side_option [expr {$direction eq "in" ? "-from" : "-to"}]
      foreach port $ports {
        set paths [find_timing_paths $side_option $port -path_delay $check -corner $corner \
          -group_path_count 1]
        set slack none
        if {[llength $paths] > 0} {
          set slack [format %.4f [get_property [lindex $paths 0] slack]]
        }
        puts $report "port [get_full_name $port] $direction $kind $corner $slack"
      }
    }
  }
}
close $report
puts "check_abstract: $side port slacks in $report_path"
