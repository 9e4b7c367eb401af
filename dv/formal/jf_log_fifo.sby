# jf_log FIFO at LOG_DEPTH 8: count bounds and steps, and every word leaves in
# the order written and unchanged, by k-induction; cover shows a tracked word
# written into the last free place and a read pointer wrap
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang --top jf_log_fifo_formal jf_defs.vh jf_ram.v jf_log_fifo.v jf_log_fifo_formal.sv
prep -top jf_log_fifo_formal

[files]
../../rtl/include/jf_defs.vh
../../rtl/jf_ram.v
../../rtl/jf_log_fifo.v
jf_log_fifo_formal.sv
