# Comrie-PSD

Comrie-PSD is the digital core of a 16-channel neutron/gamma pulse-shape
discrimination readout ASIC for organic scintillators. Each channel takes
14-bit ADC samples at 266.67 MSPS. The block finds every pulse, measures eight
features of it, classifies it with a boosted-tree model of up to 64 complete
trees of depth 6, and drives one decision strobe per pulse exactly L cycles
after the pulse's trigger sample. Decision records are written to an event
ring in system memory over AXI4, the raw waveforms of selected classes to a
waveform ring, and records are binned into an on-chip score-versus-energy
histogram. An on-chip multiplicity shift-register analyzer counts the
coincidences among the strobes, a time-of-flight unit histograms the time
between the pulses of eight channel pairs, and a gain tracking loop holds
each channel's energy calibration on the Compton edge of its gamma spectrum
while the SiPM gain drifts. One 533.33 MHz clock serves the datapath, the
APB4 slave and the AXI4 master. The target process is ASAP7.

## Block diagram

```
 adc_valid_i / adc_data_i [16]                 sync_i
        |                                          |
     cm_adc   slot pairing, saturation,         cm_time   48-bit timestamp,
        |     overrun and underrun                 |      release counter,
        |     (channel 2p even cycles, 2p+1 odd)   |      8 CFD search lanes
        v                                          |
 +------------- 8 x cm_pair (pair datapath) -------|------+
 |  cm_front  trigger, baseline, dead period,      |      |
 |            re-arm timeout, pile-up, losses      |      |
 |  cm_wbuf   2 x 256x64 sample RAM, readback,    <-      |
 |            capture reads                               |
 |  cm_feat   eight features per pulse  <--> CFD lane     |
 +--------------------------------------------------------+
        |  feature records                  ^ capture reads
        v                                   |
     cm_arb   16 holding slots, round robin, T trees per pulse
        |  one tree per cycle               |
        v                                   |
     cm_tree  6 levels x 4 stages, node and leaf RAMs of two model banks,
        |     37-bit ratio compare, four class scores, margin, class map
        |  decision record                  |
        +--> cm_gain  window test, accumulator and step per channel,
        |             live gains --> energy multipliers of cm_feat
        +--> cm_rel  --> decision_{neutron,gamma,pileup,saturated}_o [16]
        |    fine fields   at trigger + L   |            |
        |    of the queued                  |         cm_msr  popcount, 2048 x 35 history
        |    decisions (128 x 10)           |                 RAM, four taps, R+A and A
        |                                   |                 gates, 2 x 64 bins, totals
        |                                   |         cm_tof  eight slots, start and stop
        |                                   |                 events, T from the CFD
        |                                   |                 times, 8 x 128 bins
        +--> cm_fab  --> event queue -------|--------> cm_dma --> AXI4
                     --> capture requests --+ reader,      event ring
                         staging buffer (128x64) ------>  waveform ring
                     --> hist queue  --> cm_hist (64 x 64 bins)
     cm_regs  APB4 registers, model and histogram windows, counters,
              interrupts, L_min and dead-time computation, bank swap
              at a timestamp and drain, analyzer, time-of-flight and gain
              tracking registers and windows
```

## Features

- Sixteen channels on eight shared pair datapaths, one sample per channel
  every second cycle, with saturation marking and counted overruns and
  underruns.
- Baseline tracker frozen from gate start to the end of each pulse's dead
  period, leading-edge trigger with hysteresis, pile-up detection from the
  lagged derivative and the one-sample step, and a fixed per-channel dead
  time. Every rising edge in the dead
  period other than the pulse's own is a counted dead-time loss. A re-arm
  timeout lets a channel recover from a step of its DC level.
- Eight features per pulse: short, long and two tail gate sums, peak,
  10-to-90% rise time, calibrated energy and flags, and a 4-bit
  constant-fraction time found by a four-step binary search.
- One tree engine for all channels: one tree per cycle, threshold and ratio
  nodes (f_i 2^k against f_j c, exact, no divider), up to 64 trees.
- Every decision strobe lands exactly trigger + L cycles after its trigger
  sample, with L from L_min to 4,095 and L_min computed by the block.
- Event ring over a 64-bit AXI4 write master with bursts split at 16 beats,
  4 KB and the ring end, host read pointer, watermark interrupt, counted
  drops, and stop and restart on error responses.
- Training capture: records of the selected classes capture 1 to 256 samples
  from their gate start into a waveform ring (AWID 1) with the event ring's
  rules. Captures are served in record order by one shared reader and a
  two-entry staging buffer, and every capture that is not written is
  counted.
- 64 x 64 histogram of 24-bit bins with read-modify-write forwarding.
- Two model banks, each with its trees, tree count, base score and
  per-channel thresholds. The standby bank is loaded and read back over APB
  while every channel triggers, and a swap armed at a 48-bit timestamp gives
  every pulse triggered from the swap edge on to the new bank, with the old
  bank draining for L cycles. Each record and waveform header carries its
  bank, and the histogram bins the records of one bank.
- Multi-class models. A bank can hold a softmax model of one to four model
  classes, with a base score per class and a class map that gives each model
  class the neutron, gamma or pile-up strobe. Class 0 wins when its margin
  over the best other class reaches the channel's threshold. Records and
  waveform headers carry the winning model class, and the record's score and
  the histogram's score axis carry the margin. A one-class bank decides as
  the released one-score model, with the same L_min.
- Multiplicity shift-register analyzer on the decision strobes. Every
  selected strobe of a selected channel is a trigger, and its R+A gate
  (predelay P, gate G) and A gate (long delay D) are counted from a history
  of 14,336 edges in one RAM, which takes sixteen events on every edge
  without a stall. Two 64-bin histograms of 48-bit saturating bins and four
  totals (triggers, both multiplicity sums, counted edges) add up over runs
  of a set count time or until a host stop, and are read over APB while it
  runs.
- Time of flight between channel pairs. Eight slots, each a start channel
  and a stop channel with class masks, pair every start event with the
  latest stop event and the reverse, in release order, and bin T = c_stop -
  c_start from the pulses' constant-fraction times in units of 1/8 cycle
  (234.375 ps), unmoved by a sync load. Each slot has 128 saturating 32-bit
  bins of width 2^W units (W of 0 to 7) from a signed start, read over APB
  while pairing runs, and takes a pair on every edge without a stall.
- SiPM gain tracking. The block's own gamma decisions in a low and a high
  energy window around a set point on the Compton edge move a signed
  accumulator per channel by weights a and -b, and each pass of a threshold K
  steps the channel's live gain by S, within a limit M of its configured
  gain, so the loop settles where the window rates are in the ratio a / b.
  The live gain replaces the configured gain in the energy feature of every
  later pulse, at an edge that the specification fixes, so every energy is
  exact. Tracking is enabled per channel, and live gains, accumulators and
  sticky limit flags are read over APB at any time.

Every feature of the requirements, the later features included, is built.

The ports, registers, record and entry formats and every timing rule are
given in the Comrie-PSD Interface Specification. The units are described in
the Comrie-PSD Design Description, the layouts in the Comrie-PSD Physical
Design, and the review findings with the tests that cover them in the
Comrie-PSD Design Review, all in doc/.

