.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

==========================
Comrie-PSD Design Review
==========================

1 Findings
==========

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and recomputed latency budgets. Each finding below
was shown with a failing case. The fix is part of the Comrie-PSD Interface
Specification, and the last column names the test that covers it. Tests are
listed in the test list, and those that fail are listed among the known
issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A ratio node with f_i = -2^20, k = 15, f_j = 1, c = 1, or with
       f_i = 2^20 - 1, k = 15, f_j = -2^20, c = 4095. The exact difference
       needs 37 bits, and a 36-bit chain wraps and takes the wrong branch.
     - high
     - The last stage of each level resolves the sign over 37 bits with both
       operands sign-extended.
     - tree unit tests (random trees and directed extreme operands) and
       the one-pair tests with trained and random models, each ratio log
       checked with exact fractions
   * - 2
     - Back-to-back pulses with per-level operand registers. The next pulse
       reloads a level's register before the previous pulse's last tree is
       accumulated, and its record takes the wrong channel, time and
       threshold.
     - high
     - Every tree carries its pulse's features through every stage. The last
       tree of each pulse writes the rest of its record (channel, stamp,
       time, baseline, sequence) into its own slot of a fixed-delay memory,
       read one edge before the decision, so the record is built from the
       last tree's own context.
     - back_to_back at T = 1, 2, 4, 32 and 64
   * - 3
     - T below 4 with a four-cycle occupancy floor. At T = 1 the wait bound is
       64 cycles instead of 16, and a tree does not enter every cycle.
     - medium
     - A pulse occupies the engine for exactly T cycles for every T from 1
       to 64.
     - back_to_back at T = 1 and 2 (issue rate and WAIT_MAX)
   * - 4
     - The engine part of the latency was a fixed 27 cycles and left out the
       pulse's own T - 1 issue cycles, so L_min was 31 cycles short at
       T = 32 and a pulse with the full wait was released late.
     - high
     - The engine part is T - 1 plus the pipeline depth, and every part of
       L_min is exact in the specification.
     - all_channels_lmin (sixteen channels at L = L_min, a write of
       L_min - 1 refused)
   * - 5
     - The release had no trigger time. A release built from the CFD
       timestamp lands a few cycles off, and a sync load between trigger and
       decision moves it.
     - high
     - Each trigger is stamped with the free-running release counter, and
       the stamp travels with the pulse to the release stage.
     - sync_in_flight
   * - 6
     - A gate write to a quiet channel while running was accepted because
       IDLE could be set while running. L_min grew past L, a pulse reached
       the release stage late, and its queue overflowed.
     - high
     - IDLE requires RUN clear and nothing in flight, every timing or
       classification write is accepted only while idle, and a late decision
       is dropped and counted, never queued.
     - config_while_running, and the rel_unit tests (late decisions at both
       lead boundaries onto empty, seven-entry and full queues)
   * - 7
     - A pulse lost inside the dead time runs past its end. The frozen
       baseline thaws on its tail and an armed trigger fires on it, so it is
       both a counted loss and a decision.
     - high
     - A lost attempt disarms the trigger, and after the dead time the
       baseline stays frozen and the trigger disarmed until the signal falls
       below the re-arm level.
     - corner_pulses (second pulse just before the end of the dead time)
   * - 8
     - A 255-sample long gate with 16 pre-trigger samples and a dead-time
       floor at the end of the long gate. The next gate starts 15 samples
       before the previous one ends, and both pulses claim those samples.
     - high
     - The dead-time floor is the full long-gate length from the trigger.
     - corner_pulses (longest gate, largest pre-trigger)
   * - 9
     - An AXI error response on one ring. Its queued records never drain,
       IDLE never sets, every configuration write is refused and no restart
       exists.
     - high
     - A stopped ring issues no new AW, completes its accepted bursts, then
       discards and counts. It does not hold IDLE low, and re-enabling
       restarts it at the read pointer.
     - ring_error (SLVERR and DECERR mid-entry)
   * - 10
     - rst_ni asserted with seven of sixteen W beats sent. The interconnect
       completes the old burst with the next burst's data, and old responses
       advance the new write pointer.
     - high
     - rst_ni must be asserted with the resets of the AXI interconnect and
       the APB bridge. A reset of the block alone is supported only while
       idle, and bready_o is low in reset.
     - reset_under_traffic
   * - 11
     - Whether a capture survives depends on AXI backpressure, so the ring
       contents depend on timing.
     - medium
     - Every event record carries a per-channel sequence number, every gap
       in a ring must match a counted drop, and with no drops the ring
       equals the reference model byte for byte.
     - one_pair_one_tree (no drops, byte for byte), ring_full (every gap
       matched by a counted drop)

