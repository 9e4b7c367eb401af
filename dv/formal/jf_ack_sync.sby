# jf_ack_sync at width 2: the held copies never part, the level follows the
# late chain's sample and a chain that is one cycle late, and the error comes
# only from the same difference on two consecutive cycles, by k-induction;
# chain B is a cut point, so it takes any value; cover shows the cases are
# reachable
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
read_slang --top jf_ack_sync_formal jf_sync.v jf_ack_sync.v jf_ack_sync_formal.sv
prep -top jf_ack_sync_formal
cutpoint w:u_dut.u_chain_b.stage2_q

[files]
../../rtl/jf_sync.v
../../rtl/jf_ack_sync.v
jf_ack_sync_formal.sv
