+incdir+../../../rtl/include
../../../rtl/jf_ram.v
../../../rtl/jf_copy_reg.v
../../../rtl/jf_log_ts.v
../../../rtl/jf_log_slots.v
../../../rtl/jf_log_find.v
../../../rtl/jf_log_popcount.v
../../../rtl/jf_log_queue.v
../../../rtl/jf_log_fifo.v
../../../rtl/jf_log_overflow.v
../../../rtl/jf_log_first.v
../../../rtl/jf_log.v
../../models/fakeregfile_64x64.v
../../checkers/jf_log_checker.sv
../../checkers/jf_log_bind.sv
jf_log_tb.sv
