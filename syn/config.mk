export JF_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = jf_fcu
export DESIGN_NICKNAME = jf_fcu

# parameters, the default build unless given on the command line
NUM_FAULTS ?= 256
NUM_PAIRS ?= 8
LOG_DEPTH ?= 32
export VERILOG_TOP_PARAMS = NUM_FAULTS $(NUM_FAULTS) NUM_PAIRS $(NUM_PAIRS) LOG_DEPTH $(LOG_DEPTH)

JF_FILELIST ?= $(JF_ROOT)/rtl/jf_fcu.f
export VERILOG_FILES = $(foreach file,$(filter-out +%,$(shell cat $(JF_FILELIST))),\
	$(if $(filter /%,$(file)),$(file),$(dir $(JF_FILELIST))$(file)))
export VERILOG_INCLUDE_DIRS = $(JF_ROOT)/rtl/include
export SDC_FILE = $(JF_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the log store goes to a register file macro at 64 entries
ifeq ($(LOG_DEPTH),64)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
endif
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
