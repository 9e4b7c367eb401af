BUILD ?= build
SEED ?= 1
TEST_TIMEOUT ?= 900
NPROC := $(shell nproc 2>/dev/null || echo 2)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
CC ?= cc

SHELL := /bin/bash
export TMPDIR ?= /tmp

OUT := $(abspath $(BUILD))
TOP := jf_fcu
RTL_F ?= rtl/jf_fcu.f
RTL_FILES := $(foreach file,$(filter-out +%,$(shell cat $(RTL_F) 2>/dev/null)),$(if $(filter /%,$(file)),$(file),$(dir $(RTL_F))$(file)))
MACRO := fakeregfile_64x64
MACRO_MODEL := dv/models/$(MACRO).v
LINT_WAIVERS ?= $(wildcard rtl/lint/verilator.vlt)
comma := ,

# shipped builds
CONFIGS := min default max
PARAMS_min := NUM_FAULTS=16 NUM_PAIRS=1 LOG_DEPTH=8
PARAMS_default := NUM_FAULTS=256 NUM_PAIRS=8 LOG_DEPTH=32
PARAMS_max := NUM_FAULTS=512 NUM_PAIRS=8 LOG_DEPTH=64
gparams = $(addprefix -G,$(PARAMS_$(1)))

.PHONY: all ci lint elab test coverage formal mutants campaign synth pnr format-check clean

all: ci

ci: lint elab test coverage formal mutants

# lint

LINT_TARGETS := $(addprefix lint-,$(CONFIGS))
.PHONY: $(LINT_TARGETS)

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	$(VERILATOR) --lint-only -Wall --default-language 1364-2005 --top-module $(TOP) $(LINT_WAIVERS) \
		-F $(RTL_F) $(MACRO_MODEL) $(call gparams,$*)
	$(SLANG) -q -Wextra -Werror --std 1364-2005 --top $(TOP) -F $(RTL_F) $(MACRO_MODEL) $(call gparams,$*)
	@echo "lint $*: clean"

# elaboration

ELAB_TARGETS := $(addprefix elab-,$(CONFIGS))
.PHONY: $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(OUT)/elab
	@$(YOSYS) -q -l $(OUT)/elab/$*.log \
		-p 'read_slang --top $(TOP) -F $(RTL_F) $(MACRO_MODEL) --blackboxed-module $(MACRO) $(call gparams,$*); script syn/elab.ys' \
		|| { grep -E '^(Warning|ERROR)' $(OUT)/elab/$*.log | head -40; echo "elab $*: FAILED, see $(OUT)/elab/$*.log"; exit 1; }
	@echo "elab $*: no latch, combinational loop, undriven or multiply driven net"

# simulation

# Warnings stay visible in build.log but do not stop a build, because lint
# already fails on any warning in the RTL.
SIM_JOBS ?= 2
VERILATOR_SIM := $(VERILATOR) --binary --timing --assert -j $(SIM_JOBS) -Wno-fatal -fno-dfg \
	--x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2"
# The unit testbenches and the top testbench of these builds count lines,
# branches and cover points, so make coverage reads the runs of make test and
# builds nothing of its own. The max build adds no point to the others and
# doubles its compile time with counters, so it is left out. Block splitting
# is off because Verilator moves the counter of a split combinational block
# into a piece that runs only at start-up.
COVERAGE_CONFIGS ?= min default
COVERAGE_FLAGS ?= --coverage-line --coverage-user -fno-split dv/coverage/jf_cover_start.sv
SIM_ARGS := +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2
TB_TOP := jf_tb_top
SIM_SOURCES := $(shell find rtl dv sw -type f ! -name '*.list' ! -name report.sh 2>/dev/null)

TESTS_LIST := dv/tests/tests.list
KNOWN_FAILURES := dv/tests/known_failures.list
RESULTS := $(OUT)/results

# one result per test and build, from "<name> <configs>" lines
TOP_RESULTS := $(shell awk '!/^[ \t]*(\#|$$)/ { n = split($$2, c, ","); \
	for (i = 1; i <= n; i++) print "$(RESULTS)/top/" c[i] "/" $$1 ".res" }' $(TESTS_LIST) 2>/dev/null)

# unit testbenches and the builds they run on
UNITS := rollback log
UNIT_TOP_rollback := jf_rollback_tb
UNIT_CONFIGS_rollback := min default
UNIT_PARAMS_rollback_min := NUM_PAIRS=1
UNIT_PARAMS_rollback_default := NUM_PAIRS=8
UNIT_TOP_log := jf_log_tb
UNIT_CONFIGS_log := min default max
UNIT_PARAMS_log_min := NUM_FAULTS=16 LOG_DEPTH=8
UNIT_PARAMS_log_default := NUM_FAULTS=256 LOG_DEPTH=32
UNIT_PARAMS_log_max := NUM_FAULTS=512 LOG_DEPTH=64
UNITS += lsc_bus
UNIT_DIR_lsc_bus := dv/lsc/unit/bus
UNIT_TOP_lsc_bus := jf_lsc_bus_tb
UNIT_CONFIGS_lsc_bus := min default max
UNIT_PARAMS_lsc_bus_min := STORE_DEPTH=4 MAX_READS=1 LAG=1 RETIRE_DIST=2
UNIT_PARAMS_lsc_bus_default := STORE_DEPTH=8 MAX_READS=4 LAG=2 RETIRE_DIST=2
UNIT_PARAMS_lsc_bus_max := STORE_DEPTH=16 MAX_READS=8 LAG=4 RETIRE_DIST=2
UNITS += lbist_data
UNIT_DIR_lbist_data := dv/lbist/unit/data
UNIT_TOP_lbist_data := jf_lbist_data_tb
UNIT_CONFIGS_lbist_data := min default max
UNIT_PARAMS_lbist_data_min := NUM_CHAINS=8 CHAIN_LEN_W=6 PATTERN_W=8
UNIT_PARAMS_lbist_data_default := NUM_CHAINS=32 CHAIN_LEN_W=10 PATTERN_W=20
UNIT_PARAMS_lbist_data_max := NUM_CHAINS=64 CHAIN_LEN_W=12 PATTERN_W=24
# Units counted by make coverage. The bus unit adds no point to jf_lsc's
# top-level runs, but its random stimulus at all three sizes must also leave
# the excluded bus points unhit.
COVERAGE_UNITS := rollback log
LSC_COVERAGE_UNITS := lsc_bus
unit_dir = $(or $(UNIT_DIR_$(1)),dv/unit/$(1))
UNIT_RESULTS := $(foreach unit,$(UNITS),$(foreach config,$(UNIT_CONFIGS_$(unit)),$(RESULTS)/unit/$(config)/$(unit).res))

HEADER_RESULT := $(RESULTS)/sw/default/regmap_header.res
LSC_HEADER_RESULT := $(RESULTS)/sw/default/lsc_regmap_header.res

