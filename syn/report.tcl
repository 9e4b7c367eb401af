source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set failures {}

# cells, flops and area per unit
array set cells {}
array set flops {}
array set area {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set path [split [string map {. /} [$inst getName]] /]
  if { [llength $path] > 1 } {
    set unit [lindex $path 0]
  } else {
    set unit (top)
  }
  if { ![info exists cells($unit)] } {
    set cells($unit) 0
    set flops($unit) 0
    set area($unit) 0.0
  }
  incr cells($unit)
  if { [$master isSequential] && ![string match ICG* [$master getName]] } {
    incr flops($unit)
  }
  set area($unit) [expr { $area($unit) + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}

puts ""
puts [format "%-14s %8s %8s %12s" unit cells flops "area (um2)"]
set total_cells 0
set total_flops 0
set total_area 0.0
foreach unit [lsort [array names cells]] {
  puts [format "%-14s %8d %8d %12.1f" $unit $cells($unit) $flops($unit) $area($unit)]
  incr total_cells $cells($unit)
  incr total_flops $flops($unit)
  set total_area [expr { $total_area + $area($unit) }]
}
puts [format "%-14s %8d %8d %12.1f" total $total_cells $total_flops $total_area]

# flops under one instance path
proc count_flops { prefix } {
  set count 0
  foreach inst [[ord::get_db_block] getInsts] {
    set name [string map {. / \\ {}} [$inst getName]]
    if { ([string match "$prefix/*" $name] || [string match "$prefix\\\[*" $name])
         && [[$inst getMaster] isSequential] } {
      incr count
    }
  }
  return $count
}

# redundant copies must survive as separate flops
puts ""
if { $::env(DESIGN_NAME) == "jf_lsc" } {
  # both core-facing compare inputs
  set groups {
    {u_cmp/m_q u_cmp/c_q}
  }
} elseif { $::env(DESIGN_NAME) == "jf_lbist" } {
  # voted copies of the CUT controls, the hand-back and the sequencer phase
  source [file dirname [info script]]/lbist/checks.tcl
  set groups {}
  foreach {voted bits} $lbist_voted_bits {
    set counts {}
    foreach copy {u_copy_a u_copy_b u_copy_c} {
      lappend counts [count_flops $voted/$copy]
    }
    puts "copies $voted/u_copy_a, _b, _c: [join $counts {, }] flops, $bits each expected"
    if { [lsort -unique $counts] != $bits } {
      lappend failures "voted copies of $voted differ or are missing"
    }
  }
  set failures [concat $failures [lbist_check_voters $block]]
} else {
  set groups {
    {u_core/u_reaction_a u_core/u_reaction_b}
    {u_core/u_errout_a u_core/u_errout_b}
    {u_log/u_ts_a u_log/u_ts_b u_log/u_ts_c}
  }
}
foreach copies $groups {
  set counts {}
  foreach copy $copies {
    lappend counts [count_flops $copy]
  }
  puts "copies [join $copies {, }]: [join $counts {, }] flops"
  if { [lsort -unique $counts] != [lindex $counts 0] || [lindex $counts 0] == 0 } {
    lappend failures "copies of [lindex $copies 0] differ or are missing"
  }
}

# both synchronizer chains of every fault line, acknowledge and the reset, two
# flops per bit, with the widths taken from the ports
proc count_bits { port } {
  set count 0
  foreach bterm [[ord::get_db_block] getBTerms] {
    if { [string match "$port\\\[*" [$bterm getName]] || [$bterm getName] == $port } {
      incr count
    }
  }
  return $count
}

if { $::env(DESIGN_NAME) == "jf_fcu" } {
  set lines [count_bits fault_i]
  set acks [expr { [count_bits rb_ack_i] + 2 }]
  set chains [list \
    u_input/u_sync_a $lines u_input/u_sync_b $lines \
    u_ack_sync/u_chain_a $acks u_ack_sync/u_chain_b $acks \
    u_reset_sync/u_chain_a 1 u_reset_sync/u_chain_b 1]
  foreach {chain bits} $chains {
    set count [count_flops $chain]
    puts "chain $chain: $count flops, [expr { 2 * $bits }] expected"
    if { $bits == 0 || $count != 2 * $bits } {
      lappend failures "synchronizer chain $chain has $count flops"
    }
  }

  # second copies of the log and transfer control words, one flop per bit
  set words {
    u_log/u_queue/u_occupancy_b 2 u_log/u_queue/u_next_index_b 10
    u_log/u_fifo/u_count_b 7 u_log/u_fifo/u_head_valid_b 1 u_log/u_fifo/u_bypass_b 1
    u_regs/u_apb/u_state_b 2
  }
  foreach {copy bits} $words {
    set count [count_flops $copy]
    puts "copy $copy: $count flops, $bits expected"
    if { $count != $bits } {
      lappend failures "second copy $copy has $count flops"
    }
  }
  set pointers [list [count_flops u_log/u_fifo/u_read_ptr_b] [count_flops u_log/u_fifo/u_write_ptr_b]]
  puts "copies u_log/u_fifo/u_read_ptr_b, u_log/u_fifo/u_write_ptr_b: [join $pointers {, }] flops"
  if { [lindex $pointers 0] == 0 || [lindex $pointers 0] != [lindex $pointers 1] } {
    lappend failures "second copies of the log pointers differ or are missing"
  }
}

# The CUT clock must leave through the one integrated clock gate cell, which
# drives cut_clk_o. A gate built from a latch and an AND cell would not be
# timed as a clock gate.
if { $::env(DESIGN_NAME) == "jf_lbist" } {
  set gate_failures [lbist_check_gate $block]
  set failures [concat $failures $gate_failures]
  if { [llength $gate_failures] == 0 } {
    set gate {}
    foreach inst [$block getInsts] {
      if { [string match ICG* [[$inst getMaster] getName]] } {
        set gate $inst
      }
    }
    set gate_out [$gate findITerm GCLK]
    set port [$block findBTerm cut_clk_o]
    if { $gate_out == "NULL" || $port == "NULL" || [$gate_out getNet] == "NULL"
         || [$gate_out getNet] != [$port getNet] } {
      lappend failures "the clock gate cell does not drive cut_clk_o"
    } else {
      puts "clock gate [$gate getName] ([[$gate getMaster] getName]) drives cut_clk_o"
    }
  }
}

# every input port has a delay and every endpoint is timed
if { ![check_setup -verbose -no_input_delay -unconstrained_endpoints] } {
  lappend failures "unconstrained ports or endpoints"
}

set latches [llength [all_registers -level_sensitive]]
puts "latches: $latches"
if { $latches != 0 } {
  lappend failures "$latches latches"
}

# Time the clock groups alone, so no recovery or removal check, because the
# reset tree is not buffered before placement.
set clock_groups {}
foreach clock [all_clocks] {
  lappend clock_groups [get_property $clock name]
}

proc worst_slack { delay corner } {
  set worst {}
  foreach group $::clock_groups {
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner -path_group $group] 0]
    if { $path != "" && ($worst == "" || [get_property $path slack] < $worst) } {
      set worst [get_property $path slack]
    }
  }
  if { $worst == "" } {
    puts "synth checks: FAIL (no $delay path timed at $corner)"
    exit 1
  }
  return $worst
}