2 Second review of the plan
===========================

A second review worked five further cases through the plan. Each case that
held for the plan is listed below with the outcome in the design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - THR is 50 codes and REARM 25. The DC level of a channel rises by 60
       codes and stays. The step triggers once, the baseline freezes at its
       old value, and after the dead time y stays above REARM, so the
       channel never re-arms and never counts again.
     - high
     - After REARM_TIMEOUT samples in WAIT_REARM the channel enters
       RECOVER, where the baseline tracks again with the trigger still
       disarmed until y falls below REARM.
     - baseline_step, baseline_step_no_timeout, the pair tests step and
       step_hold
   * - 13
     - RUN is cleared while the last record's burst waits with AWVALID high
       and AWREADY low, or while a stopped ring's next burst is already in
       the AXI output buffer. IDLE taken from empty queues would be set with
       an AW, W beats and a B still owed, and a reset of the block alone
       would then hang the interconnect.
     - high
     - A burst is accepted when the output buffer takes it, and IDLE
       requires no ring DRAINING, so no burst waits for any handshake while
       IDLE is set. The design already did this. An assertion checks that the
       AXI port is quiet while the DMA is not busy.
     - idle_aw_pending
   * - 14
     - T = 32 and REARM is 25. Pulse B arrives in the dead time of pulse A
       and disarms the trigger, and pulse C arrives on B's tail after the
       dead time. C got neither a decision nor a loss count, and a pulse on
       a tail inside the dead time was missed too, because the signal never
       fell below REARM.
     - high
     - The dead period lasts until the channel is armed again, and every
       rising edge in it, except the pulse's own edge, is a counted
       dead-time loss.
     - tail_losses, loss_accounting (generated pulses against triggers and
       counted losses), the pair tests tail, own_late and rearm_loss
   * - 15
     - Entries E1 and E2 are accepted. E1 returns SLVERR and the ring stops,
       and E2's response is delayed. A restart sets RING_WPTR to RING_RPTR
       and E2's late OKAY then advances the new write pointer over memory
       that holds no new entry.
     - high
     - RING_CTRL.ENABLE = 1 is refused while the ring is DRAINING, so no
       response from before a restart can arrive after it. The design
       already did this. An assertion checks that no response crosses a
       restart.
     - restart_old_b, ring_error
   * - 16
     - Bin 5 holds 100 and a clear is written during triggering. A hit reads
       100, the sweep writes 0 while the update adds, and the update then
       writes 101, so the bin keeps its old total after the clear.
     - medium
     - A hit that arrives before the clear write is cleared by the sweep.
       The sweep starts only once the update pipeline is empty and later
       hits are dropped and counted. The design already did this. An
       assertion checks that no update lands on a bin after the sweep has
       cleared it.
     - hist_clear_race, histogram

3 Review of waveform capture
============================

Waveform capture changed the architecture, so its plan was reviewed in the
same way, from the requirements and the documents only. The findings are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - A 66-word waveform entry is in delivery when RING_CTRL.ENABLE = 0 is
       written after two of its five bursts. DRAINING clears with their
       responses, the host re-enables the ring, and the rest of the entry
       would reach the restarted ring, which could take a sample word as a
       header. An error stop on the entry's first burst gives the same.
     - high
     - The design was already safe, and the rule is now stated. After a
       disable the entry in delivery is written whole, and DRAINING lasts
       until it commits. After a stop its tail is discarded, counted once
       among the stop's drops, and a restart never sees part of an entry.
     - restart_mid_entry (both rings, disable and error response),
       wave_ring_disable, wave_ring_error
   * - 18
     - The drain time of a staged entry assumed at most one event burst
       after each waveform burst, but a waveform burst is requested only
       when its words are queued, so a backlogged event ring could take up
       to three bursts in each gap. At T = 1, LONG = 16 and PRE = 8 the
       eighth of eight queued captures would be dropped although the
       stated condition held.
     - medium
     - While a waveform entry is in delivery the AXI port grants the event
       ring at most one burst between two waveform bursts.
     - capture_drain_budget, training_capture
   * - 19
     - At T = 64, LONG = 255 and PRE = 16 a record arrives up to 863
       samples after its gate start, so in a sixteen-channel coincidence
       with the AXI port ready some captures would be dropped at the head
       of the queue, while the requirements read as if captures are lost
       only when a ring is full.
     - medium
     - None in the design, because the pair buffer's 1,024 samples set the
       horizon within the area budget. The specification states the
       capacity (at least 11 of 16 served, the rest dropped and counted in
       FAB_DROP_WAVE), and the README lists it as a known issue.
     - capture_capacity
   * - 20
     - The specification said AXI backpressure never stalls the event ring,
       the symbol W named both the engine wait and the capture wait, the
       age of a request at the queue head was given as about 2,100 cycles
       where 3,497 can occur, and the pair buffer was described as waiting
       on its ready.
     - low
     - The text was corrected. W_cap names the capture wait, and the head
       age bound is derived and checked by an assertion, which also shows
       that the 13-bit stamp difference cannot wrap.
     - capture_windows, capture_wait