ALL_RESULTS := $(TOP_RESULTS) $(UNIT_RESULTS) $(HEADER_RESULT)
ALL_RESULTS += $(LSC_HEADER_RESULT)
LBIST_HEADER_RESULT := $(RESULTS)/sw/default/lbist_regmap_header.res
LBIST_PHASE_RESULT := $(RESULTS)/sw/default/lbist_phase_table.res
ALL_RESULTS += $(LBIST_HEADER_RESULT) $(LBIST_PHASE_RESULT)

# Turn a command's outcome into one result line. A known failure is run as
# usual and reported as XFAIL, and one that passes is reported as XPASS.
# $(1) name, $(2) build, $(3) result file, $(4) shell condition for a pass, $(5) log
define judge
mkdir -p $(dir $(3)); \
	if $(4); then outcome=PASS; else outcome=FAIL; fi; \
	known=$$(awk -v n='$(1)' -v c='$(2)' '$$1 == n && $$2 == c { $$1 = ""; $$2 = ""; sub(/^ +/, ""); print "known " $$0; exit }' \
		$(KNOWN_FAILURES) 2>/dev/null); \
	if [ -n "$$known" ]; then \
		reason="$${known#known }"; \
		if [ $$outcome = PASS ]; then line="XPASS $(1) $(2): $$reason"; else line="XFAIL $(1) $(2): $$reason ($(5))"; fi; \
	elif [ $$outcome = PASS ]; then line="PASS $(1) $(2)"; \
	else line="FAIL $(1) $(2) ($(5))"; fi; \
	echo "$$line" > $(3); echo "$$line"
endef

# Every expected result is counted, so a run that left none counts as failed,
# and a known failure that matches no run fails the target. Known failures are
# counted apart, and a known failure that passes counts as failed.
test:
	@rm -rf $(RESULTS)
	@$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(NPROC)) test-runs || true
	@mkdir -p $(RESULTS); \
	for result in $(ALL_RESULTS); do \
		if [ -f $$result ]; then cat $$result; \
		else echo "FAIL $$(basename $$result .res) $$(basename $$(dirname $$result)) (no result)"; fi; \
	done > $(RESULTS)/summary.txt; \
	$(if $(wildcard $(TESTS_LIST)),,echo "FAIL $(TESTS_LIST) is missing" >> $(RESULTS)/summary.txt;) \
	for list in $(KNOWN_FAILURES) $(LSC_KNOWN_FAILURES) $(LBIST_KNOWN_FAILURES); do \
		[ -f $$list ] || continue; \
		awk -v list=$$list 'NR == FNR { sub(/:$$/, "", $$3); run[$$2 " " $$3] = 1; next } !/^[ \t]*(#|$$)/ && !run[$$1 " " $$2] \
			{ print "STALE " $$1 " " $$2 ": listed in " list " but not run" }' \
			$(RESULTS)/summary.txt $$list >> $(RESULTS)/summary.txt; \
	done; \
	grep -v '^PASS' $(RESULTS)/summary.txt | sort; \
	passed=$$(grep -c -E '^PASS' $(RESULTS)/summary.txt); \
	known=$$(grep -c -E '^XFAIL' $(RESULTS)/summary.txt); \
	bad=$$(grep -c -E '^(FAIL|XPASS|STALE)' $(RESULTS)/summary.txt); \
	echo "$$known known failures, listed with their reasons above"; \
	echo "$$passed passed, $$bad failed"; \
	[ $$bad -eq 0 ]

.PHONY: test-runs
test-runs: $(ALL_RESULTS)

# top testbench, built once per build
TB_BINARIES := $(foreach config,$(CONFIGS),$(OUT)/tb/$(config)/V$(TB_TOP))
$(TB_BINARIES): $(OUT)/tb/%/V$(TB_TOP): $(SIM_SOURCES)
	@rm -rf $(@D); mkdir -p $(@D)
	@echo "build tb $*"
	@$(VERILATOR_SIM) $(if $(filter $*,$(COVERAGE_CONFIGS)),$(COVERAGE_FLAGS)) --top-module $(TB_TOP) -Mdir $(@D) \
		-F dv/tb/tb.f -F $(RTL_F) -F dv/checkers/checkers.f $(MACRO_MODEL) \
		$(call gparams,$*) > $(@D)/build.log 2>&1 \
		|| { echo "build tb $*: FAILED, see $(@D)/build.log"; rm -f $@; }

define top_rules
$(RESULTS)/top/$(1)/%.res: $(OUT)/tb/$(1)/V$(TB_TOP)
	@mkdir -p $$(@D)
	@if [ -x $$< ]; then \
		rm -f $$(@D)/$$*.dat; \
		timeout $(TEST_TIMEOUT) $$< +TEST=$$* $(SIM_ARGS) +verilator+coverage+file+$$(@D)/$$*.dat \
			> $$(@D)/$$*.log 2>&1; \
		echo $$$$? > $$(@D)/$$*.rc; \
	else echo "testbench did not build, see $$(<D)/build.log" > $$(@D)/$$*.log; echo 1 > $$(@D)/$$*.rc; fi
	@$$(call judge,$$*,$(1),$$@,[ "$$$$(cat $$(@D)/$$*.rc)" = 0 ] && grep -q -x 'PASS $$*' $$(@D)/$$*.log,$$(@D)/$$*.log)
endef
$(foreach config,$(CONFIGS),$(eval $(call top_rules,$(config))))

$(RESULTS)/top/%.res:
	@mkdir -p $(@D)
	@echo "FAIL $(notdir $*) $(patsubst %/,%,$(dir $*)) (no such build)" | tee $@

# unit testbenches, each build run once
define unit_rules
$(RESULTS)/unit/$(2)/$(1).res: $(SIM_SOURCES)
	@rm -rf $(OUT)/unit/$(1)/$(2); mkdir -p $(OUT)/unit/$(1)/$(2) $$(@D)
	@echo "build unit $(1) $(2)"
	@log=$(OUT)/unit/$(1)/$(2)/run.log; \
	if $(VERILATOR_SIM) $(if $(filter $(1),$(COVERAGE_UNITS) $(LSC_COVERAGE_UNITS)),$(COVERAGE_FLAGS)) --top-module $(UNIT_TOP_$(1)) \
		-Mdir $(OUT)/unit/$(1)/$(2) -F $(call unit_dir,$(1))/tb.f $(addprefix -G,$(UNIT_PARAMS_$(1)_$(2))) \
		> $(OUT)/unit/$(1)/$(2)/build.log 2>&1; then \
		timeout $(TEST_TIMEOUT) $(OUT)/unit/$(1)/$(2)/V$(UNIT_TOP_$(1)) $(SIM_ARGS) \
			+verilator+coverage+file+$(OUT)/unit/$(1)/$(2)/coverage.dat > $$$$log 2>&1; \
		echo $$$$? > $(OUT)/unit/$(1)/$(2)/run.rc; \
	else echo "testbench did not build, see build.log" > $$$$log; echo 1 > $(OUT)/unit/$(1)/$(2)/run.rc; fi
	@$$(call judge,$(UNIT_TOP_$(1)),$(2),$$@,[ "$$$$(cat $(OUT)/unit/$(1)/$(2)/run.rc)" = 0 ] \
		&& grep -q -E '^$(UNIT_TOP_$(1)): [1-9][0-9]* passed$$(comma) 0 failed$$$$' $(OUT)/unit/$(1)/$(2)/run.log,$(OUT)/unit/$(1)/$(2)/run.log)
