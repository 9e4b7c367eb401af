# jf_log overflow count at one group (NUM_FAULTS 16): LOG_OVERFLOW adds exactly
# the occurrences counted three edges earlier, saturates and keeps an addition
# on a clear, by k-induction; cover shows the cases are reachable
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
read_slang --top jf_log_overflow_formal jf_defs.vh jf_log_popcount.v jf_log_overflow.v jf_log_overflow_formal.sv
prep -top jf_log_overflow_formal

[files]
../../rtl/include/jf_defs.vh
../../rtl/jf_log_popcount.v
../../rtl/jf_log_overflow.v
jf_log_overflow_formal.sv
