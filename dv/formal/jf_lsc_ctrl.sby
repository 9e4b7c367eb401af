# jf_lsc_ctrl with jf_lsc_ckpt at STATE_WORDS 16 (LAG does not reach these
# units), the comparator, bus unit and register file cut to their ports:
# transitions, final states, outputs to Jackfish-FCU, the restore time and
# the safe state, unbounded by k-induction at depth 4. prove applies reset in
# the first step only, reset lets it assert again in any later step, and upset
# also frees the state parity bit on every cycle. bound holds rb_req_i until
# rb_ack_o, keeps pair_isolate_i low and every fatal cause away, and lets the
# bus unit report idle within 4 cycles of DRAIN, to prove that ACKED follows
# in time. The coders of jf_lsc_ckpt are replaced by the code functions, which
# jf_lsc_ckpt.sby proves equal to them. cover, with reset free, shows the cases
# are reachable, and reach shows the same for the recovery under the bound
# task's assumptions.
[tasks]
prove
reset
upset
bound
cover
reach

[options]
prove: mode prove
prove: depth 4
reset: mode prove
reset: depth 4
upset: mode prove
upset: depth 4
bound: mode prove
bound: depth 4
cover: mode cover
cover: depth 50
reach: mode cover
reach: depth 50

[engines]
prove: smtbmc bitwuzla
reset: smtbmc bitwuzla
upset: smtbmc bitwuzla
bound: smtbmc bitwuzla
cover: smtbmc yices
reach: smtbmc yices

[script]
prove: read_slang --top jf_lsc_ctrl_formal -G FREE_RESET=0 -G BOUND=0 jf_sync.v jf_ack_sync.v jf_ram.v jf_lsc_secded_enc.v jf_lsc_secded_dec.v jf_lsc_ckpt.v jf_lsc_ctrl.v jf_lsc_ckpt_code_pkg.sv jf_lsc_ctrl_checker.sv jf_lsc_ckpt_checker.sv jf_lsc_ctrl_timing_checker.sv jf_lsc_ctrl_bind.sv jf_lsc_ckpt_bind.sv jf_lsc_ctrl_formal.sv
reset: read_slang --top jf_lsc_ctrl_formal -G FREE_RESET=1 -G BOUND=0 jf_sync.v jf_ack_sync.v jf_ram.v jf_lsc_secded_enc.v jf_lsc_secded_dec.v jf_lsc_ckpt.v jf_lsc_ctrl.v jf_lsc_ckpt_code_pkg.sv jf_lsc_ctrl_checker.sv jf_lsc_ckpt_checker.sv jf_lsc_ctrl_timing_checker.sv jf_lsc_ctrl_bind.sv jf_lsc_ckpt_bind.sv jf_lsc_ctrl_formal.sv
upset: read_slang --top jf_lsc_ctrl_formal -G FREE_RESET=0 -G BOUND=0 jf_sync.v jf_ack_sync.v jf_ram.v jf_lsc_secded_enc.v jf_lsc_secded_dec.v jf_lsc_ckpt.v jf_lsc_ctrl.v jf_lsc_ckpt_code_pkg.sv jf_lsc_ctrl_checker.sv jf_lsc_ckpt_checker.sv jf_lsc_ctrl_timing_checker.sv jf_lsc_ctrl_bind.sv jf_lsc_ckpt_bind.sv jf_lsc_ctrl_formal.sv
bound: read_slang --top jf_lsc_ctrl_formal -G FREE_RESET=0 -G BOUND=1 jf_sync.v jf_ack_sync.v jf_ram.v jf_lsc_secded_enc.v jf_lsc_secded_dec.v jf_lsc_ckpt.v jf_lsc_ctrl.v jf_lsc_ckpt_code_pkg.sv jf_lsc_ctrl_checker.sv jf_lsc_ckpt_checker.sv jf_lsc_ctrl_timing_checker.sv jf_lsc_ctrl_bind.sv jf_lsc_ckpt_bind.sv jf_lsc_ctrl_formal.sv
cover: read_slang --top jf_lsc_ctrl_formal -G FREE_RESET=1 -G BOUND=0 jf_sync.v jf_ack_sync.v jf_ram.v jf_lsc_secded_enc.v jf_lsc_secded_dec.v jf_lsc_ckpt.v jf_lsc_ctrl.v jf_lsc_ckpt_code_pkg.sv jf_lsc_ctrl_checker.sv jf_lsc_ckpt_checker.sv jf_lsc_ctrl_timing_checker.sv jf_lsc_ctrl_bind.sv jf_lsc_ckpt_bind.sv jf_lsc_ctrl_formal.sv
reach: read_slang --top jf_lsc_ctrl_formal -G FREE_RESET=0 -G BOUND=1 jf_sync.v jf_ack_sync.v jf_ram.v jf_lsc_secded_enc.v jf_lsc_secded_dec.v jf_lsc_ckpt.v jf_lsc_ctrl.v jf_lsc_ckpt_code_pkg.sv jf_lsc_ctrl_checker.sv jf_lsc_ckpt_checker.sv jf_lsc_ctrl_timing_checker.sv jf_lsc_ctrl_bind.sv jf_lsc_ckpt_bind.sv jf_lsc_ctrl_formal.sv
prep -top jf_lsc_ctrl_formal
cutpoint w:u_ckpt.word_data w:u_ckpt.word_single w:u_ckpt.word_double w:u_ckpt.word_fixed
cutpoint w:u_ckpt.pc_data w:u_ckpt.pc_single w:u_ckpt.pc_double w:u_ckpt.pc_fixed w:u_ckpt.boot_code
upset: cutpoint w:u_ctrl.state_parity_q
bound: chformal -assert -remove c:u_ckpt.u_ckpt_checker.*

[files]
../../rtl/include/jf_lsc_defs.vh
../../rtl/jf_sync.v
../../rtl/jf_ack_sync.v
../../rtl/jf_ram.v
../../rtl/jf_lsc_secded_enc.v
../../rtl/jf_lsc_secded_dec.v
../../rtl/jf_lsc_ckpt.v
../../rtl/jf_lsc_ctrl.v
../lsc/checkers/jf_lsc_ckpt_code_pkg.sv
../lsc/checkers/jf_lsc_ctrl_checker.sv
../lsc/checkers/jf_lsc_ckpt_checker.sv
../lsc/checkers/jf_lsc_ctrl_timing_checker.sv
../lsc/checkers/jf_lsc_ctrl_bind.sv
../lsc/checkers/jf_lsc_ckpt_bind.sv
jf_lsc_ctrl_formal.sv
