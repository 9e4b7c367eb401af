source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set block [ord::get_db_block]
set failures {}

if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -placement
}

# every signal net with a load is routed
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "unrouted nets: $unrouted"
if { $unrouted != 0 } {
  lappend failures "$unrouted unrouted nets"
}

# router violations
set violations 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_report] } {
  set stream [open $drc_report]
  foreach line [split [read $stream] "\n"] {
    if { [string match "violation type:*" [string trim $line]] } {
      incr violations
    }
  }
  close $stream
}
puts "router violations: $violations"
if { $violations != 0 } {
  lappend failures "$violations router violations"
}

# setup and hold at both corners
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set slack [get_property [find_timing_paths -path_delay $delay -corner $corner] slack]
    puts [format "worst %s slack (%s): %.1f ps" $check $corner $slack]
    if { $slack < 0 } {
      lappend failures "negative $check slack at $corner"
      report_checks -path_delay $delay -corner $corner -fields {fanout slew cap} -digits 1
    }
  }
}

set design_area [sta::format_area [rsz::design_area] 1]
puts "design area: $design_area um2, instances: [llength [$block getInsts]]"

if { [llength $failures] == 0 } {
  puts "pnr checks: pass"
} else {
  puts "pnr checks: FAIL ([join $failures {; }])"
  exit 1
}
