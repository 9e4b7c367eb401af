source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set block [ord::get_db_block]
set failures {}

# a missing report or extraction is a failure, never a pass
foreach required [list $::env(RESULTS_DIR)/6_final.spef $::env(REPORTS_DIR)/5_route_drc.rpt] {
  if { ![file exists $required] } {
    puts "pnr checks: FAIL (missing $required)"
    exit 1
  }
}
read_spef $::env(RESULTS_DIR)/6_final.spef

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
set stream [open $::env(REPORTS_DIR)/5_route_drc.rpt]
foreach line [split [read $stream] "\n"] {
  if { [string match "violation type:*" [string trim $line]] } {
    incr violations
  }
}
close $stream
puts "router violations: $violations"
if { $violations != 0 } {
  lappend failures "$violations router violations"
}

# every input port has a delay and every endpoint is timed
if { ![check_setup -verbose -no_input_delay -unconstrained_endpoints] } {
  lappend failures "unconstrained ports or endpoints"
}

# setup and hold at both corners
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack]
    if { [llength $paths] == 0 } {
      lappend failures "no $check path timed at $corner"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "worst %s slack (%s): %.1f ps" $check $corner $slack]
    if { $slack < 0 } {
      lappend failures "negative $check slack at $corner"
      report_checks -path_delay $delay -corner $corner -fields {fanout slew cap} -digits 1
    }
  }
}

# jf_lbist: test mode, scan enable and isolation on their two-cycle paths
if { $::env(DESIGN_NAME) == "jf_lbist" } {
  set cut_controls [get_ports {cut_test_mode_o cut_scan_en_o cut_iso_o}]
  foreach corner $::env(CORNERS) {
    foreach {delay check} {max setup min hold} {
      set path [lindex [find_timing_paths -to $cut_controls -path_delay $delay -corner $corner -sort_by_slack] 0]
      if { $path == "" } {
        lappend failures "CUT controls have no $check path at $corner"
        continue
      }
      set slack [get_property $path slack]
      puts [format "CUT controls %s slack (%s): %.1f ps" $check $corner $slack]
      if { $slack < 0 } {
        lappend failures "negative $check slack on the CUT controls at $corner"
      }
    }
  }
}

# jf_lbist: the one clock gate cell and the voters survive the layout
if { $::env(DESIGN_NAME) == "jf_lbist" } {
  source [file dirname [info script]]/lbist/checks.tcl
  set failures [concat $failures [lbist_check_gate $block] [lbist_check_voters $block]]
}

set design_area [sta::format_area [rsz::design_area] 1]
puts "design area: $design_area um2, instances: [llength [$block getInsts]]"

if { [llength $failures] == 0 } {
  puts "pnr checks: pass"
} else {
  puts "pnr checks: FAIL ([join $failures {; }])"
  exit 1
}
