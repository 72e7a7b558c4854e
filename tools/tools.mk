# ============================================================================
# tools.mk : commands and options of the synthesis and simulation tools
# ============================================================================

# Second simulator
SIM2              ?= poppy
SIM2_FLAGS        ?= sim --timescale 1ns/1ps
SIM2_FAIL_PATTERNS = [ProcAssertFail]|ERROR:
# Random start state for a test line with +random_state=N
SIM2_RANDOM_FLAGS ?= --two-state=random:{seed} --two-state-module cm_top

# Test runner, which drives both simulators
TEST_RUNNER ?= tools/run_tests.py

# Elaboration check: latches, loops, undriven and multiply driven nets.
# Macro stubs are trusted files whose modules have only ports.
SYNTH ?= gatesyn
elab_command = $(SYNTH) lint --top $(1) --rules chip --no-latches \
  --ours $(2) --empty-blackboxes -f $(3)

# Synthesis: top, SDC, Liberty files, kept modules, output folder, file list
SYNTH_THREADS ?= 2
synth_command = $(SYNTH) --top $(1) --sdc $(2) $(addprefix --lib ,$(3)) \
  $(addprefix --keep ,$(4)) --same-polarity --threads $(SYNTH_THREADS) \
  -o $(5)/$(1).v --stat $(5)/cells.txt -f $(6) > $(5)/synth.log 2>&1 \
  || { tail -20 $(5)/synth.log; exit 1; }

# Cell count and timing summary from the synthesis reports
synth_report_command = $(PYTHON) tools/synth_report.py --cells $(1)/cells.txt \
  --log $(1)/synth.log $(2)
