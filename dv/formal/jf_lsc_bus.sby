# jf_lsc_bus at STORE_DEPTH 4 and LAG 1, MAX_READS 1 or 2, with the checker
# that the jf_lsc testbench binds: writes issue in order, once and only after
# their check and release, and device reads only after their check, behind
# every older write, alone and once, and a checked and released write with
# good parity that was passed over at a free port edge takes the port at the
# next free edge. prove1 and prove2 apply reset in the first
# step, reset1 and reset2 in any step, all unbounded by k-induction. bmc checks
# the checker alone, without the induction invariants, to depth 16. cover
# shows a full queue, a released write issued, a drop by a stop, a device read
# issued, a device read answered from the replay after a restart and a
# passed-over write at a free edge.
[tasks]
prove1
prove2
reset1
reset2
bmc
cover

[options]
prove1: mode prove
prove2: mode prove
reset1: mode prove
reset2: mode prove
prove1: depth 3
prove2: depth 3
reset1: depth 3
reset2: depth 3
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove1: read_slang --top jf_lsc_bus_formal -G MAX_READS=1 jf_lsc_bus_reqbuf.v jf_lsc_bus_reads.v jf_lsc_bus.v jf_lsc_bus_checker.sv jf_lsc_bus_formal.sv
prove2: read_slang --top jf_lsc_bus_formal -G MAX_READS=2 jf_lsc_bus_reqbuf.v jf_lsc_bus_reads.v jf_lsc_bus.v jf_lsc_bus_checker.sv jf_lsc_bus_formal.sv
reset1: read_slang --top jf_lsc_bus_formal -G MAX_READS=1 -G FREE_RESET=1 jf_lsc_bus_reqbuf.v jf_lsc_bus_reads.v jf_lsc_bus.v jf_lsc_bus_checker.sv jf_lsc_bus_formal.sv
reset2: read_slang --top jf_lsc_bus_formal -G MAX_READS=2 -G FREE_RESET=1 jf_lsc_bus_reqbuf.v jf_lsc_bus_reads.v jf_lsc_bus.v jf_lsc_bus_checker.sv jf_lsc_bus_formal.sv
bmc: read_slang --top jf_lsc_bus_formal -G MAX_READS=2 -G INVARIANTS=0 jf_lsc_bus_reqbuf.v jf_lsc_bus_reads.v jf_lsc_bus.v jf_lsc_bus_checker.sv jf_lsc_bus_formal.sv
cover: read_slang --top jf_lsc_bus_formal -G MAX_READS=2 jf_lsc_bus_reqbuf.v jf_lsc_bus_reads.v jf_lsc_bus.v jf_lsc_bus_checker.sv jf_lsc_bus_formal.sv
prep -top jf_lsc_bus_formal

[files]
../../rtl/jf_lsc_bus_reqbuf.v
../../rtl/jf_lsc_bus_reads.v
../../rtl/jf_lsc_bus.v
../lsc/checkers/jf_lsc_bus_checker.sv
jf_lsc_bus_formal.sv