## Build and test

The test command is

```
make ci
```

which runs the checks below. Lint, elab and coverage start together, and
coverage runs the whole test list once. The proofs and the planted faults run
beside them at a lower priority, so they take the cores that the long
simulations leave idle. A failing lint or elab fails make ci once the other
branches have ended.

| Target | Contents |
|---|---|
| `lint` | Verilator -Wall and slang on the simulation and synthesis builds |
| `test` | every line of dv/tests.list, in Verilator and in the second simulator, with assertions on |
| `elab` | the synthesis tool's check for latches, loops, undriven and multiply driven nets |
| `coverage` | in make ci, every line of the test list (as `test`), with the Verilator models built for line and user coverage, then line and branch figures per RTL file and the test plan's cover points |
| `formal` | the four-channel proofs of the engine path, the fine-field proof of the release stage, the analyzer's window-count proofs at a reduced history and the gain loop proof of cm_gain (SymbiYosys), dv/formal |
| `mutants` | 78 planted faults, each on a copy of the tree, against their tests in the second simulator, dv/mutants |

`.ci/run` installs the Debian and Python packages these need when they are
missing, fails naming any tool that no package gives, and runs the same
command with one job per core (25.0 minutes on an 8-core machine in the
last run, see the measured results). `make
test` alone builds the Verilator models without coverage. `make
synth` synthesizes the full design and prints every unit's cells, the
area targets and the five worst paths. `make pnr`, `make pnr-report`,
`make equiv` and `make gate` lay out the blocks, check each routed netlist against its RTL and run the synthesized netlist, outside CI.
The PDK is read from the ASAP7 platform of OpenROAD-flow-scripts
(`FLOW_HOME`). Which tool runs each step, and their versions, are given in
the README of tools/.

## Repository

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, file lists cm_sim.f and cm_syn.f, RAM wrappers for simulation (rtl/sim) and ASAP7 (rtl/asap7) |
| dv/tb, dv/unit | top-level testbench of cm_top, with file lists for the simulation and the synthesis build, unit testbenches of the pair datapath, cm_tree, cm_rel, cm_msr, cm_tof, cm_gain, the FIFO and the ASAP7 RAM wrappers |
| dv/model, dv/gen | C reference model (DPI-C) and C pulse generator |
| dv/scripts | model training and quantization, random trees, exact-fraction ratio check, float agreement, coverage report |
| dv/checkers, dv/formal, dv/mutants | bound assertion checkers, four-channel proofs, planted faults |
| dv/gate | macro simulation models, for the ASAP7 RAM wrappers and the synthesized netlist, and tests of the synthesized netlist |
| dv/tests/cases | models written by the scripts of dv/scripts |
| doc/ | specification, design description, physical design and design review |
| sw/ | register header for software |
| syn/ | timing constraints and layout settings |
| tools/ | tool settings, test runner, synthesis and layout reports |

## Measured results

The figures below were measured on this tree. Each names the make target and,
for a test, the test of dv/tests.list that printed it. The test figures were
printed in the run of `.ci/run` below, where make ci runs every test of the
list inside coverage, and `make test` runs the same tests without coverage.

