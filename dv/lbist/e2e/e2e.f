+incdir+.
+incdir+../tb
+incdir+../tests
+incdir+../../../rtl/include
../tb/jf_lbist_tb_pkg.sv
../tb/jf_lbist_ref_pkg.sv
../tests/jf_lbist_tests_pkg.sv
jf_lbist_e2e_pkg.sv
../tb/jf_lbist_tb_if.sv
../tb/jf_lbist_cut.sv
../tb/jf_lbist_cut_checker.sv
jf_lbist_e2e_top.sv
