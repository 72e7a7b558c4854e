# ============================================================================
# Makefile : lint, tests, elaboration and synthesis of Comrie-PSD
# ============================================================================

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := ci

# ============================================================================
# Design and lists
# ============================================================================
TOP          ?= cm_top
SIM_LIST     ?= rtl/cm_sim.f
SYN_LIST     ?= rtl/cm_syn.f
UNIT_LIST    ?= rtl/cm_rtl.f
CHECKER_LIST ?= dv/checkers/checkers.f
TEST_LIST    ?= dv/tests.list
SDC          ?= syn/cm_top.sdc
BUILD        ?= build

# ============================================================================
# PDK
# ============================================================================
# FLOW_HOME is the flow-scripts folder that holds the ASAP7 platform
PLATFORM_DIR  ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR       ?= $(PLATFORM_DIR)/lib/NLDM
MACRO_LEFS    ?= $(wildcard $(PLATFORM_DIR)/lef/fake*.lef)
MACRO_LIBS    ?= $(wildcard $(LIB_DIR)/fakeram*.lib $(LIB_DIR)/fakeregfile*.lib)
STDCELL_LIBS  ?= $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_STUBS   := $(BUILD)/macros/cm_asap7_macros.sv

# ============================================================================
# Open tools
# ============================================================================
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang

VERILATOR_LINT_FLAGS ?= --lint-only -Wall --timing rtl/cm_waivers.vlt
SLANG_FLAGS          ?= -Werror --quiet

