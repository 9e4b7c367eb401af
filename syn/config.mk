export JF_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = jf_fcu

# parameters, the default build unless given on the command line
NUM_FAULTS ?= 256
NUM_PAIRS ?= 8
LOG_DEPTH ?= 32
export VERILOG_TOP_PARAMS = NUM_FAULTS $(NUM_FAULTS) NUM_PAIRS $(NUM_PAIRS) LOG_DEPTH $(LOG_DEPTH)

JF_FILELIST ?= $(JF_ROOT)/rtl/jf_fcu.f
export SDC_FILE = $(JF_ROOT)/syn/constraints.sdc

# the log store goes to a register file macro at 64 entries
ifeq ($(LOG_DEPTH),64)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
endif
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

include $(JF_ROOT)/syn/flow.mk
