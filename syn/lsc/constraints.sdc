# times in ps, ASAP7

# the core pair's clock, 800 MHz
set clock_period 1250
create_clock -name clk -period $clock_period [get_ports clk]

# The cores, the system bus, the APB host and the sources of the other core
# inputs sit beside jf_lsc on the same clock tree, so their flops see the
# clock about when jf_lsc's own flops do. Their port delays are therefore
# given from the clock at one of jf_lsc's flops, which carries the tree's
# delay at each corner once the clock is propagated. Without it, every input
# flop would need the whole insertion delay as hold buffers.
set tree_pin [lindex [all_registers -clock_pins] 0]

# Inputs from their flops: clock-to-q and the wire take up to 30% of the
# period, and at least the fastest clock-to-q.
set core_inputs [get_ports {m_req_*_i* m_ret_* m_misc_i* c_req_*_i* c_ret_* c_misc_i*}]
set sys_inputs [get_ports {sys_req_ready_i sys_rsp_* sys_wrsp_* in_i*}]
set_input_delay -clock clk -reference_pin $tree_pin -max [expr {$clock_period * 0.30}] [concat $core_inputs $sys_inputs]
set_input_delay -clock clk -reference_pin $tree_pin -min [expr {$clock_period * 0.02}] [concat $core_inputs $sys_inputs]

# What the cores and the system take in goes through their own input logic
# before their flops, up to 30% of the period, with no hold margin
set core_outputs [get_ports {m_req_ready_o m_rsp_* m_in_o* m_run_o m_restore_* \
  c_req_ready_o c_rsp_* c_in_o* c_run_o c_restore_*}]
set sys_outputs [get_ports {sys_req_valid_o sys_req_write_o sys_req_addr_o* sys_req_wdata_o* sys_req_strb_o*}]
set_output_delay -clock clk -reference_pin $tree_pin -max [expr {$clock_period * 0.30}] [concat $core_outputs $sys_outputs]
set_output_delay -clock clk -reference_pin $tree_pin -min 0 [concat $core_outputs $sys_outputs]

# APB from the host's flops, with the same budgets
set apb_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set_input_delay -clock clk -reference_pin $tree_pin -max [expr {$clock_period * 0.30}] $apb_inputs
set_input_delay -clock clk -reference_pin $tree_pin -min [expr {$clock_period * 0.02}] $apb_inputs
set apb_outputs [get_ports {pready prdata* pslverr}]
set_output_delay -clock clk -reference_pin $tree_pin -max [expr {$clock_period * 0.30}] $apb_outputs
set_output_delay -clock clk -reference_pin $tree_pin -min 0 $apb_outputs

# rb_req_i and pair_isolate_i come from Jackfish-FCU's clock domain and enter
# through two-chain synchronizers, so no edge relation holds. They keep a
# clocked budget of half a period to bound the wire to the first flops and
# the skew between the chains.
set fcu_inputs [get_ports {rb_req_i pair_isolate_i}]
set_input_delay -clock clk -max [expr {$clock_period * 0.50}] $fcu_inputs
set_input_delay -clock clk -min 0 $fcu_inputs

# rst_n clears the reset synchronizer asynchronously and is released by it,
# so it keeps the same budget as the FCU-side lines
set_input_delay -clock clk -max [expr {$clock_period * 0.50}] [get_ports rst_n]
set_input_delay -clock clk -min 0 [get_ports rst_n]

# No hold check from an asynchronous line: its edge lands anywhere in the
# cycle, and the first flop's metastability is what the synchronizer
# resolves, so hold buffers there would only add area.
set_false_path -hold -from [concat $fcu_inputs [get_ports rst_n]]

# mismatch_o, fatal_o, rb_ack_o and irq_o are flops that the far end
# synchronizes (Jackfish-FCU, the interrupt controller). A quarter period is
# left for the wire, and min 0 keeps every output a flop away.
set fcu_outputs [get_ports {mismatch_o fatal_o rb_ack_o irq_o}]
set_output_delay -clock clk -max [expr {$clock_period * 0.25}] $fcu_outputs
set_output_delay -clock clk -min 0 $fcu_outputs