# Tests build with assertions on and start from random register values. The
# run-once C++ of a model (constructors, static and initial settling) is
# compiled without optimization, because at -O2 the constructor of the
# top-level testbench took most of its build. The coverage build compiles the
# rest at -O1, because that halves the compile of the top-level testbench and
# lengthens its runs by up to an eighth. The coverage data of a run is the
# same at either level.
TEST_OPT_FAST        ?= $(if $(filter 1,$(COVERAGE)),-O1,-O2)
VERILATOR_OPT_FLAGS  ?= -MAKEFLAGS OPT_FAST=$(TEST_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS OPT_SLOW=-O0
VERILATOR_TEST_FLAGS ?= --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
                        --build-jobs $(shell nproc) $(VERILATOR_OPT_FLAGS) rtl/cm_waivers.vlt
VERILATOR_RUN_FLAGS  ?= +verilator+rand+reset+2
COVERAGE             ?= 0
# Coverage points are registered in functions of at most 1,000 statements,
# because one function for the whole top level took the C++ compiler over
# half an hour. The C++ of a coverage build is grouped into 16 files rather
# than one a build job, because with eight the largest took most of the
# compile alone.
ifeq ($(COVERAGE),1)
VERILATOR_TEST_FLAGS += --coverage-line --coverage-user --output-split-cfuncs 1000 --output-groups 16 \
                        dv/tb/cm_tb_cover.vlt
endif
DPI_CFLAGS           ?= -O2
TEST_FAIL_PATTERNS   ?= TEST FAILED|%Error|Assertion failed

# Tests in parallel: JOBS, else the number given to make -j, else 2
JOBS         ?=
TEST_JOBS     = $(or $(JOBS),$(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),2)
TEST_TIMEOUT ?= 600
BUILD_TIMEOUT ?= 1800
TESTS        ?=
# Longest runs of the top-level testbench, longest first, as measured in the
# coverage build. They start as soon as their model is built, ahead of the
# other runs given a length, so that none of them starts late and ends alone.
TEST_FIRST   ?= gain_settling_verilator gain_tracking_verilator msr_sustained_verilator \
                classification_0_verilator classification_1_verilator classification_2_verilator \
                classification_3_verilator tof_sustained_verilator tof_random_verilator \
                bank_swap_sustained_verilator multiclass_sustained_verilator histogram_edges_verilator

# Synthesis units and their cell targets (label:modules:share:target)
SYNTH_KEEP   ?= cm_front cm_wbuf cm_feat cm_tree cm_adc cm_time cm_arb cm_rel cm_fab \
                cm_hist cm_dma cm_regs cm_msr cm_tof cm_gain
AREA_GROUPS  ?= channel:cm_front+cm_wbuf+cm_feat:2:6000 tree:cm_tree:1:20000 msr:cm_msr:1:6000 \
                tof:cm_tof:1:9000 gain:cm_gain:1:4500

include tools/tools.mk

# ============================================================================
# Targets
# ============================================================================
.PHONY: ci lint lint-sim lint-syn test elab synth formal mutants coverage pnr pnr-report equiv gate clean

# make ci runs every line of the test list once, inside coverage: the
# Verilator models are built with coverage, and the second simulator's tests
# and the scripts run beside them. The proofs and the planted faults run at
# the same time at a lower priority, so they take the cores that the long
# runs of coverage leave idle. Lint and elaboration start beside the three
# branches, because the coverage build of the top-level testbench sets the
# length of the run. A failure of either still fails make ci, once the
# branches have ended. The job slots cover every target below at once, so
# that no lint step waits for a branch to end.
CI_NICE ?= 10

ci:
	$(MAKE) --no-print-directory -j8 --output-sync=target JOBS=$(TEST_JOBS) lint elab ci-coverage ci-formal \
	  ci-mutants

# Each branch gets a job server of its own. Sharing the three slots of the
# make above, the proof engines held them for their whole run, and the model
# builds of coverage were left one or two compile jobs and ran into their
# time-out.
CI_BRANCH = MAKEFLAGS= $(MAKE) --no-print-directory BUILD=$(BUILD) JOBS=$(TEST_JOBS)

.PHONY: ci-coverage ci-formal ci-mutants
ci-coverage:
	$(CI_BRANCH) coverage COVER_RUN=all

ci-formal:
	nice -n $(CI_NICE) env $(CI_BRANCH) formal

ci-mutants:
	nice -n $(CI_NICE) env $(CI_BRANCH) mutants

lint: lint-sim lint-syn

lint-sim:
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f $(SIM_LIST) -f $(CHECKER_LIST) --top-module $(TOP)
	$(SLANG) $(SLANG_FLAGS) -f $(SIM_LIST) -f $(CHECKER_LIST) --top $(TOP)

lint-syn: $(MACRO_STUBS)
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f $(SYN_LIST) $(MACRO_STUBS) --top-module $(TOP)
	$(SLANG) $(SLANG_FLAGS) -f $(SYN_LIST) $(MACRO_STUBS) --top $(TOP)

test:
	mkdir -p $(BUILD)/test
	$(PYTHON) $(TEST_RUNNER) --list $(TEST_LIST) --build $(BUILD)/test \
	  --jobs $(TEST_JOBS) --timeout $(TEST_TIMEOUT) --only="$(TESTS)" --first="$(TEST_FIRST)" \
	  --verilator="$(VERILATOR) $(VERILATOR_TEST_FLAGS)" \
	  --verilator-run="$(VERILATOR_RUN_FLAGS)" \
	  --cc="$(CC)" --cflags="$(DPI_CFLAGS)" --sim2="$(SIM2) $(SIM2_FLAGS)" \
	  --sim2-random="$(SIM2_RANDOM_FLAGS)" --build-timeout $(BUILD_TIMEOUT) \
	  --fail-patterns="$(TEST_FAIL_PATTERNS)|$(SIM2_FAIL_PATTERNS)"

elab: $(MACRO_STUBS)
	$(call elab_command,$(TOP),$(MACRO_STUBS),$(SYN_LIST))

synth: check-units
	@test -n "$(MACRO_LIBS)" || { echo "synth: no macro Liberty files in $(LIB_DIR)"; exit 1; }
	mkdir -p $(BUILD)/synth
	$(call synth_command,$(TOP),$(SDC),$(STDCELL_LIBS) $(MACRO_LIBS),$(SYNTH_KEEP),$(BUILD)/synth,$(SYN_LIST))
	$(call synth_report_command,$(BUILD)/synth,$(addprefix --macro ,$(basename $(notdir $(MACRO_LIBS)))) \
	  $(addprefix --group ,$(AREA_GROUPS)))

# Four-channel proofs of the engine path, one task a job, longest first
SBY          ?= sby
FORMAL_TASKS ?= release_t3 msr arb rel_fine_cover cover_release msr_wide rel_fine_deep release_t2 rel_fine \
                gain cover_queue swap cover_arb release_t1 msr_mid msr_p0 msr_far gain_cover
# Wall-clock budget of one task. In make ci the proofs run at a lower priority
# beside coverage, where release_t3, which closes in under 600 s alone, took
# 844 s, 1,394 s and once more than 1,500 s.
FORMAL_TIMEOUT ?= 2400
FORMAL_JOBS  ?= $(TEST_JOBS)
# Tasks that are run but known not to close, each listed among the known
# issues of the README, with a budget of their own that bounds the length of
# make ci
FORMAL_KNOWN ?= msr
FORMAL_KNOWN_TIMEOUT ?= 1500

formal:
	mkdir -p $(BUILD)/formal
	$(PYTHON) dv/formal/run_tasks.py --sby $(SBY) --build $(BUILD)/formal --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_TIMEOUT) --known "$(FORMAL_KNOWN)" --known-timeout $(FORMAL_KNOWN_TIMEOUT) \
	  $(FORMAL_TASKS)