| Figure | Target | Measured | Where |
|---|---|---|---|
| Cells per channel, front end, buffer control and features (RAM macros excluded) | under 6,000 | 5,780 (11,560 per pair) with the front end's crossing rule of rising edges, 5,688 before it | `make synth` |
| Cells of cm_tree excluding macros, two model banks of up to four model classes | under 20,000 | 18,607 | `make synth` |
| Cells of cm_msr excluding its three macros | under 6,000 | 5,395 with the shared bin array | `make synth` (group msr) |
| Cells of cm_tof excluding its eight macros | under 9,000 | 8,681 (8,433 synthesized alone) | `make synth` (group tof) |
| Cells of cm_gain, no macro | under 4,500 | 3,730 (3,704 synthesized alone, 649 flops); cm_regs grows from 35,301 to 36,358 synthesized alone with the gain registers | `make synth` (group gain), `make synth TOP=cm_gain SYNTH_KEEP=cm_gain AREA_GROUPS=gain:cm_gain:1:4500` |
| Growth of cm_rel for the fine store, synthesized alone, store a fakeregfile_128x64 macro | about 2,600 with the released fields registered | 7,180 to 9,123 (+1,943), the store listed as one fakeregfile_128x64; 9,400 in the synthesis of the design | `make synth TOP=cm_rel SYNTH_KEEP=cm_rel` |
| Worst setup slack at 533.33 MHz, slow corner, before placement | at least 10% of the cycle (188 ps) | +198.4 ps in the synthesis of the design (estimate, with synthesis aimed at 90% of the period), in cm_feat of pair 6, against +197.0 ps before the crossing rule of cm_front. cm_front alone +197.6 ps (+191.1 ps before). cm_gain alone +189.8 ps (the window compare from the record into stage 1) and +214.0 ps on its accumulator path, cm_regs alone with the gain registers +189.0 ps (an address decode into a counter clear). Earlier runs on the tree before gain tracking gave +205.1 ps for the design, in cm_feat. cm_tof alone +194 ps (pair stage), cm_rel alone +194.1 ps, cm_regs alone +197 ps. The multi-class decision path of cm_tree is the worst path of cm_tree synthesized alone at +188.6 ps (measured before the time-of-flight work; that run counts 20,582 cells, 20,670 with the offset, against the design's 18,674) | `make synth`, `make synth TOP=cm_tof SYNTH_KEEP=cm_tof AREA_GROUPS=tof:cm_tof:1:9000`, `make synth TOP=cm_front SYNTH_KEEP=cm_front AREA_GROUPS=front:cm_front:1:6000` |
| Layout of every block at 533.33 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | all thirteen blocks pass, every one laid out on this tree with a minimum delay of 0 ps beside the maximum of 375 ps on every port, so that hold is checked and repaired on every port path (Comrie-PSD Physical Design, sections 2 and 4). Worst setup +32.9 ps (cm_dma, WC), worst hold +12.7 ps (cm_tof, BC), worst hold on a port path +22.2 ps (cm_gain); cm_pair (17,487 cells, with the crossing rule of cm_front) +170.8 ps and +19.4 ps. Hold repair added about 50,000 buffers over the thirteen blocks (2,854 in cm_pair), 18,652 of them in cm_arb, which is laid out at 25% utilization, and cm_arb and cm_adc repair hold a second time after the clock tree | `make pnr`, `make pnr-report` |
| Routed netlists against their RTL | equivalent | thirteen of thirteen equivalent, every block on its layout of this tree | `make equiv` |
| Synthesized cm_top netlist | passes a top-level test, leaves reset from X with every control output known | gate_one_pair_one_tree, gate_capture_windows (80 of 80 entries), gate_reset_x, gate_tof_edges (all 1,024 bins of the eight slots equal to the model after each of its 8 phases), gate_tof_registers (every TOF_STATUS state seen), gate_tof_reset, gate_tof_sustained (200 us, bins counted well past 1), gate_gain_edges (every energy recomputed from its record and a replay of the loop), gate_gain_registers, gate_gain_reset, gate_pileup_on_fall (6 triggers and 6 counted losses) and gate_one_edge_per_rise (6 triggers, no loss) pass on this tree from unknown register values, 12 of 12, 8.8 minutes with synthesis | `make gate` |
| ASAP7 RAM wrappers against a reference memory: every shape of cm_top, a shape for every macro the single-port wrapper can choose, 2 to 16 banks, 2 and 3 columns with padding, partly used banks, flop builds with and without FORCE_MACRO | every read equal to the reference, the old word on a write cycle and on a read of the address written in the same edge, the macro and tiling of every instance as the Design Description, section 6, gives | 0 differences in both simulators: 36 single-port instances with 470,572 writes and 1,113,465 compared reads, and 14 register-file instances with 58,027 writes and 59,893 compared reads in Verilator (58,299 and 60,060 in the second simulator); every macro choice as expected; both wrappers at 100% of lines and branches | `make test`, ram_1rw, ram_1r1w |
| cm_top built from the synthesis file list, on the ASAP7 RAM wrappers and the macro models of dv/gate | every check of each test, as in the simulation build | 6 of 6 pass in the second simulator (back_to_back at T = 64, bank_swap_full, histogram, capture_windows, tof_edges and msr_edges: 1,537 strobes, 1,247 records and 30,888 register reads checked). A port monitor bound to both wrappers, run once outside the test list, saw every bank and column of every RAM of cm_top written and read back across the six. With the tile-enable fault of M73 planted in a copy, all six failed, and they still failed on port checks with the bound checkers left out | `make test`, asap7_* |
| Strobes at exactly trigger + L | every strobe | every strobe of every test | `make test`, strobe monitor of every top-level test |
| Late rule of the release stage alone (cm_rel with cm_regs beside it): leads of 2, 3, 4, 4,094, 4,095 and 4,096 edges with the queue empty, holding seven and holding eight entries, sixteen channels at one edge, around the wrap of the release counter, at L of 49, 1,024 and 4,095 | every lead of 3 to 4,095 strobed at t_r for one edge on its class with its fine field, every other lead dropped, counted in LATE_COUNT and raising its cause, with nothing else changed | 10 of 10 pass (five tests in both simulators), 41,956 decisions in Verilator, 3,325 strobed and 38,631 late, LATE_COUNT equal to the late count at every read; leads 3 and 4 behind a queued decision and in-range leads onto a full queue are not driven, because the specification rules them out | `make test`, rel_unit_* |
| Engine wait, sixteen channels held together at L = L_min, T = 32 | at most W = 15 T + 31 = 511 | 480 | `make test`, all_channels_lmin |
| Engine wait at T = 1, 3, 64 | 16, 47, 1,023 | 15, 45, 960 | `make test`, all_channels_lmin_T1, _T3, _T64 |
| L_min at T = 32, LONG = 64, PRE = 8 | | 789, and 788 refused | `make test`, all_channels_lmin |
| Engine utilization at 16 x 1 Mcps Poisson, T = 32 | printed | 48.48% (300 us), and 48.72%, 48.81%, 48.61% and 48.44% in the four classification shards (1.6 ms each) | `make test`, sustained_rate, classification_0 to _3 |
| Pulses lost by the engine at that rate | none | none: every trigger gave one record (2,442, and 51,961 in the four classification shards), and 2,279 and 48,905 dead-time losses were counted, against 2,279 and 48,887 before the crossing rule | `make test`, sustained_rate, classification_0 to _3 |
| Generated pulses against triggers and counted losses, 16 x 1 Mcps, T = 32 | every pulse a trigger or a counted loss | every pulse placed: 1,616 = 829 triggers + 769 counted losses + 18 pulses whose rise runs together with the one before, none without an edge of its own (known issue), the same as under the rising-edge rule before the crossing rule; the second simulator's seed 1,679 = 844 + 821 + 12 + 2 whose rise against the fall of a larger pulse never lifts the step to PU_THR, against 820 losses and 3 such pulses before | `make test`, loss_accounting |
| Channel settings written while idle as pulses arrive: DERIV_LAG 1 to 8 completing at every edge from the first rising sample's port edge p to p + 13 and at s + 3 of its slot edge s; every front-end setting of six channels at random legal values between six runs, DERIV_LAG changes at every completion edge from p - 2 to p + 15 | nothing counted, raised, strobed or written to the ring while idle, each sample of the order-free edges (Interface Specification, section 16) with the old or the new LAG, every run after the writes equal to the model | in both simulators: 15 directed writes with CH_TRIGGERS, CH_LOSSES and RING_WPTR unchanged and no strobe, then 4 records of 4 matched at LAG 8; 252 random writes (102 DERIV_LAG changes, 5 or 6 at each offset, 18 POLARITY changes) with nothing moved while idle and 427 records of 427 matched; at unit level the rising edges of both channels at each of the 14 offsets are among those the rule allows, at s + 3 the edges at samples 0 and 2 (3,135 on LAG 1), and the bound front-end checker passes every sample | `make test`, idle_lag_write, idle_settings_random, pair_idle_lag |
| Decisions agreeing with the float64 NumPy evaluation of the unquantized trees | at least 99.8% of 50,000 | 100.000% of 51,961, no miss, from four shards of at least 12,500 records on seeds 22 to 25 (13,010, 13,034, 12,980 and 12,937) | `make test`, classification_0 to _3 and float_classification |
| Ratio-node results against exact fractions | every result | 0 mismatches | `make test`, the ratios_* checks |
| Event and waveform rings against the reference model, 16 x 1 Mcps, random AXI backpressure | byte for byte, every gap a counted drop | 1,475 captures and 2,478 records matched, no drop | `make test`, training_capture_verilator |
| Fate of every capture request against the reference model (written, queue full, dropped at the head, ring space, ring stopped, ring disabled) and the ring space rule from both sides | every written entry allowed to be written, every missing one an allowed drop, FAB_DROP_WAVE and RING_DROPS within the sums of the allowed drops, no unread word overwritten and no space drop while the ring held room for the entry | all 15 capture and ring tests pass in both simulators; drops judged to one reason in Verilator: 8 queue full, 16 at the head, 54 ring space, 7 ring stopped, 7 ring disabled | `make test`, capture_*, wave_ring_*, training_capture |
| Captures served in a sixteen-channel coincidence at T = 64, LONG = 255, PRE = 16, N = 256, AXI port ready | at least 11 of 16 (Interface Specification, section 11.3) | 14 in each of 3 rounds, 2 dropped and counted | `make test`, capture_capacity |
| Capture wait with the AXI port always ready, record to the start of its read | W_cap = 1,412 (Interface Specification, section 11.3) | at most 1,119 from record to the first beat of its entry, which follows the start of the read | `make test`, capture_drain_budget |
| Histogram read over APB against the model, back-to-back hits on one bin | equal | equal | `make test`, histogram, histogram_edges, hist_clear_race |
| Bank of each pulse, triggers at TS(n_t) = S - 1, S and S + 1 on both channels of one pair and on two other pairs, L = L_min (449) and 4,095 | old bank before the swap edge, new bank from it | 48 of 48 boundary triggers and every other record by the rule, 0 against it, scores and records equal to the model's | `make test`, bank_swap_boundary |
| Two swaps under 16 x 1 Mcps Poisson, trained model at T = 32 in bank 0, random-tree banks of 24 and 12 trees, each loaded and read back while running | every record, strobe and histogram bin equal to the model's, no pulse lost by the engine | 2,507 records matched (1,277 of bank 0, 1,230 of bank 1), 2,507 triggers and 2,342 counted dead-time losses, 0 bins different; engine utilization 39.08% | `make test`, bank_swap_sustained |
| Histogram across a swap, filter on the new bank | the model's histogram of new-bank records only | 106 hits for 106 new-bank records, 0 bins different, no drop | `make test`, bank_swap_histogram |
| Bank access rules, swap-time window, disarm at the swap edge and drain length | every refusal of the Interface Specification, section 17.6, with the state unchanged; outcomes of section 17.5 | every refusal seen with its CFG_ERROR rule; a disarm completing at e_s - 3 and e_s - 2 cancels, at e_s - 1, e_s and e_s + 1 swaps; the drain lasts exactly L edges | `make test`, bank_access_rules, register_access |
| Tree engine with both banks, unequal T_b, pulses on random banks back to back, and a standby bank rewritten under traffic | every decision equal to the model's | equal (6,009 decisions in tree_bank_random, 20,000 in tree_bank_standby) | `make test`, tree_bank_random, tree_bank_standby |
| Multi-class sustained run, 16 x 1 Mcps Poisson, trained three-class model at T_b = 30 in bank 0, random four-class model at T_b = 22 loaded into bank 1 and read back while running, swapped in and back | every record, strobe and histogram bin equal to the model's, no pulse lost by the engine | 2,240 records matched (1,283 of bank 0, 957 of bank 1), 2,240 triggers and 2,010 counted dead-time losses, 0 bins different, every model class winning; engine utilization 41.83%, WAIT_MAX 146 against W = 479 | `make test`, multiclass_sustained |
| Winning model class of the trained three-class model against a float64 evaluation of the unquantized trees, 50,000 generator pulses through cm_tree (unit level, to keep CI short) | at least 99.8% | 99.988%, 6 misses, each printed with its margin distance and nearest node threshold; every decision equal to the C model's | `make test`, tree_multiclass_float and float_tree_multiclass |
| Tree engine with n_b of 1 to 4 on both banks, unequal T_b, T_b below n_b, T_b = 1 back to back, every class map, forced ties, m at the threshold and one below, every leaf and base score at +2^15 - 1 or -2^15 at T = 64 | every decision, model class and margin equal to the model's | equal (14,760 decisions in tree_multiclass_random, 3,456 in tree_multiclass_ties, 3,840 in tree_multiclass_extreme, the margin limits of each n_b reached) | `make test`, tree_multiclass_random, _ties, _extreme |
| Class registers, refusals and reads while running | every refusal of the Interface Specification, section 17.6, with CFG_ERROR and the state unchanged; reset values; reads of a standby bank's class registers while running | 36 writes accepted and 56 refused as specified, every register read back as the model | `make test`, multiclass_registers |
| Disarm at the swap edge with pulses running, banks of different n_b | outcomes of the Interface Specification, section 17.5 | a disarm completing at e_s - 3 and e_s - 2 cancels, at e_s - 1, e_s and e_s + 1 swaps, every record of the bank and model class the rule gives | `make test`, multiclass_disarm_race |
| Model page, ARM = 1 and SWAP_LO writes whose transfers meet a change of state, set up at each edge from -5 to +1 around e_s + 3 and the end of a drain, and at 19 offsets around the edge at which IDLE sets | the outcome of the Interface Specification, section 17.6, for a transfer wholly on one side, either outcome for one that meets the change, with the model following the block | every write wholly on one side had its side's outcome and CFG_ERROR; of the writes meeting a change, accepted and refused: ARM at the swap edge 1 and 2, SWAP_LO 2 and 1, the new bank's page 0 and 3, the old bank's page at the end of the drain 4 and 2, ARM there 2 and 1, the active bank's page at the IDLE edge 6 and 4, ARM in a drain ended by IDLE 5 and 5; every read-back equal to the model's | `make test`, multiclass_disarm_race |
| Histogram bin across saturation, preset to 2^24 - 4 in the RAM model and the reference model | reads 2^24 - 1 and stays there, every other bin equal to the model's, zero after a clear | 12 hits on the bin after the preset, 9 of them on a full bin and 3 pairs back to back, read 2^24 - 1 after each burst, the window equal to the model's, and every bin 0 after the clear | `make test`, hist_saturation |
| Analyzer results against the reference model at 16 x 1 Mcps Poisson with correlated bursts, trained model at T = 32, P = 0, G = 32, D = 2,048, neutron strobes | every bin and total equal to the model's after each run | two correlated runs of 320,000 edges and a Poisson-only run of 320,000, all 133 results of each equal to the model's and to the testbench's own count from the strobes; 16,900 records matched; engine utilization 55.08% | `make test`, msr_sustained |
| Reals per trigger (RA_SUM - A_SUM) / S, correlated against Poisson only, same settings | at least five standard deviations above | correlated S 5,636, RA_SUM 2,428, A_SUM 1,533, 0.1588 per trigger; Poisson only S 1,984, RA_SUM 330, A_SUM 417, -0.0439; excess 0.2027, 11.4 sigma, each sigma sqrt(RA_SUM + A_SUM) / S | `make test`, msr_sustained (Verilator) |
| Analyzer gates and runs at their edges: P = 0 with same-edge events, G = 1, D = P + G, the largest D + G, sixteen channels on one edge, the 63-or-more bins, the count time's last edge, host stops, two runs and a clear, a bank swap in mid-run | every result equal to the model's | 0 results different in every run, 1,062 strobes checked | `make test`, msr_edges |
| Analyzer registers | every refusal of the Interface Specification, section 18.5, with PSLVERR, CFG_ERROR and the state read back unchanged; reset values; writes whose transfers meet the end of a sweep or a drain, followed by the model either way; reads while running within the bounds of section 18.4 | every refusal seen while CLEARING, FILLING, COUNTING and DRAINING, 30 writes meeting the end of BUSY (10 accepted, 20 refused), the snapshot of a high word, MSR_DONE in IRQ_STATUS at u + 49 and on irq_o | `make test`, msr_registers |
| Analyzer bins and totals across saturation, preset near 2^48 in the RAM models, the totals' register and the reference model | 2^48 - 1 held, SATURATED set, zero after a clear | the preset bins and all four totals read 2^48 - 1 after hits across full, SATURATED set, every result 0 after the clear and equal to the model's after a new run | `make test`, msr_saturation |
| Analyzer after a reset under traffic, from a random start state | every result equal to the model's, START refused in the reset sweep | equal, and in the reset sweep MSR_STATUS 0x3, START and an MSR_GATE write refused with CFG_ERROR, a bin and a total read 0 | `make test`, msr_reset |
| cm_msr unit against the model: every density up to 16 events on every edge, P, G and D over their ranges and at their limits, one bin and alternating bins, the first edges of a run at each tap's smallest lag, commands at each cycle after a sweep and a drain, stops, accumulation, saturation, resets in every state | every status edge and every result equal to the model's | 18 of 18 pass (nine tests in both simulators) | `make test`, msr_unit_* |
| Correlated-source mode of the pulse generator | burst statistics within 4 standard errors, bursts on distinct channels, Poisson streams unchanged with the mode off | pass (about 60,000 bursts a run, mean detected multiplicity 1.128 against 1.127 at efficiency 0.3) | `make test`, pulsegen_check |
| Time-of-flight bins at 16 x 1 Mcps, trained model at T = 32, flight pairs on slots 0 to 3 (gamma then neutron at 24 and -6 cycles, neutron then neutron at 11 and 60 cycles), Poisson only on slots 4 to 7 | every bin equal to the model's and to the testbench's own pairing of the event ring's records; each peak's centroid within 0.5 cycle of the flight time, with the one edge between channels of opposite sampling phase added | 600 us: all 1,024 bins of the eight slots equal to both, 4,881 ring records and no ring drop; centroids +0.15, +0.02, +0.12 and +0.01 cycle from the flight times, widths 4.2, 4.8, 3.7 and 4.7 units rms; engine utilization 48.5% | `make test`, tof_sustained (Verilator; the second simulator runs 200 us, centroids within 0.19 cycle) |
| Time-of-flight edges: same-edge pairs, every window end and bin edge at w = 0 and 7, T0 of both signs, the exactly-once bound (E = 777 units, pairs at T = +-776), class masks, a disabled slot, ENABLE's edges, pairing across two runs with L changed, a sync load and a bank swap in mid-run | every bin equal to the model's | equal in both simulators, and the pair across the two runs (972 edges apart) not counted | `make test`, tof_edges |
| Fine fields taken with the strobes, T = 1, L = 159, all sixteen channels releasing on the same edges | every field equal to the model's | 1,152 fields compared, 490 of them back to back on one channel with a different field, 72 edges with sixteen strobes, and the bins equal to the model's | `make test`, tof_release_burst |
| Time-of-flight registers | every refusal of the Interface Specification, section 19.5, with PSLVERR, CFG_ERROR and the state read back unchanged, at each edge of the drain and the sweep; reset values; reads while pairing within the bounds of section 19.4 | 222 writes refused and 449 accepted as the model says, 14 meeting a change of state and either way as allowed, 290 bin reads while pairing, every state seen in TOF_STATUS | `make test`, tof_registers |
| Time-of-flight bins across saturation, preset near 2^32 in the RAM model and the reference model | 2^32 - 1 held, SATURATED set within 8 edges, zero after a clear | bins read 0xFFFFFFFF, SATURATED clear at exactly 2^32 - 1 and set 8 edges after the passing pair, TOF_STATUS read within the lag judged with it, every bin 0 after the clear | `make test`, tof_saturation |
| Time of flight after a reset under traffic, from a random start state | every bin equal to the model's, ENABLE refused in the reset sweep | equal in both simulators | `make test`, tof_reset |
| cm_tof unit against the model: every density up to sixteen channels on one edge, windows at both reach limits and every width, pairs at the exactly-once bound just inside and one unit beyond, events at and around the drop age (2,110 to 2,114 edges), at 4,096 and past 8,192 edges, commands and writes at each edge of the drain and the sweeps, run starts, saturation, resets in every state, reads while pairs update the same bins | every status edge and every bin equal to the model's | 20 of 20 pass (ten tests in both simulators); reads answered within 6 edges at the block's highest strobe rate | `make test`, tof_unit_* |
| Time of flight with random slots and traffic: slots rewritten between eight pairing periods (channels, class masks, T0 over the reach, w of 0 to 7, enables), flight pairs on a random pairing of the channels at random flight times beside Poisson pulses, ENABLE on and off under traffic, clears, run restarts with a new L and sync loads | every bin equal to the model's and to the testbench's own pairing after each period, every fine field equal to 16 o + q of its ring record, the mean of T less the generator's flight time within 4 units for each phase relation of the two channels | seed 87: 0 bins different in 8 periods, 1,310 of 1,310 fine fields equal to their records, 356 flight pairs at +0.29, +0.19 and +0.32 units, none beyond 32 units | `make test`, tof_random (Verilator; the second simulator runs three periods of 12,000 edges, 86 pairs at +0.19, -0.68 and +0.52 units) |
| Flight-time mode of the pulse generator | pair count, mean flight time and spread within stated standard errors, the kinds as set, Poisson streams unchanged with the mode off | pass | `make test`, pulsegen_check |
| Gain tracking at 16 x 1 Mcps, Compton gammas of a 661.7 keV line (FWHM 12% at 477 keV), trained model at T = 32: three tracked channels starting 6% below the wanted gain, three 6% above, three whose generator gain ramps up 8% and three down 8% over the run, four untracked | every record, strobe, histogram bin and live gain read equal to the model's, untracked channels exactly at G_0, each tracked channel's final G within 3% of the gain G* that puts the generator's lock point at E_c | 12 ms in the second simulator: 97,328 records and 121,218 register reads equal to the model's, 164 reads of untracked channels at G_0, every tracked channel within 3% of G* (from -1.94% to +1.44%, G* 4,105.4, 3,801.3 and 4,462.4 for the three gain factors at the end), each channel's gain track printed; engine utilization 48.65% | `make test`, gain_tracking (second simulator; Verilator runs 2.5 ms, 20,267 records equal to the model's, too short to settle within 3%, so it prints the gains without that check) |
| Settled ratio of high- to low-window gammas, stationary spectrum, a = 2, b = 3, K = 3 | a / b = 0.6667 within three standard errors | 1,017 high and 1,567 low, 0.6490, -0.68 standard errors (0.0261); untracked channels 0.1581, -28.7 standard errors; the window gammas balance the steps on every tracked channel | `make test`, gain_settling (second simulator; Verilator 349 and 529, 0.6597, -0.15 standard errors) |
| Gain loop at its edges: loads at t_d + 3, t_d + 4 and t_d + 5 of a step, A at +K and -K with K = max(a, b), steps cut short and stopped at both bounds, a lowered M with G outside the range, G_0 = 0 with M = 0, every window end and both energy range ends, uncounted classes and a class map that sends a model class to gamma, a frozen channel, CH_ENERGY reloads, each loop setting written against a full accumulator, one channel across a swap from 64 trees to one | every G, A and energy equal to the model's and to the testbench's own replay of the loop | equal in both simulators: 938 energies recomputed from their records' long sums, 894 decisions counted, A at +K 37 times and at -K 5 times, 3 steps cut short and 16 stopped; the load at t_d + 3 takes the old gain and those at t_d + 4 and t_d + 5 the new one; the swap case gives decisions two edges apart (known issue) | `make test`, gain_edges, gain_swap_adjacent |
| Gain registers | every refusal of the Interface Specification, section 20.5, with PSLVERR, CFG_ERROR and the state read back unchanged; reset values; reads of GAIN_LIVE and GAIN_LIMIT one edge either side of the read edges of section 20.2; GAIN_LIMIT cleared around the edge a bit sets; the cause and irq_o | all seen in both simulators, 24 timed reads and clears, 602 register reads judged by the model | `make test`, gain_registers |
| Gain loop after a reset under traffic with tracking on, from a random start state in the second simulator | every G at 256 and every A at 0, the loop equal to the model's afterwards | equal in both simulators, 2 up and 3 down steps after the reset | `make test`, gain_reset |
| cm_gain unit against the model: random decision streams at up to one per edge in any channel order, one channel on adjacent edges, energies at and around every window end and the range ends, random settings over their ranges and limits, commands and resets with decisions in flight | every A, G, limit pulse and busy equal to the model's at every edge | 12 of 12 pass (six tests in both simulators), 665,934 decisions in Verilator alone, among them 8,510 back-to-back steps of one channel | `make test`, gain_unit_* |
| Compton mode and gain factor of the pulse generator | Klein-Nishina spectrum, smearing, scale, gain ramps and steps and the lock gain within stated standard errors, streams unchanged with the modes off | pass (about 400,000 draws a line, worst bin 2.3 standard errors, edge at 477.334 keV; the lock gain against brute-force counts of generated pulses, N_high / N_low 0.699 +- 0.036 against 0.7) | `make test`, pulsegen_check |
| Register header against the specification and the block | every macro equal to the Interface Specification and to the block | 439 macros, 532 comparisons and 10,670 port checks, 0 faults; 435 macros used at the ports, 4 compared only, each with its reason; every writable gain field written through the header's masks in range, and the limit flags of a tracked run checked through the header; the header builds with every warning an error as C99 and C11 | `make test`, register_header (second simulator only), register_header_build |
| Tests | all pass | 329 in the list: 328 passed and gain_swap_adjacent failed as a listed known issue in the run of `.ci/run` below; model_selftest checks the model with 2,506 checks | `make ci` (inside coverage) |
| RTL line and branch coverage | 90% each | 99.5% of lines and 99.4% of branches, every file at least 94.2% and 94.1% (cm_hist); cm_front 100% and 100% with the crossing rule of rising edges; the two ASAP7 RAM wrappers 100% and 100% in their unit tests, with the functions that choose the macro excluded because they run only at elaboration | `make ci` (coverage) |
| Test plan cover points | every point | 308 of 310 hit, among them a dead-time loss at a step crossing that is no derivative crossing (274 hits), one of those on the fall of another pulse (205 hits), a step crossing and a derivative crossing that complete the edge before them (73 and 207 hits), an outcome set by leaving a repeated sample out (2 hits, rise_repeat) and a pile-up decision whose gate holds two edges closer than LAG (12 hits), P = 0 with same-edge events, the 63-or-more bin of each histogram, a saturated bin and a saturated total, each refusal of START, CLEAR and a configuration write while CLEARING, FILLING, COUNTING and DRAINING, the count time's end, a host stop, each of the four taps starting in each of the seven frame slots, and the 28 of the time of flight: a same-edge pair, each window end inside and out, windows ending at the exactly-once bound and a pair skipped beyond it, a pair counted past the 2,048-edge reach, partners at the drop age and old enough to alias in 16 bits, sixteen refills pending, the saturation flag, ENABLE's edges on and off, and each refusal of CLEAR, ENABLE, TOF_SLOT and TOF_WINDOW while CLEARING, PAIRING and DRAINING, and the 51 of gain tracking hit: each window, every window end and the first energy outside it, a gamma of an untracked channel and a decision of another class in a window, A + addend at +K and -K (also with K = max(a, b)), each bound cutting and stopping a step both ways, G outside a lowered range stepped toward and away from it, each refusal of the gain registers, a CH_ENERGY reload with G moved and with A not 0, the clear of every A by each loop setting, an enable with A not 0, a GAIN_LIMIT clear and the cause; a late decision and its cause hit by the release stage testbench (rel_unit_*), whose points of the same name the report counts with the top level's; 2 waived because the design prevents them (one channel's decisions on adjacent edges, counted or not) | `make ci` (coverage) |
| Analyzer window counts, four channels, a history of 8 words | each window count equals the events of its gate | proved unbounded (k-induction) at four fixed settings, P, G, D of 0, 1, 1 and 2, 3, 7 and 0, 1, 39 and 4, 12, 28, the last two at the largest D + G of the reduced history, in 40 to 723 s beside coverage in the last run of make ci (msr_p0, msr_mid, msr_far, msr_wide); with the three free the task msr did not close in its budget of 1,500 s and is reported as KNOWN (known issue) | `make formal` |
| Four-channel proofs | wait bound with the two banks' T_b free and unequal, nothing lost or duplicated across swaps | the 8 engine tasks pass, the longest (release_t3) in 1,042 s in the last run of make ci (1,703 s in the run before), run beside coverage at a lower priority with a budget of 2,400 s a task (1,500 s for the known task msr): the wait bound at T_max with both T_b free (up to 3), slot ownership and the bank of every held pulse proved unbounded (tasks arb and swap); loss, duplication and release queues bounded at depths 39, 43 and 48 (T_max = 1, 2, 3, T_b of the banks 1 and 1, 2 and 1, 3 and 1, swaps free); every reachable cover reached, 3 proved unreachable | `make formal` |
| Fine fields of the release stage, four channels, queues of four | every field presented with a strobe the one pushed with its decision, none lost or duplicated, no strobe without a queued decision | proved unbounded by k-induction (task rel_fine, leads of at most 20 edges, releases of a channel at least 5 apart, counter wrap included), 26 s alone; the covers reached, 13 of 13 in rel_fine_cover and the third and fourth places of a queue and the wrap in rel_fine_deep; 155 s, 382 s and 409 s beside coverage in the last run of make ci; five faults planted in copies of cm_rel each fail the proof; the same property as concurrent SVA in formal_rel and in every top-level test | `make formal` |
| Gain loop of cm_gain, four channels, any decision stream of at most one decision per edge, settings in range and constant in flight, commands only while idle | every A, G and limit pulse equal to a one-decision-at-a-time reference | proved unbounded by k-induction of length 6 (task gain, 34 s alone and 223 s beside coverage in the last run of make ci), 11 of 11 covers reached (gain_cover); the same reference as concurrent SVA in cm_gain_ref_checker, bound in every top-level test and the unit bench, and the harness run at random in both simulators (formal_gain); every planted fault tried in copies of cm_gain failed the proof or was shown equivalent | `make formal` |
| Planted faults | 30, every one killed or shown equivalent, at most two waived, at least four more from each later feature | 78 in the table, every one run against its second-simulator test (314 s beside coverage in make ci): 75 killed, M20 and M54 shown equivalent and M16 waived; M73 on the tile enable of the ASAP7 single-port RAM wrapper, killed by asap7_capture_windows, M74 to M77 drawn from the two ASAP7 RAM wrappers (two control, two data) and M78 on the read select of the banked single-port wrapper, all five killed by the unit tests ram_1rw and ram_1r1w; M63 to M66 on the step edge and the re-arm timer of cm_front (two control, two data) and M67 to M72 on the crossing, hold and completion logic of its rising edges (three control, three data), all ten killed; M58 to M61 from cm_gain and cm_regs_gain (two control, two data), all four killed; M62, placed on the late compare of cm_rel, killed by rel_unit_empty | `make ci` (mutants) |
| CI run on an 8-core machine | passes, in about half an hour | `.ci/run` on a fresh clone with an empty HOME and FLOW_HOME unset, of this tree before the commit of these figures, passed in 1,501 s (25.0 minutes) on 8 cores: lint and elab beside coverage with all 329 tests (gain_settling and gain_tracking the longest runs, 343 and 346 s, with the four classification shards of 210 to 226 s beside them), the proofs (18 tasks, 17 passed and msr KNOWN at its time-out, release_t3 the longest at 1,042 s, gain proved in 223 s) and the 78 planted faults (314 s) beside it at a lower priority, each branch with a job server of its own. The run before, with twelve tests and six planted faults fewer, took 2,092 s (34.9 minutes) | `.ci/run` |

