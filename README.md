# Comrie-PSD

Comrie-PSD is the digital core of a 16-channel neutron/gamma pulse-shape
discrimination readout ASIC for organic scintillators. Each channel takes
14-bit ADC samples at 266.67 MSPS. The block finds every pulse, measures eight
features of it, classifies it with a boosted-tree model of up to 64 complete
trees of depth 6, and drives one decision strobe per pulse exactly L cycles
after the pulse's trigger sample. Decision records are written to an event
ring in system memory over AXI4 and binned into an on-chip score-versus-energy
histogram. One 533.33 MHz clock serves the datapath, the APB4 slave and the
AXI4 master. The target process is ASAP7.

## Block diagram

```
 adc_valid_i / adc_data_i [16]                 sync_i
        |                                          |
     cm_adc   slot pairing, saturation,         cm_time   48-bit timestamp,
        |     overrun and underrun                 |      release counter,
        |     (channel 2p even cycles, 2p+1 odd)   |      8 CFD search lanes
        v                                          |
 +------------------ 8 x pair datapath ------------|------+
 |  cm_front  trigger, baseline, dead time, peak,  |      |
 |            pile-up, stamps                      |      |
 |  cm_wbuf   2 x 256x64 sample RAM, readback     <-      |
 |  cm_feat   eight features per pulse  <--> CFD lane     |
 +--------------------------------------------------------+
        |  feature records
        v
     cm_arb   16 holding slots, round robin, T trees per pulse
        |  one tree per cycle
        v
     cm_tree  6 levels x 4 stages, level-banked node RAMs,
        |     37-bit ratio compare, leaf sum, class
        |  decision record
        +--> cm_rel  --> decision_{neutron,gamma,pileup,saturated}_o [16]
        |                at trigger + L
        +--> cm_fab  --> event queue --> cm_dma --> AXI4 event ring
                     --> hist queue  --> cm_hist (64 x 64 bins)
     cm_regs  APB4 registers, model and histogram windows, counters,
              interrupts, L_min and dead-time computation
```

## Features

- Sixteen channels on eight shared pair datapaths, one sample per channel
  every second cycle, with saturation marking and counted overruns and
  underruns.
- Baseline tracker frozen from gate start to the end of each pulse's dead
  time, leading-edge trigger with hysteresis, lagged-derivative pile-up
  detection, and a fixed per-channel dead time. Every loss is a counted
  dead-time loss.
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
- 64 x 64 histogram of 24-bit bins with read-modify-write forwarding.

The ports, registers, record format and every timing rule are given in the
Comrie-PSD Interface Specification, and the design review findings with the
tests that cover them in the Comrie-PSD Design Review, both in doc/.

## Build and test

The test command is

```
make ci
```

which runs `lint` (Verilator -Wall and slang on the simulation and synthesis
builds), `test` (every line of dv/tests.list, in Verilator and in the second
simulator, with assertions on) and `elab` (the synthesis tool's check for
latches, loops, undriven and multiply driven nets). `.ci/run` installs the
Debian and Python packages these need when they are missing, checks that the
simulators and lint tools are present, and runs the same command, which took
6.5 minutes on an 8-core machine. `make synth` synthesizes the full design and
prints the cell counts against the area targets, and `make formal` runs the
four-channel proofs of the engine path. The PDK is read from the ASAP7
platform of OpenROAD-flow-scripts (`FLOW_HOME`). Which tool runs each step,
and their versions, are given in the README of tools/.

## Repository

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, file lists cm_sim.f and cm_syn.f, RAM wrappers for simulation (rtl/sim) and ASAP7 (rtl/asap7) |
| dv/tb, dv/unit | top-level testbench of cm_top, unit testbenches of the pair datapath, cm_tree and the FIFO |
| dv/model, dv/gen | C reference model (DPI-C) and C pulse generator |
| dv/scripts | model training, random trees, exact-fraction ratio check, float agreement |
| dv/checkers, dv/formal | bound assertion checkers, four-channel proofs |
| dv/tests/cases | models written by the scripts of dv/scripts |
| doc/ | specification, design description and design review |
| sw/ | register header for software |
| syn/ | timing constraints |
| tools/ | tool settings, test runner, synthesis report |

