# times in ps, ASAP7

# the CUT's functional clock, 800 MHz
set clock_period 1250
create_clock -name clk -period $clock_period [get_ports clk]

# The CUT clock is clk through the integrated clock gate. It is found by its
# cell, so a netlist without the gate fails here instead of timing a wire.
set gate_cells [get_cells -hierarchical -filter "ref_name =~ ICG*"]
if { [llength $gate_cells] != 1 } {
  error "expected one clock gate cell for cut_clk_o, found [llength $gate_cells]"
}
create_generated_clock -name cut_clk -source [get_ports clk] -divide_by 1 \
  [get_pins -of_objects $gate_cells -filter "direction == output"]

# The APB host sits on the same clock tree, so its port delays are given from
# the clock at one of jf_lbist's flops, which carries the tree's delay once
# the clock is propagated.
set tree_pin [lindex [all_registers -edge_triggered -clock_pins] 0]

# APB from the host's flops: clock-to-q and the wire take up to 30% of the
# period, and at least the fastest clock-to-q. Responses go through the
# host's input logic, up to 30% of the period, with no hold margin.
set apb_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set_input_delay -clock clk -reference_pin $tree_pin -max [expr {$clock_period * 0.30}] $apb_inputs
set_input_delay -clock clk -reference_pin $tree_pin -min [expr {$clock_period * 0.02}] $apb_inputs
set apb_outputs [get_ports {pready prdata* pslverr}]
set_output_delay -clock clk -reference_pin $tree_pin -max [expr {$clock_period * 0.30}] $apb_outputs
set_output_delay -clock clk -reference_pin $tree_pin -min 0 $apb_outputs

# cut_clk_o is also timed as data from clk, which bounds the CUT clock's
# delay through jf_lbist: its fall must reach the port 30% of the period
# before the next edge, so the tree to the gate, the gate and the wire to the
# port take at most 250 ps. The path has a group of its own, so that it is
# reported apart from the logic.
set_output_delay -clock clk -max [expr {$clock_period * 0.30}] [get_ports cut_clk_o]
set_output_delay -clock clk -min 0 [get_ports cut_clk_o]
group_path -name cut_clk_o -to [get_ports cut_clk_o]

# Scan chains of the CUT, clocked by cut_clk. Scan-in goes through the CUT's
# scan multiplexer before the first flop of a chain, and scan-out is the last
# flop's clock-to-q and the wire, with the same budgets as the APB ports.
set scan_in [get_ports cut_scan_in_o*]
set scan_out [get_ports cut_scan_out_i*]
set_output_delay -clock cut_clk -max [expr {$clock_period * 0.30}] $scan_in
set_output_delay -clock cut_clk -min 0 $scan_in
set_input_delay -clock cut_clk -max [expr {$clock_period * 0.30}] $scan_out
set_input_delay -clock cut_clk -min [expr {$clock_period * 0.02}] $scan_out

# Scan-out is sampled on the edge of a shift pulse, before the chain moves, so
# the value launched by one pulse is sampled by the next shift pulse, at least
# two cycles later, because SHIFT_DIV is 2 or more and a settle lies between
# the last capture pulse and the first shift pulse. Setup gets two cycles, and
# hold stays on the launching edge, where the old value must still be sampled.
set_multicycle_path -setup 2 -from $scan_out
set_multicycle_path -hold 1 -from $scan_out

# The scan-in register loads in the cycle after a shift pulse and the next
# pulse comes SHIFT_DIV - 1 cycles later, so setup keeps its single cycle.
# The CUT clock never pulses on the edge at which the register loads, so hold
# is checked against the pulse one cycle earlier.
set_multicycle_path -hold 1 -to $scan_in

# cut_rst_n_o rises one edge before the first CUT pulse after a reset and
# falls on an edge that may carry a last pulse, so it is timed as a
# single-cycle path on cut_clk, with room for the CUT's reset tree.
set_output_delay -clock cut_clk -max [expr {$clock_period * 0.30}] [get_ports cut_rst_n_o]
set_output_delay -clock cut_clk -min 0 [get_ports cut_rst_n_o]

# Test mode, scan enable and isolation change only on an edge E without a CUT
# pulse, and the next pulse comes at E + SE_SETTLE + 1 at the earliest, so
# with SE_SETTLE at least 1 they get two cycles for setup. Hold stays on the
# launching edge.
set cut_controls [get_ports {cut_test_mode_o cut_scan_en_o cut_iso_o}]
set_output_delay -clock cut_clk -max [expr {$clock_period * 0.30}] $cut_controls
set_output_delay -clock cut_clk -min 0 $cut_controls
set_multicycle_path -setup 2 -to $cut_controls
set_multicycle_path -hold 1 -to $cut_controls

# test_ack_i comes from the system's reset or power controller in another
# clock domain and enters through two synchronizer chains, so no edge
# relation holds. It keeps a clocked budget of half a period to bound the
# wire to the first flops and the skew between the chains.
set_input_delay -clock clk -max [expr {$clock_period * 0.50}] [get_ports test_ack_i]
set_input_delay -clock clk -min 0 [get_ports test_ack_i]

# rst_n clears the reset synchronizer asynchronously and is released by it,
# so it keeps the same budget
set_input_delay -clock clk -max [expr {$clock_period * 0.50}] [get_ports rst_n]
set_input_delay -clock clk -min 0 [get_ports rst_n]

# No hold check from an asynchronous line: its edge lands anywhere in the
# cycle, and the first flop's metastability is what the synchronizer
# resolves, so hold buffers there would only add area.
set_false_path -hold -from [get_ports {test_ack_i rst_n}]

# test_req_o, the fault levels and irq_o are flops that the far end
# synchronizes (the system, Jackfish-FCU, the interrupt controller). A
# quarter period is left for the wire, and min 0 keeps every output a flop
# away.
set far_outputs [get_ports {test_req_o fail_o timeout_o error_o irq_o}]
set_output_delay -clock clk -max [expr {$clock_period * 0.25}] $far_outputs
set_output_delay -clock clk -min 0 $far_outputs