## Known issues

Each line gives the issue and its reason. None of them is a known data
corruption or hang.

- The loss, duplication and release-queue properties of the four-channel
  proof are bounded, not unbounded. Induction with some 600 strengthening
  invariants did not finish. The depths exceed the longest hold-to-release
  lifetime of each configuration and include a wrap of the release counter,
  as dv/formal/README.rst argues. These bounded runs fix the two banks' tree
  counts per task (1 and 1, 2 and 1, 3 and 1) with swaps free, because with
  both counts free they did not finish in ten minutes. The wait bound and the
  bank choice are proved with both counts free.
- No proof covers a reload of a standby bank's tree count while pulses of
  the other bank run. The arbiter takes a pulse's tree count at its grant,
  and cm_regs refuses a change to a bank in use, which the register checker
  asserts in simulation.
- cm_tree has no interlock of its own against a model window access to a
  bank that the engine reads. The access rules of cm_regs prevent it, and
  the tree checker asserts it in simulation.
- The disarm at the swap edge is tested with the block idle
  (bank_access_rules) and with pulses running between banks of different
  class counts (multiclass_disarm_race). An ARM write refused while idle
  with the other bank DRAINING is not tested, because an idle drain lasts
  one edge.
- bank_swap_sustained runs in Verilator only, because of its length, and
  multiclass_sustained runs 120 us in Verilator and 10 us in the second
  simulator.
