export JF_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = jf_lsc

# parameters, the default build unless given on the command line
LAG ?= 2
STATE_WORDS ?= 40
MISC_W ?= 64
IN_W ?= 16
STORE_DEPTH ?= 8
RETIRE_DIST ?= 2
MAX_READS ?= 4
export VERILOG_TOP_PARAMS = LAG $(LAG) STATE_WORDS $(STATE_WORDS) MISC_W $(MISC_W) IN_W $(IN_W) \
	STORE_DEPTH $(STORE_DEPTH) RETIRE_DIST $(RETIRE_DIST) MAX_READS $(MAX_READS)

JF_FILELIST ?= $(JF_ROOT)/rtl/jf_lsc.f
export SDC_FILE = $(JF_ROOT)/syn/lsc/constraints.sdc

include $(JF_ROOT)/syn/flow.mk