endef
$(foreach unit,$(UNITS),$(foreach config,$(UNIT_CONFIGS_$(unit)),$(eval $(call unit_rules,$(unit),$(config)))))

# register header against the RTL include files
SW_OUT := $(OUT)/sw
$(HEADER_RESULT): $(SIM_SOURCES)
	@rm -rf $(SW_OUT); mkdir -p $(SW_OUT)/regmap $(@D)
	@echo "build regmap_header"
	@{ $(VERILATOR) --binary -j 0 -Irtl/include -Mdir $(SW_OUT)/regmap -o regmap_dump \
		dv/sw/regmap_dump.sv \
		&& $(SW_OUT)/regmap/regmap_dump +verilator+quiet | grep -E '^[A-Za-z_][A-Za-z0-9_]*[[:space:]]' | sort > $(SW_OUT)/rtl.txt \
		&& $(CC) -std=c99 -Wall -Wextra -Werror -Isw -o $(SW_OUT)/header_dump dv/sw/header_dump.c \
		&& $(SW_OUT)/header_dump fcu | sort > $(SW_OUT)/header.txt; } > $(SW_OUT)/build.log 2>&1; \
	echo $$? > $(SW_OUT)/build.rc
	@$(call judge,regmap_header,default,$@,[ "$$(cat $(SW_OUT)/build.rc)" = 0 ] && [ -s $(SW_OUT)/rtl.txt ] \
		&& diff $(SW_OUT)/rtl.txt $(SW_OUT)/header.txt > $(SW_OUT)/diff.txt 2>&1,see $(SW_OUT))

# lockstep comparator register header against its RTL include files, in a
# folder of its own because the rule above empties $(SW_OUT)
LSC_SW_OUT := $(OUT)/lsc_sw
$(LSC_HEADER_RESULT): $(SIM_SOURCES)
	@rm -rf $(LSC_SW_OUT); mkdir -p $(LSC_SW_OUT)/regmap $(@D)
	@echo "build lsc_regmap_header"
	@{ $(VERILATOR) --binary -j $(SIM_JOBS) -Irtl/include -Mdir $(LSC_SW_OUT)/regmap -o lsc_regmap_dump \
		dv/sw/lsc_regmap_dump.sv \
		&& $(LSC_SW_OUT)/regmap/lsc_regmap_dump +verilator+quiet | grep -E '^[A-Za-z_][A-Za-z0-9_]*[[:space:]]' | sort > $(LSC_SW_OUT)/rtl.txt \
		&& $(CC) -std=c99 -Wall -Wextra -Werror -Isw -o $(LSC_SW_OUT)/header_dump dv/sw/header_dump.c \
		&& $(LSC_SW_OUT)/header_dump lsc | sort > $(LSC_SW_OUT)/header.txt; } > $(LSC_SW_OUT)/build.log 2>&1; \
	echo $$? > $(LSC_SW_OUT)/build.rc
	@$(call judge,lsc_regmap_header,default,$@,[ "$$(cat $(LSC_SW_OUT)/build.rc)" = 0 ] && [ -s $(LSC_SW_OUT)/rtl.txt ] \
		&& diff $(LSC_SW_OUT)/rtl.txt $(LSC_SW_OUT)/header.txt > $(LSC_SW_OUT)/diff.txt 2>&1,see $(LSC_SW_OUT))

# logic BIST controller register header against its RTL include files
LBIST_SW_OUT := $(OUT)/lbist_sw
$(LBIST_HEADER_RESULT): $(SIM_SOURCES)
	@rm -rf $(LBIST_SW_OUT)/regmap; mkdir -p $(LBIST_SW_OUT)/regmap $(@D)
	@echo "build lbist_regmap_header"
	@{ $(VERILATOR) --binary -j $(SIM_JOBS) -Irtl/include -Mdir $(LBIST_SW_OUT)/regmap -o lbist_regmap_dump \
		dv/sw/lbist_regmap_dump.sv \
		&& $(LBIST_SW_OUT)/regmap/lbist_regmap_dump +verilator+quiet | grep -E '^[A-Za-z_][A-Za-z0-9_]*[[:space:]]' | sort > $(LBIST_SW_OUT)/rtl.txt \
		&& $(CC) -std=c99 -Wall -Wextra -Werror -Isw -o $(LBIST_SW_OUT)/header_dump dv/sw/header_dump.c \
		&& $(LBIST_SW_OUT)/header_dump lbist | sort > $(LBIST_SW_OUT)/header.txt; } > $(LBIST_SW_OUT)/build.log 2>&1; \
	echo $$? > $(LBIST_SW_OUT)/build.rc
	@$(call judge,lbist_regmap_header,default,$@,[ "$$(cat $(LBIST_SW_OUT)/build.rc)" = 0 ] && [ -s $(LBIST_SW_OUT)/rtl.txt ] \
		&& diff $(LBIST_SW_OUT)/rtl.txt $(LBIST_SW_OUT)/header.txt > $(LBIST_SW_OUT)/diff.txt 2>&1,see $(LBIST_SW_OUT))

# the committed phase shifter table must be what its generator writes
LBIST_PHASE_OUT := $(OUT)/lbist_phase
$(LBIST_PHASE_RESULT): rtl/gen/jf_lbist_phase.py rtl/include/jf_lbist_phase.vh
	@rm -rf $(LBIST_PHASE_OUT); mkdir -p $(LBIST_PHASE_OUT) $(@D)
	@{ python3 rtl/gen/jf_lbist_phase.py $(LBIST_PHASE_OUT)/jf_lbist_phase.vh \
		&& diff rtl/include/jf_lbist_phase.vh $(LBIST_PHASE_OUT)/jf_lbist_phase.vh; } > $(LBIST_PHASE_OUT)/run.log 2>&1; \
	echo $$? > $(LBIST_PHASE_OUT)/run.rc
	@$(call judge,lbist_phase_table,default,$@,[ "$$(cat $(LBIST_PHASE_OUT)/run.rc)" = 0 ],$(LBIST_PHASE_OUT)/run.log)

