+incdir+../../../rtl/include
../../../rtl/jf_rollback_pair.v
../../../rtl/jf_rollback.v
../../checkers/jf_rollback_checker.sv
../../checkers/jf_rollback_bind.sv
jf_rollback_tb.sv
