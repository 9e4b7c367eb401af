+incdir+.
+incdir+../../rtl/include
+incdir+../tests
jf_ref_pkg.sv
jf_tb_if.sv
jf_tb_pkg.sv
../tests/jf_tests_pkg.sv
jf_pmic.sv
jf_rst_ctrl.sv
jf_pair_model.sv
jf_tb_top.sv