# lockstep comparator jf_lsc: lint, elaboration and the top-level tests, one
# testbench build per shipped build
LSC_TOP := jf_lsc
LSC_RTL_F ?= rtl/jf_lsc.f
LSC_CONFIGS := min default max
LSC_PARAMS_min := LAG=1 STATE_WORDS=16 MISC_W=8 IN_W=1 STORE_DEPTH=4 MAX_READS=1
LSC_PARAMS_default :=
LSC_PARAMS_max := LAG=4 STATE_WORDS=64 MISC_W=128 IN_W=32 STORE_DEPTH=16 MAX_READS=8
lsc_gparams = $(addprefix -G,$(LSC_PARAMS_$(1)))
LSC_TB_TOP := jf_lsc_tb_top
LSC_TESTS_LIST := dv/lsc/tests.list
LSC_KNOWN_FAILURES := dv/lsc/known_failures.list
LSC_CHECKERS_F := $(wildcard dv/lsc/checkers/checkers.f)
# As for Jackfish-FCU, the max build is not counted. With counters it hit no
# point that min and default miss and took a third longer to build.
LSC_COVERAGE_CONFIGS ?= min default

LSC_LINT_TARGETS := $(addprefix lint-lsc-,$(LSC_CONFIGS))
LSC_ELAB_TARGETS := $(addprefix elab-lsc-,$(LSC_CONFIGS))
.PHONY: lint-lsc elab-lsc test-lsc $(LSC_LINT_TARGETS) $(LSC_ELAB_TARGETS)

lint: lint-lsc
elab: elab-lsc
lint-lsc: $(LSC_LINT_TARGETS)
elab-lsc: $(LSC_ELAB_TARGETS)

$(LSC_LINT_TARGETS): lint-lsc-%:
	$(VERILATOR) --lint-only -Wall --default-language 1364-2005 --top-module $(LSC_TOP) $(LINT_WAIVERS) \
		-F $(LSC_RTL_F) $(call lsc_gparams,$*)
	$(SLANG) -q -Wextra -Werror --std 1364-2005 --top $(LSC_TOP) -F $(LSC_RTL_F) $(call lsc_gparams,$*)
	@echo "lint lsc $*: clean"

# the checks of syn/elab.ys on the jf_lsc hierarchy
LSC_ELAB_SCRIPT := hierarchy -check -top $(LSC_TOP); proc; check -assert -noinit -nolatches; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$_DLATCH_* t:$$_DLATCHSR_*; scc -select; \
	select -assert-none %

$(LSC_ELAB_TARGETS): elab-lsc-%:
	@mkdir -p $(OUT)/elab
	@$(YOSYS) -q -l $(OUT)/elab/lsc_$*.log \
		-p 'read_slang --top $(LSC_TOP) -F $(LSC_RTL_F) $(call lsc_gparams,$*); $(LSC_ELAB_SCRIPT)' \
		|| { grep -E '^(Warning|ERROR)' $(OUT)/elab/lsc_$*.log | head -40; echo "elab lsc $*: FAILED, see $(OUT)/elab/lsc_$*.log"; exit 1; }
	@echo "elab lsc $*: no latch, combinational loop, undriven or multiply driven net"

# one result per test and build, from "<name> <configs>" lines, named lsc_<name>
LSC_TOP_RESULTS := $(shell awk '!/^[ \t]*(\#|$$)/ { n = split($$2, c, ","); \
	for (i = 1; i <= n; i++) print "$(RESULTS)/lsc/" c[i] "/lsc_" $$1 ".res" }' $(LSC_TESTS_LIST) 2>/dev/null)
ALL_RESULTS += $(LSC_TOP_RESULTS)
test-runs: $(LSC_TOP_RESULTS)
test-lsc: $(LSC_TOP_RESULTS)

LSC_TB_BINARIES := $(foreach config,$(LSC_CONFIGS),$(OUT)/lsc_tb/$(config)/V$(LSC_TB_TOP))
$(LSC_TB_BINARIES): $(OUT)/lsc_tb/%/V$(LSC_TB_TOP): $(SIM_SOURCES)
	@rm -rf $(@D); mkdir -p $(@D)
	@echo "build lsc tb $*"
	@$(VERILATOR_SIM) $(if $(filter $*,$(LSC_COVERAGE_CONFIGS)),$(COVERAGE_FLAGS)) --top-module $(LSC_TB_TOP) \
		-Mdir $(@D) -F dv/lsc/tb/tb.f -F $(LSC_RTL_F) \
		$(addprefix -F ,$(LSC_CHECKERS_F)) $(call lsc_gparams,$*) > $(@D)/build.log 2>&1 \
		|| { echo "build lsc tb $*: FAILED, see $(@D)/build.log"; rm -f $@; }

# a known failure of jf_lsc is listed in its own file
define lsc_top_rules
$(RESULTS)/lsc/$(1)/lsc_%.res: KNOWN_FAILURES := $(LSC_KNOWN_FAILURES)
$(RESULTS)/lsc/$(1)/lsc_%.res: $(OUT)/lsc_tb/$(1)/V$(LSC_TB_TOP)
	@mkdir -p $$(@D)
	@if [ -x $$< ]; then \
		rm -f $$(@D)/$$*.dat; \
		timeout $(TEST_TIMEOUT) $$< +TEST=$$* $(SIM_ARGS) +verilator+coverage+file+$$(@D)/$$*.dat \
			> $$(@D)/$$*.log 2>&1; \
		echo $$$$? > $$(@D)/$$*.rc; \
	else echo "testbench did not build, see $$(<D)/build.log" > $$(@D)/$$*.log; echo 1 > $$(@D)/$$*.rc; fi
	@$$(call judge,lsc_$$*,$(1),$$@,[ "$$$$(cat $$(@D)/$$*.rc)" = 0 ] && grep -q -x 'PASS $$*' $$(@D)/$$*.log,$$(@D)/$$*.log)
endef
$(foreach config,$(LSC_CONFIGS),$(eval $(call lsc_top_rules,$(config))))

$(RESULTS)/lsc/%.res:
	@mkdir -p $(@D)
	@echo "FAIL $(notdir $*) $(patsubst %/,%,$(dir $*)) (no such build)" | tee $@

# jf_lsc end to end with Jackfish-FCU: jf_lsc in its default build beside the
# FCU build named in dv/lsc/e2e/tests.list, each block on its own clock, with
# jf_lsc's checkers bound. The FCU's files that jf_lsc shares are compiled
# once. Known failures are listed with those of jf_lsc.
LSC_E2E_TOP := jf_lsc_e2e_top
LSC_E2E_TESTS_LIST := dv/lsc/e2e/tests.list
LSC_E2E_CONFIGS := fcu_min fcu_pairs2
LSC_E2E_PARAMS_fcu_min := NUM_FAULTS=16 NUM_PAIRS=1 LOG_DEPTH=8
LSC_E2E_PARAMS_fcu_pairs2 := NUM_FAULTS=16 NUM_PAIRS=2 LOG_DEPTH=8
rtl_list = $(addprefix $(dir $(1)),$(filter-out +%,$(shell cat $(1) 2>/dev/null)))
LSC_E2E_FCU_FILES := $(filter-out $(call rtl_list,$(LSC_RTL_F)),$(call rtl_list,rtl/jf_fcu.f))

