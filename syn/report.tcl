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
  if { [$master isSequential] } {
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

# every input port has a delay and every endpoint is timed
if { ![check_setup -verbose -no_input_delay -unconstrained_endpoints] } {
  lappend failures "unconstrained ports or endpoints"
}

set latches [llength [all_registers -level_sensitive]]
puts "latches: $latches"
if { $latches != 0 } {
  lappend failures "$latches latches"
}

# Time the clock group alone, so no recovery or removal check, because the
# reset tree is not buffered before placement.
proc worst_slack { delay corner } {
  set path [lindex [find_timing_paths -path_delay $delay -corner $corner -path_group clk] 0]
  return [get_property $path slack]
}

puts "\nsetup, corner WC"
report_checks -path_delay max -corner WC -path_group clk -group_path_count 10 -format end
report_checks -path_delay max -corner WC -path_group clk -fields {fanout slew cap} -digits 1

puts "\nhold, corner BC"
report_checks -path_delay min -corner BC -path_group clk -group_path_count 5 -format end

puts [format "worst setup slack (WC): %.1f ps" [worst_slack max WC]]
puts [format "worst hold slack (BC, ideal clock): %.1f ps" [worst_slack min BC]]

if { [llength $failures] == 0 } {
  puts "synth checks: pass"
} else {
  puts "synth checks: FAIL ([join $failures {; }])"
  exit 1
}
