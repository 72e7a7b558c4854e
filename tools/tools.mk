# ============================================================================
# tools.mk : commands and options of the synthesis and simulation tools
# ============================================================================

# Second simulator
SIM2              ?= poppy
SIM2_FLAGS        ?= sim --timescale 1ns/1ps
SIM2_FAIL_PATTERNS = [ProcAssertFail]|ERROR:
# Gate level: cell models without their timing paths and checks
SIM2_GATE_FLAGS   ?= -nospecify
# Random start state for a test line with +random_state=N
SIM2_RANDOM_FLAGS ?= --two-state=random:{seed} --two-state-module cm_top

# Test runner, which drives both simulators
TEST_RUNNER ?= tools/run_tests.py

# Elaboration check: latches, loops, undriven and multiply driven nets.
# Macro stubs are trusted files whose modules have only ports.
SYNTH ?= gatesyn
elab_command = $(SYNTH) lint --top $(1) --rules chip --no-latches \
  --ours $(2) --empty-blackboxes -f $(3)

# Synthesis: top, SDC, Liberty files, kept modules, output folder, file list.
# The script also writes the estimate's paths (estimate.txt). SYNTH_AIM is the
# share of the period that synthesis builds for.
SYNTH_THREADS ?= 2
SYNTH_AIM     ?= 0.9
synth_command = $(SYNTH) tools/synth.tcl -top $(1) -sdc $(2) $(addprefix -lib ,$(3)) \
  $(addprefix -keep ,$(4)) -threads $(SYNTH_THREADS) -aim $(SYNTH_AIM) \
  -out $(5) -list $(6) > $(5)/synth.log 2>&1 \
  || { tail -20 $(5)/synth.log; exit 1; }

# Cell counts of every unit and timing summary from the synthesis reports
synth_report_command = $(PYTHON) tools/synth_report.py --cells $(1)/cells.txt \
  --log $(1)/synth.log --estimate $(1)/estimate.txt --top $(TOP) $(2)

# ============================================================================
# Layout
# ============================================================================
# Synthesis of one layout block: top, SDC, Liberty files, barred cells,
# output folder, file list, extra files. --stages keeps the inner netlists
# that guide the equivalence checker.
synth_block_command = $(SYNTH) --top $(1) --sdc $(2) $(addprefix --lib ,$(3)) \
  $(foreach cell,$(4),--dont-use '$(cell)') --same-polarity --threads $(SYNTH_THREADS) \
  --stages $(5)/stages -o $(5)/$(1).v --stat $(5)/cells.txt -f $(6) $(7) \
  > $(5)/synth.log 2>&1 || { tail -20 $(5)/synth.log; exit 1; }

# The stock flow on the router: block, config, work folder, netlist, cores
ROUTER ?= $(shell command -v laypnr)
layout_command = cd $(3) && env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(2)) DESIGN_NAME=$(1) WORK_HOME=$(abspath $(3)) \
  SYNTH_NETLIST_FILES=$(abspath $(4)) OPENROAD_EXE=$(ROUTER) NUM_CORES=$(5) \
  > $(abspath $(3))/flow.log 2>&1 || { tail -20 $(abspath $(3))/flow.log; exit 1; }

# Summary of the flow's reports, one line per block
layout_report_command = $(PYTHON) tools/layout_report.py $(1)

# ============================================================================
# Equivalence
# ============================================================================
# Routed netlist against the RTL: block, Liberty files, block folder, file
# list, extra files, wall-clock budget in seconds
EQCHECK ?= eqcheck
eq_empty :=
eq_space := $(eq_empty) $(eq_empty)
eq_comma := ,
equivalence_command = $(SYNTH) ref --top $(1) $(addprefix --lib ,$(2)) \
  -o $(3)/eq/ref.v -f $(4) $(5) > $(3)/eq/ref.log 2>&1 \
  || { tail -20 $(3)/eq/ref.log; exit 1; } ; \
  cp $(3)/results/asap7/$(1)/base/6_final.v $(3)/eq/routed.v ; \
  { echo "input_paths:"; \
    echo "  - ['eq/ref.v', 'eq/ref.v.boxes']"; \
    echo "  - ['eq/routed.v', 'eq/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(1)'"; \
    echo "verilog_design2_top: '$(1)'"; \
    echo "liberty_files: [$(subst $(eq_space),$(eq_comma)$(eq_space),$(foreach lib,$(2),'$(abspath $(lib))'))]"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk_i']"; \
    echo "hints: ['synth/stages']"; \
    echo "report_json: 'eq/report.json'"; \
    echo "log_file: 'eq/eqcheck.log'"; \
    echo "budget_wall_s: $(6)"; } > $(3)/eq/job.yaml ; \
  cd $(3) && $(EQCHECK) --config eq/job.yaml > eq/run.log 2>&1 ; status=$$? ; \
  tail -3 eq/run.log ; exit $$status