LSC_E2E_RESULTS := $(shell awk '!/^[ \t]*(\#|$$)/ { n = split($$2, c, ","); \
	for (i = 1; i <= n; i++) print "$(RESULTS)/lsc_e2e/" c[i] "/lsc_" $$1 ".res" }' $(LSC_E2E_TESTS_LIST) 2>/dev/null)
ALL_RESULTS += $(LSC_E2E_RESULTS)
test-runs: $(LSC_E2E_RESULTS)
test-lsc: $(LSC_E2E_RESULTS)

LSC_E2E_BINARIES := $(foreach config,$(LSC_E2E_CONFIGS),$(OUT)/lsc_e2e/$(config)/V$(LSC_E2E_TOP))
$(LSC_E2E_BINARIES): $(OUT)/lsc_e2e/%/V$(LSC_E2E_TOP): $(SIM_SOURCES)
	@rm -rf $(@D); mkdir -p $(@D)
	@echo "build lsc e2e $*"
	@$(VERILATOR_SIM) --timescale 1ps/1fs --top-module $(LSC_E2E_TOP) -Mdir $(@D) -F dv/lsc/e2e/e2e.f \
		-F $(LSC_RTL_F) $(addprefix -F ,$(LSC_CHECKERS_F)) $(LSC_E2E_FCU_FILES) \
		$(addprefix -G,$(LSC_E2E_PARAMS_$*)) > $(@D)/build.log 2>&1 \
		|| { echo "build lsc e2e $*: FAILED, see $(@D)/build.log"; rm -f $@; }

define lsc_e2e_rules
$(RESULTS)/lsc_e2e/$(1)/lsc_%.res: KNOWN_FAILURES := $(LSC_KNOWN_FAILURES)
$(RESULTS)/lsc_e2e/$(1)/lsc_%.res: $(OUT)/lsc_e2e/$(1)/V$(LSC_E2E_TOP)
	@mkdir -p $$(@D)
	@if [ -x $$< ]; then \
		timeout $(TEST_TIMEOUT) $$< +TEST=$$* $(SIM_ARGS) > $$(@D)/$$*.log 2>&1; \
		echo $$$$? > $$(@D)/$$*.rc; \
	else echo "testbench did not build, see $$(<D)/build.log" > $$(@D)/$$*.log; echo 1 > $$(@D)/$$*.rc; fi
	@$$(call judge,lsc_$$*,$(1),$$@,[ "$$$$(cat $$(@D)/$$*.rc)" = 0 ] && grep -q -x 'PASS $$*' $$(@D)/$$*.log,$$(@D)/$$*.log)
endef
$(foreach config,$(LSC_E2E_CONFIGS),$(eval $(call lsc_e2e_rules,$(config))))

$(RESULTS)/lsc_e2e/%.res:
	@mkdir -p $(@D)
	@echo "FAIL $(notdir $*) $(patsubst %/,%,$(dir $*)) (no such build)" | tee $@

# logic BIST controller jf_lbist: lint and elaboration of its three builds
LBIST_TOP := jf_lbist
LBIST_RTL_F ?= rtl/jf_lbist.f
LBIST_CONFIGS := min default max
LBIST_PARAMS_min := NUM_CHAINS=8 CHAIN_LEN_W=6 PATTERN_W=8
LBIST_PARAMS_default := NUM_CHAINS=32 CHAIN_LEN_W=10 PATTERN_W=20
LBIST_PARAMS_max := NUM_CHAINS=64 CHAIN_LEN_W=12 PATTERN_W=24
lbist_gparams = $(addprefix -G,$(LBIST_PARAMS_$(1)))

LBIST_LINT_TARGETS := $(addprefix lint-lbist-,$(LBIST_CONFIGS))
LBIST_ELAB_TARGETS := $(addprefix elab-lbist-,$(LBIST_CONFIGS))
.PHONY: lint-lbist elab-lbist $(LBIST_LINT_TARGETS) $(LBIST_ELAB_TARGETS)

lint: lint-lbist
elab: elab-lbist
lint-lbist: $(LBIST_LINT_TARGETS)
elab-lbist: $(LBIST_ELAB_TARGETS)

$(LBIST_LINT_TARGETS): lint-lbist-%:
	$(VERILATOR) --lint-only -Wall --default-language 1364-2005 --top-module $(LBIST_TOP) $(LINT_WAIVERS) \
		-F $(LBIST_RTL_F) $(call lbist_gparams,$*)
	$(SLANG) -q -Wextra -Werror --std 1364-2005 --top $(LBIST_TOP) -F $(LBIST_RTL_F) $(call lbist_gparams,$*)
	@echo "lint lbist $*: clean"

# The clock gate's latch, open while clk is low, is the one latch allowed.
# read_slang flattens the design, so it is found by its source file, and
# exactly one must be there.
LBIST_ELAB_SCRIPT := hierarchy -check -top $(LBIST_TOP); proc; check -assert -noinit; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$_DLATCH_* t:$$_DLATCHSR_* %u %u %u %u \
		a:src=*/jf_clock_gate.v:* %d; \
	select -assert-count 1 t:$$dlatch r:EN_POLARITY=0 %i a:src=*/jf_clock_gate.v:* %i; \
	scc -select; select -assert-none %

$(LBIST_ELAB_TARGETS): elab-lbist-%:
	@mkdir -p $(OUT)/elab
	@$(YOSYS) -q -l $(OUT)/elab/lbist_$*.log \
		-p 'read_slang --top $(LBIST_TOP) -F $(LBIST_RTL_F) $(call lbist_gparams,$*); $(LBIST_ELAB_SCRIPT)' \
		|| { grep -E '^(Warning|ERROR)' $(OUT)/elab/lbist_$*.log | head -40; echo "elab lbist $*: FAILED, see $(OUT)/elab/lbist_$*.log"; exit 1; }
	@echo "elab lbist $*: one latch, the clock gate's, and no other latch, combinational loop, undriven or multiply driven net"

# jf_lbist's top-level tests, one testbench build per shipped build, results
# named lbist_<test> and known failures in their own list
LBIST_TB_TOP := jf_lbist_tb_top
LBIST_TESTS_LIST := dv/lbist/tests.list
LBIST_KNOWN_FAILURES := dv/lbist/known_failures.list
LBIST_CHECKERS_F := $(wildcard dv/lbist/checkers/checkers.f)
# As for the other blocks, make coverage counts the min and default builds.
# Only the max build elaborates the 64-chain words and MISR, and
# LBIST_COVERAGE_CONFIGS="min default max" counts them too.
LBIST_COVERAGE_CONFIGS ?= min default

LBIST_TOP_RESULTS := $(shell awk '!/^[ \t]*(\#|$$)/ { n = split($$2, c, ","); \
	for (i = 1; i <= n; i++) print "$(RESULTS)/lbist/" c[i] "/lbist_" $$1 ".res" }' $(LBIST_TESTS_LIST) 2>/dev/null)
