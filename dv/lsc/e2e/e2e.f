+incdir+.
+incdir+../tb
+incdir+../tests
+incdir+../../tests
+incdir+../../../rtl/include
../tb/jf_lsc_tb_pkg.sv
../tb/jf_lsc_ref_pkg.sv
../tests/jf_lsc_tests_pkg.sv
jf_lsc_e2e_fcu_pkg.sv
jf_lsc_e2e_tests_pkg.sv
../tb/jf_lsc_tb_if.sv
../tb/jf_lsc_core.sv
../tb/jf_lsc_sysmem.sv
jf_lsc_e2e_top.sv
