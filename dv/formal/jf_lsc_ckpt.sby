# The extended Hamming (39,32) encoder and decoder of jf_lsc_ckpt against the
# code functions of its checker, for every word: decoded value, single and
# double error flags, and clean code words of the right value. jf_lsc_ctrl.sby
# replaces the coders of jf_lsc_ckpt by these functions, which is sound once
# code passes. The logic has no state, so depth 1 covers every input. cover
# shows a clean word, single flips at both ends and a double flip.
[tasks]
code
cover

[options]
code: mode prove
code: depth 1
cover: mode cover
cover: depth 1

[engines]
smtbmc yices

[script]
read_slang --top jf_lsc_ckpt_code_formal jf_lsc_secded_enc.v jf_lsc_secded_dec.v jf_lsc_ckpt_code_pkg.sv jf_lsc_ckpt_code_formal.sv
prep -top jf_lsc_ckpt_code_formal

[files]
../../rtl/jf_lsc_secded_enc.v
../../rtl/jf_lsc_secded_dec.v
../lsc/checkers/jf_lsc_ckpt_code_pkg.sv
jf_lsc_ckpt_code_formal.sv