## Measured results

The figures below were measured on this tree. Each names the make target and,
for a test, the test of dv/tests.list that printed it.

| Figure | Target | Measured | Where |
|---|---|---|---|
| Cells per channel, front end, buffer control and features (RAM macros excluded) | under 6,000 | 6,124 (12,249 per pair), missed | `make synth` |
| Cells of cm_tree excluding macros | under 20,000 | 16,702 | `make synth` |
| Worst setup slack at 533.33 MHz, slow corner, before placement | not negative | +4 ps (estimate) | `make synth` |
| Strobes at exactly trigger + L | every strobe | every strobe of every test | `make test`, strobe monitor of every top-level test |
| Engine wait, sixteen channels held together at L = L_min, T = 32 | at most 16 T = 512 | 480 | `make test`, all_channels_lmin |
| Engine wait at T = 1, 3, 64 | 16, 48, 1,024 | 15, 45, 960 | `make test`, all_channels_lmin_T1, _T3, _T64 |
| L_min at T = 32, LONG = 64, PRE = 8 | | 789, and 788 refused | `make test`, all_channels_lmin |
| Engine utilization at 16 x 1 Mcps Poisson, T = 32 | printed | 48.4% (300 us), 48.8% (6.2 ms) | `make test`, sustained_rate, classification |
| Pulses lost by the engine at that rate | none | none (every trigger gave one record; 1,976 of 4,416 and 41,841 of 92,276 attempts were counted dead-time losses) | `make test`, sustained_rate, classification |
| Decisions agreeing with the float64 NumPy evaluation | at least 99.8% of 50,000 | 100.000% of 50,435, no miss | `make test`, classification and float_classification |
| Ratio-node results against exact fractions | every result | 0 mismatches in 85,806 nodes | `make test`, the ratios_* checks |
| Event ring against the reference model, random AXI backpressure | byte for byte | every entry matched, every gap a counted drop | `make test`, ring scoreboard of every top-level test |
| Tests | all pass | 82 passed, 0 failed | `make test` |

The four-channel proofs of `make formal` are listed under the known issues,
because one of their four tasks fails and one is bounded.

## Known issues

Each line gives the issue and its reason. None of them is a known data
corruption or hang in what is built.

- The area target of 6,000 cells per channel is missed by 124 cells (6,124,
  `make synth`). Two reduction passes were made on cm_front, cm_wbuf and
  cm_feat and reached 6,106, and registering the operands of the feature
  sums for timing then added 18.
- Waveform capture is not built. The waveform ring's registers, its ring
  writer and the AXI arbitration between the two rings exist, and the sample
  buffer's capture read port works at its own port, but nothing requests a
  capture, so records routed to the waveform sink are counted in
  FAB_DROP_WAVE. A capture of the word still being gathered would return that
  word's old contents, which the capture sink must avoid.
- Timing is known only from the synthesis estimate before placement (+4 ps).
  No layout, hold or fast-corner analysis, equivalence check or gate-level
  simulation has been run, and there is no `make pnr` yet.
- `make formal` fails. The engine wait bound, slot ownership and turn rules
  are proved unbounded (task arb), but "nothing lost or duplicated" and the
  release-queue properties are proved only to depth 38 (task release), and
  task cover_arb fails with 3 of its 6 covers unreached within depth 30 (a
  grant after exactly W cycles on channels 0 and 2, which share a record bus,
  and at T = 3). Task cover_release reaches its 9 covers but takes 400 s.
- The wait bound W = 15 T + max(T - 1, 1) is not reached for T of 3 and more
  (the formal covers and the tests reach 15 T), so L_min can be up to T - 2
  cycles larger than needed.
- Line and branch coverage, the test plan's cover points and mutation runs
  are not measured yet. `COVERAGE=1` collects Verilator's data, and no report
  is made from it.
- The float agreement of 100% says little about quantization, because the
  trained model's float thresholds lie halfway between integers and only its
  leaf rounding can differ from the integer model.
- An APB access to the model window waits for the tree engine's answer with
  no time-out.
