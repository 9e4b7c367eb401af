hierarchy -check -top jf_fcu
proc

# report every latch, loop, undriven or conflicting net and initial value
check -assert -noinit -nolatches

select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
scc -select
select -assert-none %
