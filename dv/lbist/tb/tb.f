+incdir+.
+incdir+../tests
+incdir+../../tests
+incdir+../../../rtl/include
jf_lbist_tb_pkg.sv
jf_lbist_ref_pkg.sv
../tests/jf_lbist_tests_pkg.sv
jf_lbist_tb_if.sv
jf_lbist_cut.sv
jf_lbist_cut_checker.sv
jf_lbist_tb_top.sv