- cm_tree reads the class count, class map and base scores of a bank from
  the configuration while its pulses run, as it reads the thresholds. The
  page rules of cm_regs keep them constant while a bank is in use, and the
  register checker asserts it in simulation. No proof covers it.
- The multi-class decision path of cm_tree meets the 10% timing margin by
  0.6 ps when cm_tree is synthesized alone (+188.6 ps against 188 ps before
  placement). In the synthesis of the whole design it is not among the worst
  paths, and the layout of cm_tree has +248.3 ps at WC.
- The float agreement of the trained three-class model is checked at the
  tree engine (unit level), on the features of 50,000 generator pulses, to
  keep CI short. At the top level the same model runs in
  multiclass_sustained, whose records are checked against the C model, not
  against the float evaluation.
- The wait bound W = 15 T + max(T - 1, 1) is not reached for T of 3 and more
  (proved at four channels), so L_min can be up to T - 2 cycles larger than
  needed.
- A pulse whose rise runs together with the rise of the pulse before, with
  no one-sample step below PU_THR between them, counts as one pulse with it,
  and a pulse whose rise, against the steep fall of a larger one, never lifts
  the step to PU_THR has no rising edge of its own (Interface Specification,
  section 5.5). Neither is a decision or a counted loss: 18 and 0 of 1,616
  pulses in loss_accounting in Verilator, 12 and 2 of 1,679 in the second
  simulator.