4 Findings during design
========================

The design and verification work found the cases below. Each is a limit of
the design or of its checks rather than a fault of the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Case
     - Severity
     - Outcome
     - Covered by
   * - 21
     - Keeping the feature record only in the holding slot. At T = 1 with a
       dead time of 10 samples the next pulse of a channel finishes its
       record one cycle before its holding edge, while the previous pulse
       can wait in the slot 16 edges longer.
     - high
     - Both copies are kept, and the copy in cm_feat was narrowed instead
       (stamps and sequence numbers rebuilt at the record).
     - gate_edges, back_to_back_T1, all_channels_lmin_T1
   * - 22
     - Two pulses closer than the derivative lag share one rising edge, and
       a pulse with no rising edge of its own takes the first edge of its
       dead period as its own. The later pulse is then neither a decision
       nor a counted loss (22 of 1,616 pulses at 1 Mcps).
     - medium
     - A rising edge is also taken where the one-sample step crosses
       PU_THR, on any derivative, and a crossing that completes the edge
       before it in the same rise is not a new edge, so one rise gives one
       edge. Pulses whose rises run together, with no step below PU_THR
       between them, still count as one.
     - loss_accounting (merged and hidden pulses counted apart),
       pileup_close_pair, pileup_on_fall, one_edge_per_rise, rise_repeat,
       the pair tests close_rise, fall_edge, one_edge_rise, repeat_rise,
       slow_start and complete_window
   * - 23
     - The wait bound W = 15 T + max(T - 1, 1) is not reached for T of 3
       and more. At four channels the largest wait is 3 T + 1 on odd
       channels and 3 T on even ones.
     - low
     - None needed, the bound is safe and L_min is at most T - 2 cycles
       larger than necessary.
     - make formal, task arb (ap_wait_tight)
   * - 42
     - One channel's decisions on adjacent edges across a swap from
       T_b = 64 to T_b = 1, which the plan of gain tracking names as the
       case that needs a loop taking any channel order. The old-bank pulse
       would have to wait 961 edges, and with every channel held together
       it waited 960, so the decisions came two edges apart.
     - low
     - None needed in the design. cm_gain takes adjacent decisions of one
       channel, and the specification states that the wait bound allows
       them. The top-level test of adjacent edges stays in as a known
       issue.
     - gain_swap_adjacent (known), gain_edges (two edges apart),
       gain_unit_adjacent, the gain proof

5 Review of the second model bank
=================================

