# voted registers and their bits per copy
set lbist_voted_bits {
  u_ctrl/u_gate 1 u_ctrl/u_test_mode 1 u_ctrl/u_iso 1 u_ctrl/u_cut_rst_n 1
  u_ctrl/u_hb 2 u_ctrl/u_hb_count 5 u_seq/u_phase 3 u_seq/u_scan_en 1
}

proc lbist_path { inst } {
  return [string map {. / \\ {}} [$inst getName]]
}

# exactly one integrated clock gate cell
proc lbist_check_gate { block } {
  set gates {}
  foreach inst [$block getInsts] {
    if { [string match ICG* [[$inst getMaster] getName]] } {
      lappend gates $inst
    }
  }
  puts "clock gate cells: [llength $gates]"
  if { [llength $gates] != 1 } {
    return [list "[llength $gates] clock gate cells, one expected"]
  }
  return {}
}

# One complex gate per voted bit, because a tree of simple gates can glitch
# when one copy changes, and the votes drive the CUT's asynchronous reset and
# the clock gate's enable.
proc lbist_check_voters { block } {
  set failures {}
  foreach {voted bits} $::lbist_voted_bits {
    set voters {}
    foreach inst [$block getInsts] {
      if { [string match "$voted/u_vote/*" [lbist_path $inst]] } {
        lappend voters [[$inst getMaster] getName]
      }
    }
    set majority [llength [lsearch -all -regexp $voters {^(MAJx|AO222x)}]]
    puts "voter $voted/u_vote: [llength $voters] cells, $majority majority cells, $bits expected"
    if { [llength $voters] != $bits || $majority != $bits } {
      lappend failures "voter of $voted is not one majority cell per bit"
    }
  }
  return $failures
}
