export JF_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = jf_lbist

# parameters, the default build unless given on the command line
NUM_CHAINS ?= 32
CHAIN_LEN_W ?= 10
PATTERN_W ?= 20
export VERILOG_TOP_PARAMS = NUM_CHAINS $(NUM_CHAINS) CHAIN_LEN_W $(CHAIN_LEN_W) PATTERN_W $(PATTERN_W)

JF_FILELIST ?= $(JF_ROOT)/rtl/jf_lbist.f
export SDC_FILE = $(JF_ROOT)/syn/lbist/constraints.sdc

# The platform's map file makes jf_clock_gate's gate an integrated clock gate
# cell only under this macro. Without it the CUT clock is a plain wire.
export VERILOG_DEFINES = -D OPENROAD_CLKGATE

include $(JF_ROOT)/syn/flow.mk