ALL_RESULTS += $(LBIST_TOP_RESULTS)
.PHONY: test-lbist
test-runs: $(LBIST_TOP_RESULTS)
test-lbist: $(LBIST_TOP_RESULTS)

LBIST_TB_BINARIES := $(foreach config,$(LBIST_CONFIGS),$(OUT)/lbist_tb/$(config)/V$(LBIST_TB_TOP))
$(LBIST_TB_BINARIES): $(OUT)/lbist_tb/%/V$(LBIST_TB_TOP): $(SIM_SOURCES)
	@rm -rf $(@D); mkdir -p $(@D)
	@echo "build lbist tb $*"
	@$(VERILATOR_SIM) $(if $(filter $*,$(LBIST_COVERAGE_CONFIGS)),$(COVERAGE_FLAGS)) --top-module $(LBIST_TB_TOP) \
		-Mdir $(@D) -F dv/lbist/tb/tb.f -F $(LBIST_RTL_F) \
		$(addprefix -F ,$(LBIST_CHECKERS_F)) $(call lbist_gparams,$*) > $(@D)/build.log 2>&1 \
		|| { echo "build lbist tb $*: FAILED, see $(@D)/build.log"; rm -f $@; }

define lbist_top_rules
$(RESULTS)/lbist/$(1)/lbist_%.res: KNOWN_FAILURES := $(LBIST_KNOWN_FAILURES)
$(RESULTS)/lbist/$(1)/lbist_%.res: $(OUT)/lbist_tb/$(1)/V$(LBIST_TB_TOP)
	@mkdir -p $$(@D)
	@if [ -x $$< ]; then \
		rm -f $$(@D)/$$*.dat; \
		timeout $(TEST_TIMEOUT) $$< +TEST=$$* $(SIM_ARGS) +verilator+coverage+file+$$(@D)/$$*.dat \
			> $$(@D)/$$*.log 2>&1; \
		echo $$$$? > $$(@D)/$$*.rc; \
	else echo "testbench did not build, see $$(<D)/build.log" > $$(@D)/$$*.log; echo 1 > $$(@D)/$$*.rc; fi
	@$$(call judge,lbist_$$*,$(1),$$@,[ "$$$$(cat $$(@D)/$$*.rc)" = 0 ] && grep -q -x 'PASS $$*' $$(@D)/$$*.log,$$(@D)/$$*.log)
endef
$(foreach config,$(LBIST_CONFIGS),$(eval $(call lbist_top_rules,$(config))))

$(RESULTS)/lbist/%.res:
	@mkdir -p $(@D)
	@echo "FAIL $(notdir $*) $(patsubst %/,%,$(dir $*)) (no such build)" | tee $@

# jf_lbist end to end with Jackfish-FCU: jf_lbist in its default build beside
# the FCU build named in dv/lbist/e2e/tests.list, each on its own clock. The
# synchronizers that both use are compiled once.
LBIST_E2E_TOP := jf_lbist_e2e_top
LBIST_E2E_TESTS_LIST := dv/lbist/e2e/tests.list
LBIST_E2E_CONFIGS := fcu_min
LBIST_E2E_PARAMS_fcu_min := NUM_FAULTS=16 NUM_PAIRS=1 LOG_DEPTH=8
LBIST_E2E_FCU_FILES := $(filter-out $(call rtl_list,$(LBIST_RTL_F)),$(call rtl_list,rtl/jf_fcu.f))

LBIST_E2E_RESULTS := $(shell awk '!/^[ \t]*(\#|$$)/ { n = split($$2, c, ","); \
	for (i = 1; i <= n; i++) print "$(RESULTS)/lbist_e2e/" c[i] "/lbist_" $$1 ".res" }' $(LBIST_E2E_TESTS_LIST) 2>/dev/null)
ALL_RESULTS += $(LBIST_E2E_RESULTS)
test-runs: $(LBIST_E2E_RESULTS)
test-lbist: $(LBIST_E2E_RESULTS)

LBIST_E2E_BINARIES := $(foreach config,$(LBIST_E2E_CONFIGS),$(OUT)/lbist_e2e/$(config)/V$(LBIST_E2E_TOP))
$(LBIST_E2E_BINARIES): $(OUT)/lbist_e2e/%/V$(LBIST_E2E_TOP): $(SIM_SOURCES)
	@rm -rf $(@D); mkdir -p $(@D)
	@echo "build lbist e2e $*"
	@$(VERILATOR_SIM) --timescale 1ps/1fs --top-module $(LBIST_E2E_TOP) -Mdir $(@D) -F dv/lbist/e2e/e2e.f \
		-F $(LBIST_RTL_F) $(addprefix -F ,$(LBIST_CHECKERS_F)) $(LBIST_E2E_FCU_FILES) \
		$(addprefix -G,$(LBIST_E2E_PARAMS_$*)) > $(@D)/build.log 2>&1 \
		|| { echo "build lbist e2e $*: FAILED, see $(@D)/build.log"; rm -f $@; }

define lbist_e2e_rules
$(RESULTS)/lbist_e2e/$(1)/lbist_%.res: KNOWN_FAILURES := $(LBIST_KNOWN_FAILURES)
$(RESULTS)/lbist_e2e/$(1)/lbist_%.res: $(OUT)/lbist_e2e/$(1)/V$(LBIST_E2E_TOP)
	@mkdir -p $$(@D)
	@if [ -x $$< ]; then \
		timeout $(TEST_TIMEOUT) $$< +TEST=$$* $(SIM_ARGS) > $$(@D)/$$*.log 2>&1; \
		echo $$$$? > $$(@D)/$$*.rc; \
	else echo "testbench did not build, see $$(<D)/build.log" > $$(@D)/$$*.log; echo 1 > $$(@D)/$$*.rc; fi
	@$$(call judge,lbist_$$*,$(1),$$@,[ "$$$$(cat $$(@D)/$$*.rc)" = 0 ] && grep -q -x 'PASS $$*' $$(@D)/$$*.log,$$(@D)/$$*.log)
endef
$(foreach config,$(LBIST_E2E_CONFIGS),$(eval $(call lbist_e2e_rules,$(config))))

$(RESULTS)/lbist_e2e/%.res:
	@mkdir -p $(@D)
	@echo "FAIL $(notdir $*) $(patsubst %/,%,$(dir $*)) (no such build)" | tee $@

# later checks

# RTL line and branch coverage and the test plan's cover points, merged over
# the runs of make test named above, see dv/coverage
COVERAGE_RUNS := $(foreach config,$(COVERAGE_CONFIGS),$(foreach result,$(filter $(RESULTS)/top/$(config)/%,$(TOP_RESULTS)), \
		$(result)=$(result:.res=.dat))) \
	$(foreach unit,$(COVERAGE_UNITS),$(foreach config,$(UNIT_CONFIGS_$(unit)), \
		$(RESULTS)/unit/$(config)/$(unit).res=$(OUT)/unit/$(unit)/$(config)/coverage.dat))