The plan of the second model bank was reviewed before its design work, by
working ordinary swaps under traffic, limits, mode changes and the budgets
through the plan and the released specification. The stamp-based choice of a
pulse's bank at L = L_min and at L = 4,095, the drain of L cycles, a second
swap right after a drain (also after RUN was cleared during the drain), a
disarm in the cycle of the swap edge, the 48-bit wrap, mixed tree counts
against the wait bound and the area and stage-b timing budgets held. The
faults below were shown with a case, and the Comrie-PSD Interface
Specification carries each fix (section 17).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - Both banks at T = 32 and L = 1,024. Records of the old bank leave the
       engine until about e_s + 785 and those of the new bank from about
       e_s + 275, so hits of two score scales mix in the histogram. A clear
       on the drain interrupt erases every new hit since e_s + 275, and a
       clear timed from the timestamp loses about 4,096 cycles of new hits
       that HIST_DROPS cannot tell from old ones.
     - medium
     - A histogram bank filter (HIST_CTRL.BANK), writable at any time.
       Records of the other bank bypass the histogram and are not counted
       as drops. The host selects the new bank, clears, waits for the
       sweep and then arms.
     - bank_swap_histogram, bank_swap_sustained
   * - 25
     - A swap time armed 3.05 days ahead of the timestamp
       (TS = 0x0000_0000_1000, S = 0x8000_0000_2000) swaps at once, and
       S = 0 meant as "now" after 3.1 days waits three days, with no error
       either way.
     - low
     - The specification requires S within 2^47 cycles ahead of TS, and ARM
       reads back as set until the swap edge, so the host can see a
       pending swap.
     - bank_access_rules (swap times just inside the window on both sides
       of TS and across the 48-bit wrap, ARM read back before and after)
   * - 26
     - While idle, T_max is lowered below a loaded bank's T_b. The run
       starts, and a pulse of that bank occupies the engine longer than
       L_min and the dead time allow.
     - medium
     - A TREE_MAX write below the T_b of either bank is refused, and so is
       a MODEL write above TREE_MAX.
     - bank_access_rules (the refusal with each bank holding the larger
       T_b)

6 Review of multi-class boosting
================================

The plan of multi-class models was reviewed before its design work, by
working ordinary multi-class decisions, limits, mode changes and the budgets
through the plan and the released specification. The bank boundary at a swap
between banks of different class counts and tree counts, the hand-over of
the scores between back-to-back pulses at T_b = 1, T_b below n_b, ties, the
score and margin ranges (65 x 2^15 < 2^22, the margin below 2^23 in
magnitude) and the drain with the new bank registers held. The faults below
were shown with a case, and the Comrie-PSD Interface Specification carries
each fix (sections 8.1 and 17).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - Any pulse, in every mode. An added decision stage held two 24-bit
       carry chains in series, the compare that finds the best other class
       and then the compare of m with the threshold, plus the select, map
       and priority, about 2.3 ns against 1.69 ns with the 10% margin.
     - high
     - One carry chain per stage. Class 0 wins exactly when
       s_0 - s_k - thr >= 0 for every other class, each test a 3:2 row and a
       26-bit sign made beside the differences and the pairwise compares,
       then a select, the map and the priority. It fits the released
       decision stage, so P_e and L_min are unchanged.
     - make synth (worst setup and the decision path of cm_tree),
       all_channels_lmin at T = 1, 32 and 64 with L_min - 1 refused
   * - 28
     - Recount of the cm_tree budget. The model class carried from issue
       through some 25 stages, the per-bank base scores and maps and the
       record context of an added stage were left out, so the plan's 1,000
       cells were 1,500 to 1,750, under 3% short of the 20,000 target.
     - low
     - The model class comes from a 2-bit wrap counter at the leaf sum, the
       maps and base scores stay in cm_regs, and the decision adds no stage.
     - make synth (cm_tree cells)
   * - 29
     - A one-score bank was said to behave exactly as before, but a gamma
       decision makes model class 1 the winner, so the new record and header
       field reads 1 where the released bits were 0. An added decision stage
       would also have raised L_min at T = 64 by one and refused the
       released L_min.
     - low
     - A one-score bank decides as before, and its records differ only in
       the model-class field, which carries the winner in every mode. P_e is
       unchanged for every model.
     - every ring and record test, with the field expected from the model
       (byte-for-byte ring checks), and the L_min tests above

7 Review of the multiplicity analyzer
=====================================

