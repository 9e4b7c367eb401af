# jf_core: release conditions, minimum time, reload and the reset request
# handshake, unbounded by k-induction; cover shows the cases are reachable
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --top jf_core_formal jf_defs.vh jf_reaction.v jf_errout.v jf_core.v jf_core_formal.sv
prep -top jf_core_formal

[files]
../../rtl/include/jf_defs.vh
../../rtl/jf_reaction.v
../../rtl/jf_errout.v
../../rtl/jf_core.v
jf_core_formal.sv
