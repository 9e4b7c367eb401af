# jf_core: release conditions, the fatal path to the pin, toggle phases,
# alarm expiry, reload and the reset request handshake, unbounded by
# k-induction. prove applies reset in the first step only, reset lets it
# assert again in any later step. cover, with reset free, shows the cases
# are reachable.
[tasks]
prove
reset
cover

[options]
prove: mode prove
prove: depth 8
reset: mode prove
reset: depth 8
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
prove: read_slang --top jf_core_formal -G FREE_RESET=0 jf_defs.vh jf_sync.v jf_ack_sync.v jf_reaction.v jf_errout.v jf_core.v jf_core_formal.sv
reset: read_slang --top jf_core_formal -G FREE_RESET=1 jf_defs.vh jf_sync.v jf_ack_sync.v jf_reaction.v jf_errout.v jf_core.v jf_core_formal.sv
cover: read_slang --top jf_core_formal -G FREE_RESET=1 jf_defs.vh jf_sync.v jf_ack_sync.v jf_reaction.v jf_errout.v jf_core.v jf_core_formal.sv
prep -top jf_core_formal

[files]
../../rtl/include/jf_defs.vh
../../rtl/jf_sync.v
../../rtl/jf_ack_sync.v
../../rtl/jf_reaction.v
../../rtl/jf_errout.v
../../rtl/jf_core.v
jf_core_formal.sv
