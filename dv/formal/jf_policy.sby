# jf_policy at NUM_FAULTS 16, NUM_PAIRS 2: escalation raises by exactly one
# level and never raises an interrupt fault or a fatal one to fatal, a fatal
# occurrence always requests fatal, by k-induction; cover shows the cases are
# reachable
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --top jf_policy_formal jf_defs.vh jf_policy.v jf_policy_formal.sv
prep -top jf_policy_formal

[files]
../../rtl/include/jf_defs.vh
../../rtl/jf_policy.v
jf_policy_formal.sv
