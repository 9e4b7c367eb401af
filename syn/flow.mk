# flow settings of both tops, included by each top's config once DESIGN_NAME,
# JF_FILELIST and SDC_FILE are set

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(foreach file,$(filter-out +%,$(shell cat $(JF_FILELIST))),\
	$(if $(filter /%,$(file)),$(file),$(dir $(JF_FILELIST))$(file)))
export VERILOG_INCLUDE_DIRS = $(JF_ROOT)/rtl/include

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
