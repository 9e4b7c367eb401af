# jf_input at NUM_FAULTS 16: an enabled occurrence sets status, status stays
# until cleared and has a cause, occurrences are rising edges of the gated
# level, the filter runs on the late chain's sample and follows a chain that
# is one cycle late, and the chain fault comes only from the same difference
# on two consecutive cycles, by k-induction; chain B is a cut point, so it
# takes any value; cover shows the cases are reachable
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --top jf_input_formal jf_defs.vh jf_sync.v jf_input.v jf_input_formal.sv
prep -top jf_input_formal
cutpoint w:u_dut.u_sync_b.stage2_q

[files]
../../rtl/include/jf_defs.vh
../../rtl/jf_sync.v
../../rtl/jf_input.v
jf_input_formal.sv