- In Verilator every test of the pair datapath testbench (tb_cm_pair) fails
  at time zero with some seeds, before any stimulus, on the quiet-in-reset
  assertion of the sample-stream checker. Of the seeds run, 17, 204 and 205
  do so. pair_repeat_rise runs with seed 21 for that reason. The bench is not
  changed.
- At the longest settings (T = 64, LONG = 255, PRE = 16, N = 256) only 11 of
  the 16 captures of a sixteen-channel coincidence are guaranteed. The rest
  are dropped and counted in FAB_DROP_WAVE, because the pair buffer holds
  1,024 samples.
- The quantization of the trained model moved no decision of the 51,961
  events of the four classification shards, so the float agreement shows no
  margin yet. A more coarsely quantized copy was seen to fail the check.
- A capture request behind an entry that the waveform ring dropped, or behind
  the entries of a stopped or disabled ring, can be either a fabric drop or a
  ring drop, because the Interface Specification does not bound how long a
  dropped entry stays in the staging buffer. Such requests are judged against
  both reasons and the drop counters within that band (20 of 74 drops in
  wave_ring_full, 7 of 10 in each stopped run of wave_ring_error, 8 and 5 of
  10 in wave_ring_disable). The space check takes a RING_RPTR write to act
  within 16 edges and a head drop to follow sample g + 982 within 4 edges,
  margins that the specification does not state.
