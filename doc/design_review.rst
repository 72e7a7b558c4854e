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
     - config_while_running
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

2 Consequence of the requirements
=================================

The dead-time floor of W + 1 cycles (512 cycles at T = 32) follows from a
guaranteed fixed latency under round robin over sixteen channels. A channel
that triggered more often than once per 16 T cycles could build a queue that
no finite L covers. At sixteen channels of 1 Mcps Poisson about half of all
pulses therefore fall in a dead time and are counted, and the engine runs
near 50% utilization.