The plan of the multiplicity analyzer was reviewed before its design work,
by working ordinary trigger edges, limits, errors, mode changes and the
budgets through the plan and the released specification. The history length
(2,048 x 7 = 14,336 edges against a deepest tap near 12,301), the packing of
seven counts in 35 of 39 bits, the frame of five used slots in seven, the
window-count width (at most 65,520), the gates at their edges, P = 0, G = 1,
D = P + G, sixteen events on one edge, back-to-back triggers on one bin with
forwarding and a host bin read finding a free port cycle all held. The faults
below were shown with a case, and the Comrie-PSD Interface Specification
carries each fix (section 18).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 30
     - Delta = 15 and P = 0. Word 0 is written at cycle 7, and a tap that
       starts reading only when its lag has elapsed gets its first word back
       one to four cycles after its first count is due, so e(0) to e(3)
       never enter the R+A count and the losing tap later subtracts them.
     - medium
     - A tap's read address starts one frame plus the read latency before
       its lag elapses, and its output slot starts at the lag. The frame
       restarts with each run, and the write slot follows a word's last
       edge.
     - msr_unit_first_edges (events on the first edges of a run at P = 0
       and at each tap's smallest lag), msr_edges, the window-count
       assertion of the checker and the proofs msr_p0, msr_mid, msr_far and
       msr_wide
   * - 31
     - Sixteen channels at 1 Mcps leave about 8 million strobes a second.
       With every class selected and G = 1, bin 0 passes 2^32 after about
       540 s, far inside the 48-bit count time, so a legal run ends
       clipped.
     - medium
     - Bins and totals are 48 bits wide and saturating, in 48 of the 64
       bits of one register-file macro per histogram, with the macro
       output registered before the add.
     - make synth (the bin path with the 10% margin), msr_saturation,
       msr_unit_saturation
   * - 32
     - A start three cycles after a clear meets the 64-cycle sweep on the
       array's one write port, so a bin is never cleared or a count is
       lost. A clear just after a stop zeroes totals that updates still in
       flight then change.
     - medium
     - One busy state covers the fill, the counting period, the drain to
       done and every sweep. START, CLEAR and configuration writes while
       busy are refused with PSLVERR and CFG_ERROR, and MSR_STATUS.BUSY
       shows it.
     - msr_unit_commands (commands at each cycle after a sweep and after
       the drain of a stop), msr_registers
   * - 33
     - After power-up or a reset of the block the host starts a run without
       a clear, and the bins start from the macros' contents (X in
       simulation), so the first run's results are wrong.
     - low
     - The release of reset starts the clear sweep and zeroes the totals
       and the flag, and the analyzer is busy until the sweep ends.
     - msr_reset (a run right after reset from a random state, and a START
       during the reset sweep refused), msr_unit_reset

8 Review of time of flight
==========================

