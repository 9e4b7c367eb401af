# jf_lsc_bus_reqbuf at STORE_DEPTH 4 against its mutant, from reset, with
# every register of the request buffer compared through observed_o. With the
# whole state compared, induction of depth 2 closes the proof.
[gold]
read_verilog gold/rtl/jf_lsc_bus_reqbuf.v gold/dv/mutants/jf_mutant_lsc_reqbuf_env.v

[gate]
read_verilog gate/rtl/jf_lsc_bus_reqbuf.v gate/dv/mutants/jf_mutant_lsc_reqbuf_env.v

[script]
hierarchy -top jf_mutant_lsc_reqbuf_env
proc
flatten
connect -nounset -set peek_ready u_reqbuf.ready_q
connect -nounset -set peek_head_valid u_reqbuf.head_valid_q
connect -nounset -set peek_tail_valid u_reqbuf.tail_valid_q
connect -nounset -set peek_head u_reqbuf.head_q
connect -nounset -set peek_tail u_reqbuf.tail_q
connect -nounset -set peek_head_checked u_reqbuf.head_checked_q
connect -nounset -set peek_tail_checked u_reqbuf.tail_checked_q
connect -nounset -set peek_head_mask u_reqbuf.head_mask_q
connect -nounset -set peek_tail_mask u_reqbuf.tail_mask_q
connect -nounset -set peek_tail_same u_reqbuf.tail_same_q
connect -nounset -set peek_gone u_reqbuf.gone_q
connect -nounset -set peek_control_copy_n u_reqbuf.control_copy_n_q
connect -nounset -set peek_control_err u_reqbuf.control_err_q
prep -top jf_mutant_lsc_reqbuf_env

[match *]
gold-nomatch u_reqbuf.*
gold-nomatch peek_*
gold-nomatch started

[partition *]
merge *_o

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