- Paths between blocks are not timed across the block boundary in any
  layout. Each block is laid out with 375 ps of input and output delay at
  its ports, so the two halves of a path between two blocks are each
  checked against 1,500 ps and can together exceed the cycle. The whole path
  is timed only in the estimate of the synthesis of the full design (make
  synth), before placement. The hold check at a port takes the driving
  register to change at the clock edge at the port, and the skew between
  the clock ports of two blocks is not modelled. cm_top is not laid out
  whole, and gate-level tests run without timing annotation.
- The per-channel cell count varies by up to about 140 cells between
  synthesis runs of nearly the same RTL, against the margin of 220 cells
  that the measured 5,780 leaves to the target.
- The bin-coordinate clamps of cm_hist and cm_feat's early returns are
  counted as unhit lines by Verilator's coverage although the tests exercise
  them.
- The analyzer's window counts are proved unbounded at four fixed settings
  of P, G and D only (NUM_CHAN = 4, a history of 8 words). With the three
  free, the proof did not close in two attempts (pdr timed out at 900 s, and
  k-induction with 15 strengthening invariants gave no answer in 10
  minutes), so make formal runs that task and reports it as KNOWN, never as
  a pass, when it times out or ends undecided. A counterexample or an error
  of the task fails make formal. A change of the gates between runs and the full 2,048-word history
  are outside the proofs. In simulation the checker's concurrent SVA compares
  both window counts with a shadow of the events on every edge of every
  analyzer test.
- cm_msr counts 5,395 to 5,862 cells in the synthesis runs of this tree,
  against a target of under 6,000, so its margin is about the size of the
  variation between runs.