The plan of the time-of-flight unit was reviewed before its design work, by
working ordinary pairs, limits, errors and mode changes through the plan and
the released specification, and by recomputing the budgets. The units and
widths of c, T and f (o from -16 to 14), c modulo 2^16 on the 13-bit release
counter against sync loads and bank swaps, the reach and the drop of stored
events against 16-bit aliasing, at most one pair per slot and edge, sixteen
channels releasing on one edge at T = 1 (releases of a channel at least 17
edges apart, so sixteen refills fit), a push and a pop on one edge, the
105-bit record in three 32 x 46 columns, the 128 x 32 bin arrays in macros,
the free window at 0x1000, and the timing of the select and add, the bin
stage and the 32-bit saturating add all held. The faults below were shown
with a case, and the Comrie-PSD Interface Specification carries each fix
(section 19).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 34
     - ENABLE = 0 completes at edge x and CLEAR at x + 2. A pair formed at
       the last enabled edge reads bin 1 at x + 4, the sweep writes 0, and
       the update writes the old value plus one at x + 6, so the cleared bin
       holds a count from before the clear. A slot or window write in the
       same gap changes the bin of a pair in flight.
     - high
     - The unit stays busy for a fixed drain of 16 edges after pairing is
       turned off, until the last update is written. CLEAR, slot and window
       writes while busy are refused with PSLVERR and CFG_ERROR.
     - tof_unit_commands (ENABLE off, then a clear and slot and window
       writes at every edge of the drain), tof_registers
   * - 35
     - L = 4,095. A start event releases at u, the block goes idle, L = 800
       is written and a run starts. A stop event releasing at u + 900 pairs
       with the stored start at T = 7,200 units (bin 56 at w = 7), although
       its true T is 33,560 units, outside every window.
     - medium
     - The stored events are emptied at every run start as well as when
       pairing starts.
     - tof_edges (pairing left on across two runs with L changed between
       them, a start at the end of the first and a stop early in the
       second), tof_unit_commands
   * - 36
     - The 128 x 10 fine store of the release stage is 16% of a
       fakeregfile_128x64, so the wrapper's own rule builds it as 1,280
       flops and a 128:1 read multiplexer (about 4,000 cells), and the
       release stage's budget fails.
     - medium
     - cm_ram_1r1w gains a per-instance parameter that forces the macro,
       used for this store alone with its reason at the instance.
     - make synth (cm_rel with the store listed as a macro)
   * - 37
     - Decisions D1 (f = +40, release at 1,000) and D2 (f = -200) queued on
       channel 0. The pop at 999 moves D2's field to the head, so the field
       beside the strobe seen at 1,000 is -200 and T is off by 240 units.
       With the queue empty the field is stale.
     - medium
     - The field taken with a strobe is the released decision's own,
       registered with the strobe at the pop edge.
     - tof_release_burst (back-to-back decisions on one channel with
       different f, every field equal to the model's), the fine-field proof
       and its checker
   * - 38
     - T = 32, DT = 256 samples, w = 4, T0 = 2,000 units. A1 at edge 0
       (f = 64), A2 at 511 (f = 0), B at 512 (f = 0). (A1, B) has T = 4,032
       units, inside the window, but B pairs with A2 (T = 8, outside), so
       the plan's promise that a window inside the dead time counts every
       pair once fails.
     - low
     - The exactly-once bound is stated exactly, with both window ends
       inside +-(8 (2 DT_min - 1) - S) units and S the spread of f. Beyond
       it the nearest earlier event is used.
     - model_selftest (this case), tof_unit_bound (pairs just inside and
       just beyond the bound), tof_edges

9 Review of gain tracking
=========================

The plan of the gain tracking loop was reviewed before its design work, by
working an ordinary gamma stream and a drifting gain, limits, errors and mode
changes through the plan, the released specification (holding, issue and
decision edges) and the energy multiplier of cm_feat, and by recomputing the
budget. The direction of the loop (too low a gain drives A up), decisions of
one channel at least two edges apart with one bank, A read and written in one stage and G
in the next so that back-to-back decisions need no forwarding, the
multiplier loading a pulse's gain exactly once at a fixed edge before its
holding edge, holding and decision edges independent of the energy so that
the reference model can follow every gain change, the 17-bit sum of A and
the cell budget (about 3,700 against 4,500) all held. The faults below were
shown with a case, and the Comrie-PSD Interface Specification carries each
fix (section 20).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 39
     - K = 1, a = 1, b = 2, aimed at a high-to-low window ratio of 1/2. With
       A restarted from 0 after a step, every low-window gamma steps up and
       every high-window gamma steps down, so G drifts as r_low - r_high
       and settles at a ratio of 1, not a / b. A large K only shrinks the
       bias.
     - high
     - A keeps the excess, K being taken off on an up step and added on a
       down step, and K must be at least max(a, b), so A stays in (-K, K)
       and the net steps equal the summed addends over K.
     - gain_settling (settled ratio against a / b with a small K and
       unequal weights), gain_unit_adjacent and gain_unit_limits, the gain
       proof, gain_registers (K below max(a, b) refused)
   * - 40
     - Tracking has moved G to G_0 + 500, then M = 10 is written while idle.
       A clamp to [G_0 - M, G_0 + M] turns the next up step into a fall of
       about 490. With G_0 = 0 and M = 0 the range [1, 0] is empty and no
       result is defined.
     - medium
     - The bounds are max(G_0 - M, 0) and min(G_0 + M, 65,535). A step moves
       G at most S in its own direction, never past a bound and never away
       from the range, and otherwise leaves it, setting the limit flag.
     - gain_edges (steps at both bounds, a lowered M with G outside the range
       stepped both ways, G_0 = 0 and M = 0), gain_unit_limits, the gain
       proof
   * - 41
     - A = +30,000 with K = 32,767, then K is lowered to 1,000 and E_c moved
       while idle. The first high-window gamma of the next run leaves A
       above K and steps G up.
     - low
     - An accepted write of E_c, H, a, b or K clears every A.
     - gain_edges (an idle write of each setting with A far from 0, then a
       run), model_selftest

10 Consequence of the requirements
==================================

The dead-time floor of W + 1 cycles (512 cycles at T = 32) follows from a
guaranteed fixed latency under round robin over sixteen channels. A channel
that triggered more often than once per 16 T cycles could build a queue that
no finite L covers. At sixteen channels of 1 Mcps Poisson about half of all
pulses therefore fall in a dead time and are counted, and the engine runs
near 50% utilization.