# jf_lsc from its own runs, each data file beside its test's log. The
# end-to-end level is not counted, because the points that these runs miss
# need upsets or a wrap of the cycle counter, which its tests do not drive.
LSC_COVERAGE_RUNS := $(foreach config,$(LSC_COVERAGE_CONFIGS), \
		$(foreach result,$(filter $(RESULTS)/lsc/$(config)/%,$(LSC_TOP_RESULTS)), \
		$(result)=$(dir $(result))$(patsubst lsc_%.res,%.dat,$(notdir $(result))))) \
	$(foreach unit,$(LSC_COVERAGE_UNITS),$(foreach config,$(UNIT_CONFIGS_$(unit)), \
		$(RESULTS)/unit/$(config)/$(unit).res=$(OUT)/unit/$(unit)/$(config)/coverage.dat))

# jf_lbist from its own top-level runs, named as jf_lsc's are. The end-to-end
# level is not counted, as for jf_lsc.
LBIST_COVERAGE_RESULTS := $(foreach config,$(LBIST_COVERAGE_CONFIGS),$(filter $(RESULTS)/lbist/$(config)/%,$(LBIST_TOP_RESULTS)))
LBIST_COVERAGE_RUNS := $(foreach result,$(LBIST_COVERAGE_RESULTS), \
	$(result)=$(dir $(result))$(patsubst lbist_%.res,%.dat,$(notdir $(result))))

# each block passes or fails on its own, and all are always reported
coverage: test
	@status=0; \
	dv/coverage/report.sh fcu $(OUT)/coverage $(COVERAGE_RUNS) || status=1; \
	dv/coverage/report.sh lsc $(OUT)/lsc_coverage $(LSC_COVERAGE_RUNS) || status=1; \
	dv/coverage/report.sh lbist $(OUT)/lbist_coverage $(LBIST_COVERAGE_RUNS) || status=1; \
	exit $$status

# jf_lbist alone, from the runs it counts, without the rest of make test
.PHONY: coverage-lbist
coverage-lbist:
	@$(MAKE) --no-print-directory -k $(LBIST_COVERAGE_RESULTS) || true
	@dv/coverage/report.sh lbist $(OUT)/lbist_coverage $(LBIST_COVERAGE_RUNS)

# deliberate one-line bugs, each built in its own copy of the RTL, see dv/mutants
MUTANT_JOBS ?= $(NPROC)
mutants:
	@BUILD=$(OUT)/mutants JOBS=$(MUTANT_JOBS) dv/mutants/run.sh
	@TABLE=dv/mutants/lsc_mutants.tsv BUILD=$(OUT)/mutants-lsc JOBS=$(MUTANT_JOBS) dv/mutants/run.sh
	@TABLE=dv/mutants/lbist_mutants.tsv BUILD=$(OUT)/mutants-lbist JOBS=$(MUTANT_JOBS) dv/mutants/run.sh

# SymbiYosys proofs at small sizes, see dv/formal. Both sets always run and
# each passes or fails on its own.
formal:
	@status=0; \
	FORMAL_OUT=$(OUT)/formal dv/formal/run.sh || status=1; \
	FORMAL_OUT=$(OUT)/formal-lbist dv/formal/lbist/run.sh || status=1; \
	exit $$status

# jf_lbist's proofs alone, see dv/formal/lbist
.PHONY: formal-lbist
formal-lbist:
	@FORMAL_OUT=$(OUT)/formal-lbist dv/formal/lbist/run.sh

# upset campaign on the default build, outside CI, see dv/campaign
# CAMPAIGN_WEIBULL holds the shape, the scale and its unit (cycles or ns) of
# the upset durations. The project's values are shape 0.8 and a scale of one
# clock period, and campaign-long runs the same sites and upset cycles with a
# scale of four periods.
CAMPAIGN_WEIBULL ?= 0.8 1 cycles
CAMPAIGN_LONG_WEIBULL ?= 0.8 4 cycles
CAMPAIGN_SYNTH ?= /tmp/jf_campaign_synth
CAMPAIGN_JOBS ?= 3
CAMPAIGN = CAMPAIGN_SYNTH=$(CAMPAIGN_SYNTH) RTL_F=$(abspath $(RTL_F)) MACRO_MODEL=$(abspath $(MACRO_MODEL)) \
	PARAMS="$(PARAMS_default)" RUNS=2000 SEED=20240611 JOBS=$(CAMPAIGN_JOBS) SIM_JOBS=$(SIM_JOBS) \
	VERILATOR=$(VERILATOR) dv/campaign/run.sh

.PHONY: campaign-long

campaign:
	@CAMPAIGN_OUT=$(OUT)/campaign WEIBULL="$(CAMPAIGN_WEIBULL)" $(CAMPAIGN)

campaign-long:
	@CAMPAIGN_OUT=$(OUT)/campaign-long WEIBULL="$(CAMPAIGN_LONG_WEIBULL)" $(CAMPAIGN)

# jf_lsc's own upset campaign on its default build, outside CI. Durations are
# Weibull with shape 0.8 and a scale of one 800 MHz period.
LSC_CAMPAIGN_SYNTH ?= /tmp/jf_lsc_campaign_synth
LSC_CAMPAIGN_PARAMS := LAG=2 STATE_WORDS=40 MISC_W=64 IN_W=16 STORE_DEPTH=8 RETIRE_DIST=2 MAX_READS=4

.PHONY: campaign-lsc

campaign-lsc:
	@CAMPAIGN_OUT=$(OUT)/campaign-lsc CAMPAIGN_SYNTH=$(LSC_CAMPAIGN_SYNTH) PARAMS="$(LSC_CAMPAIGN_PARAMS)" \
		RUNS=2000 SEED=20240611 WEIBULL="0.8 1.25 ns" PERIOD_NS=1.25 JOBS=$(CAMPAIGN_JOBS) \
		SIM_JOBS=$(SIM_JOBS) VERILATOR=$(VERILATOR) dv/campaign/jf_lsc_run.sh

# synthesis and layout, outside CI

SYNTH_BUILD ?= /tmp/jf_synth
PNR_BUILD ?= /tmp/jf_pnr
FLOW_CORES ?= $(NPROC)
# $(1) build folder, $(2) flow variant, $(3) config, $(4) file list, $(5) parameters
FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/$(3) JF_ROOT=$(CURDIR) JF_FILELIST=$(abspath $(4)) NUM_CORES=$(FLOW_CORES) \
	FLOW_VARIANT=$(2) $(5)

