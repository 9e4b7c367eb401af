+incdir+.
+incdir+../../../rtl/include
+incdir+../tests
+incdir+../../tests
jf_lsc_tb_pkg.sv
jf_lsc_ref_pkg.sv
../tests/jf_lsc_tests_pkg.sv
jf_lsc_tb_if.sv
jf_lsc_core.sv
jf_lsc_sysmem.sv
jf_lsc_tb_top.sv