- msr_sustained reaches its five-sigma comparison in Verilator only. The
  second simulator runs 20,000 edges a run, checks every result against the
  model and skips the comparison. The standard deviation of the test is the
  counting estimate sqrt(RA_SUM + A_SUM) / S. An estimate from the spread
  over 40 generator seeds, made outside the test list on the generator's
  pulse times, was about 20% larger for the correlated source, which the
  margin of 11.4 sigma covers. The Poisson-only run reads a negative -0.044
  reals per trigger at D = 2,048, because a channel's dead time keeps its own
  strobes out of the R+A gate but not out of the A gate. The comparison is
  between runs of the same settings, so the bias cancels.
- A bin read waits for an edge with no update of its histogram. The 64-cycle
  bound of an APB read holds at every rate the block's strobes can reach
  (Interface Specification, sections 18.4 and 19.4). The unit benches drive
  denser strobes than the block can, and there bin reads waited up to 7,521
  edges (cm_msr) and 3,004 edges (cm_tof).
- cm_tof counts 8,741 cells in the synthesis of the design against a target
  of under 9,000, a margin of 2.9%, most of it the sixteen-way selects of the
  eight slots.
- The macro placer left the pin edge of a fakeregfile_128x64 beside an M5
  power strap in cm_tof (at two halo settings) and in cm_fab, where the router
  could not reach the pins. Both blocks place those macros by hand between
  the straps (Comrie-PSD Physical Design, section 3), and a change of another
  block's netlist can meet the same fault.
- tof_sustained puts 700 kcps of flight pairs and 300 kcps of Poisson pulses
  on each channel of slots 0 to 3, so that each channel runs at 1 Mcps, and 1
  Mcps Poisson on the others. With 1 Mcps Poisson beside the pairs too few
  pairs survived the dead time in a run of CI length.
- Gate-level tests start from unknown register values only. From a random
  start state the netlist of gate_tof_reset ran too slowly to finish (edge
  323 of 88,261 after 8 minutes). The fine-field checks of the gate-level
  tests read the port of cm_tof, so they need synthesis to keep cm_tof as a
  module of its own, as make synth does.
- The fine-field proof of the release stage runs at four channels, queues
  of four and leads of at most 20 edges, with the spacing of 5 edges from
  the dead time assumed. Longer leads are argued, not proved (a proof with
  leads up to 4,094 gave no answer in 10 minutes), and late decisions, a
  reset in mid-run and the RAM macro are outside it. At full size the
  concurrent SVA of cm_rel_fine_checker checks the same property in every
  top-level test.
- An APB access to the model window waits for the tree engine's answer with
  no time-out.
- make ci is bound by the CPU time of its checks on 8 cores, so its length
  varies with the load of the machine. It took 25.0 minutes in the last run
  and 34.9 minutes in the run before, whose checks differed only by the
  twelve tests and six planted faults that the last run added, and in which
  gain_settling and gain_tracking took twice as long and release_t3 1.6
  times as long.
- Idle-only writes other than the model page (LATENCY, TREE_MAX, channel and
  gain settings) are judged at their completion edge when they meet the edge
  at which STATUS.IDLE is set, and the Interface Specification gives no
  order-free rule for them.
- cm_front takes DERIV_LAG for its history tap as a sample enters the block
  and for the completion window two edges later, and PRE for the baseline
  tap and for the gate count in the same way. A CH_CTRL or CH_GATE0 write
  that completes between those edges gives that sample the old value for one
  use and the new value for the other, where the Interface Specification,
  section 16, says that the sample takes the old or the new value. Such a
  write is accepted only while STATUS.IDLE is set, losses are not counted
  without RUN and the seed of the next run clears the edge state, so nothing
  differs at the ports. The front-end checker takes each setting where the
  block does, and no test looks for a sample that mixes the two values.
- register_header runs in the second simulator only. Verilator builds each
  of its steps as one C++ function of some 30,000 lines, and with it the
  top-level model build took 1,577 s of the 1,800 s allowed in make ci.
- One channel's decisions never reached the gain unit on adjacent edges at
  the top level. Across a swap from 64 trees to one they would need an engine
  wait of 961 edges, and with every channel held together the wait was 960,
  so gain_swap_adjacent, which asks for adjacent edges, fails and is listed
  as known, and gain_edges checks the case at two edges apart. The unit
  bench and the gain proof take adjacent decisions of one channel, and the
  two cover points of the case are waived.
- gain_tracking holds each tracked channel's final gain to 3% of G* in the
  second simulator only (12 ms). The Verilator run of 2.5 ms checks every
  record and live gain against the model but is too short for the loop to
  settle within 3%, so it prints the gains without that check. G* is the
  generator's ideal lock point, without noise, pile-up or the model's
  classification, which the 3% allows for.
- cm_gain synthesized alone has +189.8 ps of setup slack before placement
  against the 188 ps of the 10% margin, on the window compares from the
  record into stage 1, and cm_regs alone +189.0 ps. In the synthesis of the
  design the margin holds with more room (+198.4 ps), and the layouts of
  both have +87.1 ps and +102.5 ps at WC.
- The gain proof runs at four channels from reset, with the settings free
  but constant while a decision is in flight. A reset in mid-run is outside
  it, and the unit bench and gain_reset check it in simulation.
- The tests of cm_top built from the synthesis file list, on the ASAP7 RAM
  wrappers and the macro models (asap7_*), run in the second simulator only,
  because a second top-level Verilator build would add 20 to 30 minutes of
  CPU to make ci. The wrappers run in Verilator in their unit tests. The
  tests that preset words of the simulation RAM model (hist_saturation,
  msr_saturation, tof_saturation and register_header) cannot run in that
  build. Of the six, only back_to_back at T = 64, bank_swap_full and
  histogram reach the upper banks of the single-port RAMs.
- The bin arrays of cm_msr and cm_tof rely on the register-file macro
  returning the old word when a read and a write meet on one address at one
  edge. The ASAP7 fakeregfile views do not define this case, and only the
  macro models of dv/gate give the old word. The write mask of those macros
  is taken as active high (a 1 writes the bit), which the views do not state
  either, and the wrapper ties every mask bit to 1.
- The macro models of dv/gate drop an enabled write whose write enable or
  address is unknown, where the behavioural models of the platform spoil the
  whole array. The gate-level tests from unknown register values are
  therefore judged with the more lenient model.
- The register-file wrapper stops the elaboration of a shape of 13 bits or
  fewer (macro index 3 has no instance), because its cost loop runs over more
  entries than its table of three macros holds. The single-port wrapper
  applies its limit of 16 macros after it has chosen the cheapest tiling, so
  a shape such as 4096 x 40 is refused although 16 fakeram_256x64 would hold
  it, and no shape within the limit chooses its fakeram7_64x256 arm. No
  instance of cm_top is affected.
- Some one-line faults of the RAM wrappers can be seen at no output, because
  they change only what the RAM contract leaves undefined (read data after a
  cycle without a read, reads of an unselected bank, the padding columns and
  the unused bank slots), or only the area, or nothing (a tie in the macro
  cost, which no shape reaches). An access at an address at or above the
  depth also differs between the builds: the ASAP7 wrapper keeps the word in
  a partly used bank or reads 0 from an unused bank slot, where the
  simulation model drops the write and reads X. Every RAM of cm_top has a
  power-of-two depth that its tiles fill, and no checker asserts that
  addresses stay below the depth.