# $(1) build folder, $(2) flow variant, $(3) config, $(4) file list, $(5) parameters,
# $(6) last flow step, $(7) check script
define flow_recipe
	@test -d "$(FLOW_HOME)" || { echo "$@: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(1)
	$(call FLOW,$(1),$(2),$(3),$(4),$(5)) $(6)
	$(call FLOW,$(1),$(2),$(3),$(4),$(5)) run RUN_SCRIPT=$(CURDIR)/$(7) RUN_LOG_NAME_STEM=$(basename $(notdir $(7)))
endef

# Lay out a reduced size, because the default build is past 40,000 cells.
PARAMS_pnr := NUM_FAULTS=32 NUM_PAIRS=8 LOG_DEPTH=32
LSC_SYNTH_BUILD ?= /tmp/jf_lsc_synth
LSC_PNR_BUILD ?= /tmp/jf_lsc_pnr

.PHONY: synth-fcu synth-lsc pnr-fcu pnr-lsc
synth: synth-fcu synth-lsc
pnr: pnr-fcu pnr-lsc

synth-fcu:
	$(call flow_recipe,$(SYNTH_BUILD),synth,syn/config.mk,$(RTL_F),$(PARAMS_default),synth,syn/report.tcl)

pnr-fcu:
	$(call flow_recipe,$(PNR_BUILD),pnr,syn/config.mk,$(RTL_F),$(PARAMS_pnr),finish,syn/pnr_check.tcl)

# jf_lsc, default build, from its own config and SDC
synth-lsc:
	$(call flow_recipe,$(LSC_SYNTH_BUILD),synth,syn/lsc/config.mk,$(LSC_RTL_F),,synth,syn/report.tcl)

pnr-lsc:
	$(call flow_recipe,$(LSC_PNR_BUILD),pnr,syn/lsc/config.mk,$(LSC_RTL_F),,finish,syn/pnr_check.tcl)

# jf_lbist, default build, from its own config and SDC, with the platform's
# clock gate cell behind jf_clock_gate
LBIST_SYNTH_BUILD ?= /tmp/jf_lbist_synth
LBIST_PNR_BUILD ?= /tmp/jf_lbist_pnr

.PHONY: synth-lbist pnr-lbist
synth: synth-lbist
pnr: pnr-lbist

synth-lbist:
	$(call flow_recipe,$(LBIST_SYNTH_BUILD),synth,syn/lbist/config.mk,$(LBIST_RTL_F),,synth,syn/report.tcl)

pnr-lbist:
	$(call flow_recipe,$(LBIST_PNR_BUILD),pnr,syn/lbist/config.mk,$(LBIST_RTL_F),,finish,syn/pnr_check.tcl)

# gate level, outside CI, on the netlist that make pnr synthesized

GL_BUILD ?= /tmp/jf_gl
GL_NETLIST ?= $(PNR_BUILD)/results/asap7/jf_fcu/pnr/1_2_yosys.v
GL_TEST ?= fatal_latency_l0
ASAP7 = $(FLOW_HOME)/platforms/asap7
GL_LIBERTY = $(addprefix $(ASAP7)/lib/NLDM/asap7sc7p5t_,AO_RVT_TT_nldm_211120.lib.gz \
	INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz SIMPLE_RVT_TT_nldm_211120.lib.gz \
	SEQ_RVT_TT_nldm_220123.lib)
GL_CELLS = $(addprefix $(ASAP7)/verilog/stdcell/,asap7sc7p5t_AO_RVT_TT_201020.v \
	asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GL_PARAMS = $(call gparams,pnr)
GL_FLATTEN = $(foreach lib,$(GL_LIBERTY),read_liberty -ignore_miss_func $(lib);) \
	read_verilog -lib $(ASAP7)/verilog/stdcell/empty.v; read_verilog $(GL_NETLIST); hierarchy -top jf_fcu; \
	flatten; delete t:TAPCELL* t:FILLER* t:DECAP*; rename jf_fcu jf_fcu_gates; \
	write_verilog -noattr $(GL_BUILD)/test/netlist.v

.PHONY: gl-test gl-reset gl-inputs

gl-inputs:
	@test -d "$(FLOW_HOME)" || { echo "gl: FLOW_HOME is not set"; exit 1; }
	@for file in $(GL_NETLIST) $(GL_LIBERTY) $(GL_CELLS); do \
		test -f $$file || { echo "gl: missing $$file"; exit 1; }; done

# In Verilator the platform's Verilog cells, whose flops clock through nets
# driven by timing checks, failed reset_values on a netlist that passes it on
# the cell functions of the platform's Liberty files, so the netlist is
# flattened onto those functions. gl-reset runs the Verilog cells in Icarus.
gl-test: gl-inputs
	@rm -rf $(GL_BUILD)/test; mkdir -p $(GL_BUILD)/test
	$(YOSYS) -q -l $(GL_BUILD)/test/flatten.log -p '$(GL_FLATTEN)'
	$(VERILATOR) --binary --timing --assert -j $(NPROC) -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -fno-dfg \
		--x-assign unique --x-initial unique -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" -DJF_GATE_LEVEL \
		--top-module $(TB_TOP) -Mdir $(GL_BUILD)/test/obj -F dv/tb/tb.f dv/gl/jf_fcu_gates_wrap.v \
		$(GL_BUILD)/test/netlist.v $(GL_PARAMS) > $(GL_BUILD)/test/build.log 2>&1 \
		|| { tail -20 $(GL_BUILD)/test/build.log; echo "gl-test: build FAILED"; exit 1; }
	@$(GL_BUILD)/test/obj/V$(TB_TOP) +TEST=$(GL_TEST) $(SIM_ARGS) > $(GL_BUILD)/test/run.log 2>&1; \
	grep MEASURE $(GL_BUILD)/test/run.log; \
	if grep -q -x 'PASS $(GL_TEST)' $(GL_BUILD)/test/run.log; then echo "gl-test: $(GL_TEST) passed on the netlist"; \
	else tail -20 $(GL_BUILD)/test/run.log; echo "gl-test: $(GL_TEST) FAILED on the netlist"; exit 1; fi

# Icarus runs the platform's Verilog cells from X with their UDP tables
gl-reset: gl-inputs
	@rm -rf $(GL_BUILD)/reset; mkdir -p $(GL_BUILD)/reset
	iverilog -g2005 -o $(GL_BUILD)/reset/sim.vvp -s jf_gl_reset_tb \
		$(foreach p,$(PARAMS_pnr),-Pjf_gl_reset_tb.$(p)) dv/gl/jf_gl_reset_tb.v $(GL_NETLIST) $(GL_CELLS) \
		> $(GL_BUILD)/reset/build.log 2>&1 || { grep -v sorry $(GL_BUILD)/reset/build.log | tail -20; exit 1; }
	@vvp -n $(GL_BUILD)/reset/sim.vvp > $(GL_BUILD)/reset/run.log 2>&1; tail -5 $(GL_BUILD)/reset/run.log; \
	grep -q '^PASS jf_gl_reset' $(GL_BUILD)/reset/run.log

format-check:
	@status=0; for file in $(RTL_FILES); do \
		$(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "format-check: $$file needs formatting"; status=1; }; \
	done; exit $$status

clean:
	rm -rf $(OUT)
