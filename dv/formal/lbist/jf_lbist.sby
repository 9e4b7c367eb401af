# jf_lbist at its min build (8 chains, CHAIN_LEN_W 6, PATTERN_W 8), with the
# register file's outputs and the signature compare cut and given back by the
# harness. prove and reset show the settle rule, one MISR word per unload
# pulse and the session window for every configuration in range, by
# k-induction at depth 20, with reset in the first step or in any step. bound
# holds SHIFT_DIV to 3, SE_SETTLE, CAPTURE_PULSES, CHAIN_LEN and PATTERNS to 2,
# PERIOD to 12 and QUIESCE_TIMEOUT to 8, and is bounded at depth 72 from any
# IDLE state the prove task allows. The longest session within these limits
# lasts 69 cycles, so bound shows the session bound for every session. boot
# is bounded at depth 40 from reset and checks the hand-back after reset.
# cover reaches a timeout, an unload of the third pattern, an abort in TEST
# and a passing session, within 80 steps.
[tasks]
prove
reset
bound
boot
cover

[options]
prove: mode prove
prove: depth 20
reset: mode prove
reset: depth 20
bound: mode bmc
bound: depth 72
boot: mode bmc
boot: depth 40
cover: mode cover
cover: depth 80

[engines]
prove: smtbmc bitwuzla
reset: smtbmc bitwuzla
bound: smtbmc bitwuzla
boot: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top jf_lbist_formal -G FREE_RESET=0 -G BOUND=0 -F rtl/jf_lbist.f jf_lbist_props.sv jf_lbist_formal.sv
reset: read_slang --top jf_lbist_formal -G FREE_RESET=1 -G BOUND=0 -F rtl/jf_lbist.f jf_lbist_props.sv jf_lbist_formal.sv
bound: read_slang --top jf_lbist_formal -G FREE_RESET=0 -G BOUND=1 -F rtl/jf_lbist.f jf_lbist_props.sv jf_lbist_formal.sv
boot: read_slang --top jf_lbist_formal -G FREE_RESET=0 -G BOUND=0 -F rtl/jf_lbist.f jf_lbist_props.sv jf_lbist_formal.sv
cover: read_slang --top jf_lbist_formal -G FREE_RESET=1 -G BOUND=0 -F rtl/jf_lbist.f jf_lbist_props.sv jf_lbist_formal.sv
prep -top jf_lbist_formal
cutpoint w:u_dut.start_cmd w:u_dut.abort_cmd w:u_dut.clear_fail w:u_dut.clear_timeout w:u_dut.clear_error
cutpoint w:u_dut.periodic w:u_dut.period w:u_dut.quiesce_timeout w:u_dut.cfg_parity_err
cutpoint w:u_dut.shift_div w:u_dut.se_settle w:u_dut.capture w:u_dut.chain_len w:u_dut.patterns
cutpoint w:u_dut.seed w:u_dut.signature w:u_dut.chain_mask w:u_dut.match
prove: chformal -assert -remove c:u_dut.u_props.p_boot_release c:u_dut.u_props.p_request_to_release c:u_dut.u_props.p_release_end
reset: chformal -assert -remove c:u_dut.u_props.p_boot_release c:u_dut.u_props.p_request_to_release c:u_dut.u_props.p_release_end
bound: chformal -assert -remove c:u_dut.u_props.p_settle c:u_dut.u_props.p_clock_off c:u_dut.u_props.p_sample_* c:u_dut.u_props.p_compact_*
bound: chformal -assert -remove c:u_dut.u_props.p_pattern_done_* c:u_dut.u_props.p_rise_after_capture
bound: chformal -assert -remove c:u_dut.u_props.p_window_entry c:u_dut.u_props.p_functional_outside c:u_dut.u_props.p_boot_release

[files]
rtl ../../../rtl
../../lbist/checkers/jf_lbist_props.sv
jf_lbist_formal.sv
