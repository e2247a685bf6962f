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

if {$side eq "block"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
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
  read_sdc $results/6_final.sdc
} else {
  error "check_abstract: ABSTRACT_CHECK_SIDE must be block or model, not $side"
}

# Record the worst slack through each port
set report [open $report_path w]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
puts $report "ports [llength $inputs] [llength $outputs]"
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
