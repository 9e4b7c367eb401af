# jf_log at NUM_FAULTS 16, LOG_DEPTH 8.
# prove: timestamp reference and step, FIFO and queue bounds, by k-induction.
# carry: timestamp deposited four cycles below the 32-bit carry, bounded, depth 10.
# flow: every entry written carries a presented occurrence with its timestamp,
# entries are written in timestamp order and rising index, bounded, depth 20;
# cover shows a full FIFO dropping and an internal fault written.
# Conservation, the overflow count and the FIFO read order are proved on the
# queue, the overflow counter and the FIFO in their own files.
[tasks]
prove
carry
flow
cover

[options]
prove: mode prove
prove: depth 4
carry: mode bmc
carry: depth 10
flow: mode bmc
flow: depth 20
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
prove: read_slang --top jf_log_formal -G CHECK_FLOW=0 -G DEPOSIT=0 jf_defs.vh jf_ram.v jf_log_ts.v jf_log_slots.v jf_log_find.v jf_copy_reg.v jf_log_queue.v jf_log_fifo.v jf_log_popcount.v jf_log_overflow.v jf_log_first.v jf_log.v jf_log_formal.sv
carry: read_slang --top jf_log_formal -G CHECK_FLOW=0 -G DEPOSIT=1 jf_defs.vh jf_ram.v jf_log_ts.v jf_log_slots.v jf_log_find.v jf_copy_reg.v jf_log_queue.v jf_log_fifo.v jf_log_popcount.v jf_log_overflow.v jf_log_first.v jf_log.v jf_log_formal.sv
flow: read_slang --top jf_log_formal -G CHECK_FLOW=1 -G DEPOSIT=0 jf_defs.vh jf_ram.v jf_log_ts.v jf_log_slots.v jf_log_find.v jf_copy_reg.v jf_log_queue.v jf_log_fifo.v jf_log_popcount.v jf_log_overflow.v jf_log_first.v jf_log.v jf_log_formal.sv
cover: read_slang --top jf_log_formal -G CHECK_FLOW=1 -G DEPOSIT=0 jf_defs.vh jf_ram.v jf_log_ts.v jf_log_slots.v jf_log_find.v jf_copy_reg.v jf_log_queue.v jf_log_fifo.v jf_log_popcount.v jf_log_overflow.v jf_log_first.v jf_log.v jf_log_formal.sv
prep -top jf_log_formal

[files]
../../rtl/include/jf_defs.vh
../../rtl/jf_ram.v
../../rtl/jf_log_ts.v
../../rtl/jf_log_slots.v
../../rtl/jf_log_find.v
../../rtl/jf_copy_reg.v
../../rtl/jf_log_queue.v
../../rtl/jf_log_fifo.v
../../rtl/jf_log_popcount.v
../../rtl/jf_log_overflow.v
../../rtl/jf_log_first.v
../../rtl/jf_log.v
jf_log_formal.sv