# Planted faults, each on a copy of the tree, against the tests of their table.
# MUTANTS picks some rows by id, for example MUTANTS="M58 M59".
MUTANT_JOBS ?= $(TEST_JOBS)
MUTANTS     ?=

mutants:
	mkdir -p $(BUILD)/mutants
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  $(if $(MUTANTS),--only "$(MUTANTS)")

# Line, branch and cover point coverage of every Verilator test of the list.
# COVER_RUN=all runs the whole list in the same pass. The synthesis list is
# one of the unit lists of the report, because the ASAP7 RAM wrappers are
# built only there and by their unit benches.
VERILATOR_COVERAGE  ?= verilator_coverage
COVER_BUILD         ?= $(BUILD)/coverage
COVER_TESTS         ?= $(shell awk '$$2 == "verilator" {print $$1}' $(TEST_LIST))
COVER_RUN           ?= verilator
COVER_TARGET        ?= 90
COVER_CFLAGS        ?= -O2
COVER_BUILD_TIMEOUT ?= 1800
COVER_TEST_TIMEOUT  ?= 1800

coverage:
	mkdir -p $(COVER_BUILD)
	status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 BUILD=$(COVER_BUILD) \
	  TESTS="$(if $(filter all,$(COVER_RUN)),,$(COVER_TESTS))" \
	  DPI_CFLAGS="$(COVER_CFLAGS)" BUILD_TIMEOUT=$(COVER_BUILD_TIMEOUT) \
	  TEST_TIMEOUT=$(COVER_TEST_TIMEOUT) || status=1; \
	files=""; for test in $(COVER_TESTS); do \
	  file=$(COVER_BUILD)/test/$$test/coverage.dat; \
	  if [ -s $$file ]; then files="$$files $$file"; else echo "coverage: no data from $$test"; status=1; fi; \
	done; \
	$(VERILATOR_COVERAGE) --write $(COVER_BUILD)/merged.dat $$files; \
	$(VERILATOR_COVERAGE) --annotate $(COVER_BUILD)/annotated $(COVER_BUILD)/merged.dat > /dev/null; \
	$(PYTHON) dv/scripts/coverage_report.py --data $(COVER_BUILD)/merged.dat --target $(COVER_TARGET) \
	  --units $(SIM_LIST) $(SYN_LIST) $(UNIT_LIST) --exclusions dv/tb/cm_tb_cover.vlt | tee $(COVER_BUILD)/report.txt || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)

# ============================================================================
# Layout and equivalence, outside CI
# ============================================================================
# Each block is synthesized and laid out alone from one config and SDC, at
# most PNR_JOBS at a time. cm_pair is the front end, buffer and features of
# one channel pair.
PNR_BLOCKS   ?= cm_tree cm_time cm_rel cm_regs cm_adc cm_hist cm_dma cm_arb cm_pair cm_fab cm_msr cm_tof \
                cm_gain
