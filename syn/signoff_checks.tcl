# Routed timing and routing checks

set problems {}

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set kind [expr {$check eq "max" ? "setup" : "hold"}]
    set paths [find_timing_paths -path_delay $check -corner $corner -group_path_count 1 \
      -sort_by_slack]
    if {[llength $paths] == 0} {
      lappend problems "no timed $kind path at the $corner corner"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "signoff: %s %s worst slack %.3f ns" $corner $kind $slack]
    if {$slack < 0} {
      lappend problems "$kind slack $slack at the $corner corner"
    }
  }
}

# Count router violations and open nets
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_report]} {
  lappend problems "no router report $drc_report"
} elseif {[file size $drc_report] > 0} {
  set handle [open $drc_report]
  set violations [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  lappend problems "$violations router violations in $drc_report"
}
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signoff: $unrouted signal nets without wires"
if {$unrouted > 0} {
  lappend problems "$unrouted signal nets without wires"
}

if {[llength $problems] > 0} {
  foreach problem $problems {
    puts "signoff: FAIL, $problem"
  }
  error "routed design fails sign-off checks"
}
puts "signoff: PASS"