foreach group $clock_groups {
  puts "\nsetup, corner WC"
  report_checks -path_delay max -corner WC -path_group $group -group_path_count 10 -format end
  report_checks -path_delay max -corner WC -path_group $group -fields {fanout slew cap} -digits 1

  puts "\nhold, corner BC"
  report_checks -path_delay min -corner BC -path_group $group -group_path_count 5 -format end
}

set setup_slack [worst_slack max WC]
set hold_slack [worst_slack min BC]
puts [format "worst setup slack (WC): %.1f ps" $setup_slack]
puts [format "worst hold slack (BC, ideal clock): %.1f ps" $hold_slack]
if { $setup_slack < 0 } {
  lappend failures "negative setup slack at WC"
}
if { $hold_slack < 0 } {
  lappend failures "negative hold slack at BC"
}

# the CUT clock timed as data, apart from the logic
if { $::env(DESIGN_NAME) == "jf_lbist" } {
  foreach {delay corner check} {max WC setup min BC hold} {
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner -path_group cut_clk_o] 0]
    if { $path == "" } {
      lappend failures "cut_clk_o has no $check path at $corner"
      continue
    }
    set slack [get_property $path slack]
    puts [format "cut_clk_o %s slack (%s, ideal clock): %.1f ps" $check $corner $slack]
    if { $slack < 0 } {
      lappend failures "negative $check slack on cut_clk_o at $corner"
    }
  }

  # test mode, scan enable and isolation, two-cycle paths
  set cut_controls [get_ports {cut_test_mode_o cut_scan_en_o cut_iso_o}]
  foreach {delay corner check} {max WC setup min BC hold} {
    set path [lindex [find_timing_paths -to $cut_controls -path_delay $delay -corner $corner -sort_by_slack] 0]
    if { $path == "" } {
      lappend failures "CUT controls have no $check path at $corner"
      continue
    }
    set slack [get_property $path slack]
    puts [format "CUT controls %s slack (%s, ideal clock): %.1f ps" $check $corner $slack]
    if { $slack < 0 } {
      lappend failures "negative $check slack on the CUT controls at $corner"
    }
  }
}

if { [llength $failures] == 0 } {
  puts "synth checks: pass"
} else {
  puts "synth checks: FAIL ([join $failures {; }])"
  exit 1
}