PNR_CONFIG   ?= syn/pnr/config.mk
PNR_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
PNR_LIBS     ?= $(STDCELL_LIBS) $(MACRO_LIBS)
PNR_CORES    ?= 2
PNR_JOBS     ?= 2
EQ_BUDGET    ?= 1200
PNR_DIR       = $(BUILD)/pnr

pnr: check-units
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix layout-,$(PNR_BLOCKS)) || status=1; \
	$(call layout_report_command,$(addprefix $(PNR_DIR)/,$(PNR_BLOCKS))) || status=1; exit $$status

pnr-report:
	$(call layout_report_command,$(addprefix $(PNR_DIR)/,$(PNR_BLOCKS)))

layout-%:
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*/synth
	$(call synth_block_command,$*,$(SDC),$(PNR_LIBS),$(PNR_DONT_USE),$(PNR_DIR)/$*/synth,$(SYN_LIST))
	$(call layout_command,$*,$(PNR_CONFIG),$(PNR_DIR)/$*,$(PNR_DIR)/$*/synth/$*.v,$(PNR_CORES))

# Each routed netlist of make pnr against its RTL
equiv:
	@status=0; for block in $(PNR_BLOCKS); do \
	  rm -rf $(PNR_DIR)/$$block/eq; mkdir -p $(PNR_DIR)/$$block/eq; \
	  if ( $(call equivalence_command,$$block,$(PNR_LIBS),$(PNR_DIR)/$$block,$(SYN_LIST),,$(EQ_BUDGET)) ); \
	  then echo "PASS  equivalence $$block"; else echo "FAIL  equivalence $$block"; status=1; fi; \
	done; exit $$status

# ============================================================================
# Unit sources and macro stubs
# ============================================================================
UNIT_FILES = $(shell sed -e 's|//.*||' -e 's/#.*//' $(UNIT_LIST))

.PHONY: check-units
check-units:
	missing="$(filter-out $(wildcard $(UNIT_FILES)),$(UNIT_FILES))"; \
	if [ -n "$$missing" ]; then echo "missing unit sources: $$missing"; exit 1; fi

$(MACRO_STUBS): syn/macro_stubs.py
	@echo "macro stubs: $@"
	@test -n "$(MACRO_LEFS)" || { echo "no macro LEF files in $(PLATFORM_DIR)/lef (is FLOW_HOME set?)"; exit 1; }
	mkdir -p $(dir $@)
	@$(PYTHON) syn/macro_stubs.py $@ $(MACRO_LEFS)

# ============================================================================
# Gate level, outside CI
# ============================================================================
# The netlist of make synth in the second simulator with the macro models of
# dv/gate and the PDK cell models
GATE_LIST    ?= dv/gate/gate.list
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_CELLS   ?= $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_TT_*.v)
GATE_MODELS  ?= $(GATE_CELLS) $(PLATFORM_DIR)/verilog/stdcell/empty.v

gate: synth
	@test -n "$(GATE_CELLS)" || { echo "gate: no cell models in $(PLATFORM_DIR)/verilog/stdcell"; exit 1; }
	mkdir -p $(BUILD)/gate
	$(PYTHON) $(TEST_RUNNER) --list $(GATE_LIST) --build $(BUILD)/gate \
	  --jobs $(TEST_JOBS) --timeout $(TEST_TIMEOUT) --only="$(TESTS)" \
	  --verilator="$(VERILATOR) $(VERILATOR_TEST_FLAGS)" \
	  --verilator-run="$(VERILATOR_RUN_FLAGS)" \
	  --cc="$(CC)" --cflags="$(DPI_CFLAGS)" \
	  --sim2="$(SIM2) $(SIM2_FLAGS) $(SIM2_GATE_FLAGS) $(GATE_NETLIST) $(GATE_MODELS)" \
	  --sim2-random="$(SIM2_RANDOM_FLAGS)" --build-timeout $(BUILD_TIMEOUT) \
	  --fail-patterns="$(TEST_FAIL_PATTERNS)|$(SIM2_FAIL_PATTERNS)"
