.. ============================================================================
.. architecture.rst : unit design and internal timing of Comrie-PSD
.. ============================================================================

=================================
Comrie-PSD Design Description
=================================

1 Design
========

Comrie-PSD is built from the units below in one clock domain with one
synchronized reset. cm_top connects them point to point, the port types are
declared in cm_pkg, and a signal is named after its source and destination
units (front_feat_trigger runs from cm_front to cm_feat). The units are listed
in the following table with their instance counts and the state they hold.

============  =====  ==========================================================
Unit          Count  Storage
============  =====  ==========================================================
cm_rst_sync   1      reset synchronizer
cm_time       1      cycle counter, timestamp and its taps, sync synchronizer
                     (cm_sync), eight CFD lanes (cm_cfd_lane)
cm_adc        1      held sample, age and index per channel, pair registers
cm_front      8      31-entry sample history, baseline, trigger and dead-time
                     state and pulse registers of two channels
cm_wbuf       8      two 256 x 64 sample RAMs and two fill counts
cm_feat       8      four trigger contexts, eight pile-up results and the next
                     sequence number per channel, gate sums, token pipeline,
                     result holding
cm_arb        1      16 holding slots and the issue register
cm_tree       1      six levels (cm_tree_level) with two node RAMs each, two
                     leaf-pair RAMs, 32-entry record memory, leaf sum
cm_rel        1      16 release queues of 8 entries
cm_fab        1      event queue of 8 records, histogram queue of 4 hits,
                     capture request queue of 8, window reader
                     (cm_fab_wave), staging buffer (cm_fab_stage)
cm_hist       1      4096 x 24 bin RAM and a three-stage binning pipeline
cm_dma        1      formatter, two ring writers, shared AXI4 port
cm_regs       1      APB4 sequencer, registers, counters, latency calculator,
                     bank registers, swap compare and drain counter, analyzer
                     registers and result snapshot
cm_msr        1      strobe register, popcount, run state, 2048 x 35 history
                     RAM with four taps (cm_msr_history), trigger line, two
                     64 x 48 bin RAMs (cm_bin_array) and four totals
                     (cm_msr_totals)
cm_tof        1      run state, eight slots (cm_tof_slot) with their last start
                     and stop events and a 128 x 32 bin RAM (cm_bin_array)
cm_gain       1      live gain and accumulator per channel, three-stage update
                     pipeline
============  =====  ==========================================================

Samples enter cm_adc, which takes each channel's sample at its slot edge and
presents a pair of channels on one pair stream, channel 2p in even cycles and
channel 2p+1 in odd cycles. cm_front finds the pulses on it and sends one
trigger event and one gate-end event per pulse to cm_feat. cm_wbuf stores the
samples and plays them back 40 samples later as the readback stream, from
which cm_feat takes the features. Because of this delay the whole gate,
pre-trigger samples included, is read after its trigger is known.

cm_arb holds the feature records and issues the T_b trees of each pulse's
model bank to cm_tree, one tree per cycle. The decision record goes to
cm_rel, which drives the strobe at the release edge, and to cm_fab, which
copies it to the queues of cm_dma and cm_hist. cm_regs holds the
configuration and the counters and gives the host its windows into the model
and histogram memories. cm_msr takes the strobes as they leave cm_top and
counts their coincidences, with its registers and result window in cm_regs.
cm_tof takes the same strobes with the fine field of each, which cm_rel
presents beside the strobe, and histograms the time of flight of eight
channel pairs. cm_gain takes the decision records beside cm_rel and cm_fab
and steps each channel's live gain, which cm_top passes to the energy
multipliers of cm_feat in place of the configured gain.
Cell counts and timing slack after synthesis are given in the measured
results of the README.

2 Cycle convention
==================

Cycle numbers are those of the Comrie-PSD Interface Specification, section
3.1. The cycle ending with edge k is the clock period just before rising edge
k. A register loaded at edge k holds its new value in the cycle ending with
edge k + 1, and the next register samples it at edge k + 1. The units see
the reset of cm_rst_sync, asserted asynchronously and released on the clock.

3 Pair datapath
===============

3.1 cm_adc
----------

cm_adc keeps, for each channel, the last sample taken, a flag for a sample
waiting for its slot, the age of that sample and a 10-bit sample index. At a
slot edge of the channel it takes the waiting sample, or repeats the held one
on an underrun, and loads the pair stream register. The index advances at
every slot of an enabled channel, modulo 1024, and is reset to 0. The
repeated, saturated and age_two fields follow sections 4.1 to 4.3 of the
specification.

A slot edge s belongs to the run when regs_adc_global_i.run was high in the
cycle ending with edge s - 1. cm_regs loads run at the completion edge x of
the APB write, so slot edges from x + 2 on are in the run. cm_front applies
the same rule to the samples it receives.

3.2 cm_front
------------

cm_front runs both channels of its pair through one four-stage pipeline,
because their samples alternate. Stage 0 corrects the polarity, reads the
history taps and detects the seed. Stage 1 forms the baseline difference, the
level, the lagged derivative and the one-sample step. Stage 2 compares the
thresholds and updates the trigger state, the baseline tracker, the
derivative edge detector, the peak window and the long gate. Stage 3 emits
the trigger and gate-end events.

The history of the two channels is one interleaved shift register that
shifts at every edge. It relies on the pair stream presenting a sample of
each channel every second cycle, so a channel in use must not skip a slot.
The stamp of a pulse is the cycle number of the trigger sample's port edge
(slot edge minus age) modulo 8192, and its timestamp is read from the
time_front_ts_i tap that holds TS at that edge. The dead time comes from
regs_front_dead_time_i, which is already the effective value of section 9.3
of the specification.

The trigger state of each channel takes three bits, for START, ARMED, DEAD,
WAIT_REARM and RECOVER. One 13-bit timer per channel serves both timed
states. It counts the DEAD samples down from DT - 1, so a dead time written
during the dead period does not move its end. In WAIT_REARM it numbers the
samples from 1 and is compared with REARM_TIMEOUT as read at each sample, and
RECOVER follows the sample at which the two are equal. The timer is one bit
wider than REARM_TIMEOUT and holds at its top, so a timeout of 0, a timeout
written below the count of a running wait and a held count never end the
wait.

The step e[n] = s[n] - s[n - 1] is taken in stage 1 from history entry 1,
which holds the channel's previous sample there in its true polarity, so it
needs no tap of its own. The sample's repeated mark is carried to stage 2.
Stage 2 compares the derivative and the step with PU_THR and keeps both
results per channel for the next sample. A derivative or step crossing is a
rising edge unless it completes the last edge. Two flags per channel hold
the completion state, one for an edge that a step crossing can complete and
one for an edge that a derivative crossing can complete. They are given in
the following table.

============  ==================================  ================================
Flag          Set at a rising edge when           Cleared when
============  ==================================  ================================
wait_step_q   e < PU_THR                          the next step crossing, or
                                                  d < PU_THR at a compared sample
wait_lag_q    d < PU_THR                          the next derivative crossing
============  ==================================  ================================

A step crossing with wait_step_q set completes the edge. A derivative
crossing with wait_lag_q set completes it when the stored edge age is at
most LAG - 2, which is n - m <= LAG - 1 taken from the age register and LAG
without a counter of its own. Every rising edge loads both flags, and the
seed clears them. A repeated sample is not compared, so it is never a rising
edge and holds both comparisons and both flags, while the edge ages still
advance by one. The edge ages, the edge count, the own edge and the losses
take every rising edge.

The two-bit rising-edge count of the long gate keeps counting
through the whole dead period. It is loaded at the trigger sample with the
edges since the gate start, so a nonzero count means the pulse's own edge has
passed, and every later rising edge of the dead period is a loss. The loss
clears the attempt flag and blocks re-arming at its own sample, and it is
counted only when the sample is in the run. Because DT >= LONG, the gate lies
inside the dead period and the count at the gate end is still the gate's own.

3.3 cm_wbuf
-----------

Each channel has its own 256 x 64 RAM. Word w holds sample 4w + l of the
channel in bits 16 l + 15 to 16 l as {repeated, saturated, code}. Each RAM runs
an eight-cycle frame set by its own channel's samples. Lanes 0 to 2 are
gathered in a register and the word is written in the cycle lane 3 is
presented, the readback word of the next frame is read in the cycle after, and
the other six cycles are capture slots.

The readback word is fetched right after the write. Its lane 0 is taken from
the RAM output in the next cycle and the other lanes are held in a register,
because a capture read in that cycle changes the RAM output afterwards. A
readback sample is marked valid only when the sample 40 places earlier was
written, which a fill count from the channel's enable tracks. A capture read
of the word still being gathered returns its old contents, so the reader in
cm_fab asks only for complete words (section 5.3).

3.4 cm_feat
-----------

cm_feat keeps four pending trigger contexts per channel. At T = 1 the dead
time can be as short as 10 samples, so four triggers of one channel can wait
inside the 40-sample readback delay while a fifth pulse is in its gate. The
contexts and the eight pile-up results per channel shift toward entry 0 at
each pop, so the head is always a register. A context holds the timestamp,
baseline and peak of its trigger, the low six bits of gate_start and bit 0 of
the stamp. A waiting gate start is less than 40 samples ahead of the readback,
so a pulse starts when the readback stream presents an index whose low six
bits equal the head's gate_start for its channel.

The stamp and the sequence number are not queued. The record is held
F(ch) = 2 (LONG - PRE) + FEATURE_BASE edges after the trigger slot edge, so
the stamp is rebuilt from the cycle counter (time_feat_cycle_i) as
t_h - F(ch) - 1, less one more where bit 0 shows a port age of two. The
triggers of a channel are numbered one after another, so each channel keeps
the sequence number of its next record. A trigger that finds no earlier pulse
of its channel before its record loads the number, and every record counts
it up.

After a register on the readback stream, stage 1 finds the gate position,
subtracts the baseline and registers the long sum's starting value (zero at
the gate start, else the channel's running sum) with the sample, the gate
marks and the time offset of a crossing. Stage 2 is one 23-bit add for the
long sum. The short sum takes the long sum at sample SHORT - 1. A tail
register takes the long sum at the sample before its start, is cleared at
the gate start for a tail starting at sample 0, and at the last sample takes
the long sum less its own value. Stage 2 also tracks the rise, with 9 P
formed from the peak, and the CFD crossing, whose lower sample is kept until
the crossing is found. A channel's samples are two cycles apart, so its sums
are written back before its next stage 1 reads them. The level product cf P
is formed once per pair in stage 1 and stored at the gate start. The finish
stage, three cycles after the readback presented the last long-gate sample,
shifts and saturates the sums, forms the 48-bit time base TS(n_t) + 2 o in
two halves from the crossing offset o (-PRE at the gate start, else the gate
position less PRE + 1, latched with the crossing) and
sends the CFD request, whose crossing samples are read from the channel's
registers in the request cycle. The energy multiplier then takes one gain bit
per cycle for 16 cycles. Its product stays in the channel's registers, so the
shift and clamp run in the cycle before the record and the offset and
saturation in the record cycle itself. A token pipeline carries each pulse's
channel to the record, whose time_stamp is {time base, q}. o is copied into
the channel's result holding at the finish and leaves with the record as
cfd_offset, because with a dead time equal to the long gate and a small PRE
the channel's next crossing comes before the record is presented. The two
channels of a pair finish on different cycles, so one record output per pair
is enough.

3.5 cm_time
-----------

cm_time holds the 13-bit cycle counter and the 48-bit timestamp. The carry
into the upper 32 bits of the timestamp is registered one edge ahead from the
lower 16 bits. sync_i and the sync value pass through the same two-flop path,
so the value loaded is the one seen at the sync edge. Each of the eight CFD
lanes does the first search step (k = 8) at its input and one further step per
stage, comparing cross-multiplied residuals in 27 bits.

3.6 Timing
----------

The timing rules of the pair datapath are given in the following table. A
request's level is cf P, below is a = v[m_c - 1] and above is b = v[m_c], in
the terms of the specification, section 7.2.

=====================  ========================================================
Signal                 Timing rule
=====================  ========================================================
time_all_cycle_o       k mod 8192 in the cycle ending with edge k, reset to 0
time_all_ts_o          TS(k) in the cycle ending with edge k, sync load as in
                       the specification, section 7.1 (SYNC_DELAY = 4)
time_front_ts_o[i]     TS(k - i) in the cycle ending with edge k, i = 0 to 3
                       (TS_HIST_DEPTH = 4)
time_feat_cfd_o        result valid CFD_LATENCY = 4 cycles after its request,
                       one request per cycle per lane
adc_pair_sample_o[p]   loaded at slot edge s with channel 2p (s even) or 2p+1
                       (s odd), seen in the cycle ending with edge s + 1
adc_regs_overrun_o,    one-cycle pulse per counted overrun or underrun
adc_regs_underrun_o
front_feat_trigger_o   presented at least 8 cycles before the readback stream
                       presents sample gate_start, which is within
                       80 - 2 PRE - 8 cycles of the pair stream presenting the
                       trigger sample
front_feat_gate_end_o  final pile-up result, presented at least 8 cycles before
                       the readback of the last long-gate sample
front_regs_trigger_o,  one-cycle pulse per counted trigger or loss
front_regs_loss_o
wbuf_feat_readback_o   in cycle c, the sample of the same channel READ_DELAY =
                       40 samples before the one on the pair stream in cycle c,
                       READ_DELAY_CYCLES = 80 cycles after it was live
wbuf_fab_data_o        word valid from the macro output WBUF_CAPTURE_LATENCY =
                       1 cycle after a read in a capture slot, which cm_fab
                       predicts from the pair stream without waiting on ready
                       (ready only marks the taking slot), registered only in
                       cm_fab
feat_arb_record_o      valid for one cycle, FEAT_LATENCY = 23 cycles after the
                       readback of the pulse's last long-gate sample
=====================  ========================================================

With these delays a pulse is held in cm_arb at t_h = s_t + 2 (LONG - PRE) +
FEATURE_BASE, where FEATURE_BASE = READ_DELAY_CYCLES - 2 + FEAT_LATENCY + 1 =
102 as in section 9.1 of the specification. cm_feat pads its pipeline to hold
FEAT_LATENCY.

4 Engine
========

4.1 cm_arb
----------

cm_arb has one holding slot per channel, loaded at the edge after the record
is presented, and frees it at the grant. The choice for edge t + 1 is made in
the cycle before it from the slots as they will stand after edge t, with the
slot granted at t removed, a slot loaded at t added and the pointer moved to
the granted channel. A pulse held at t can therefore issue at t + 1, which
keeps the wait within 16 T at T = 1. NUM_CHAN is 16 in cm_top and the unit
must also elaborate at 4 for the four-channel proofs.

Each slot also stores the bank of its pulse, decided at the hold from the
stamp and from regs_arb_bank_i as seen in the cycle of the hold. The bank is
the active bank, except while the old bank drains, when a pulse with
(stamp - swap_stamp) mod 8192 of 4096 or more takes the other bank. The rule
is exact because a held pulse has t_h - L < n_t <= t_h - 104, and cm_regs
shows the swap from edge e_s + 3 with swap_stamp = e_s mod 8192. While it
shows DRAINING every held pulse therefore lies less than 4,096 cycles from
e_s. One 13-bit subtraction per pair forms the bank, off the arbiter's path.

At the grant the granted slot's bank selects its tree count T_b from
regs_arb_global_i.tree_count. The select is a 16:1 mux on the registered
channel followed by a 2:1 mux of the two 7-bit counts, so the round robin
keeps its timing. The issue register holds the bank and the pulse's last
tree number T_b - 1 for the whole turn, and the next pulse issues at the edge
after that last tree, whatever its bank and T_b. The wait bound is that of
the specification at T_max (regs_arb_global_i.tree_max), and only the bound
checker reads T_max.

4.2 cm_tree
-----------

Level d holds 64 x 2^d node words of 25 bits at address {tree, path}, in one
RAM per model bank. Each level has four stages, which are listed below.

* In stage a the registered address reads the level's RAM of the tree's bank.
* Stage b selects the word of the tree's bank, decodes the node, selects the
  operands and shifts f_i by k.
* Stage c forms the radix-4 Booth partial products of f_j x c and the
  minuend in carry-save form, the first half of the 21 x 12 multiplier.
* Stage d resolves the sign of the 37-bit difference, takes the branch and
  forms the next address.

A threshold node runs through the multiplier with a constant of one. The
leaf pairs are read with the level-5 output, whose path above the last branch
bit is the pair address, and the leaf sum and the class decision follow. The
28 edges of ENGINE_DEPTH are the issue register of cm_tree (stage a of level
0), the 24 level stages, the leaf read, the leaf sum and the decision register.

Only the tree number, the bank, the path and the features travel down the
levels. The rest of the pulse (channel, stamp, time, crossing offset,
baseline, sequence, 105 bits) is
written into the record memory by the pulse's last tree and read one edge
before the decision. The write slot advances by one at each edge and the read
address trails it by ENGINE_DEPTH - 2 = 26, so a slot is rewritten only after
32 edges.

The two model banks have separate node RAMs at every level and separate
leaf-pair RAMs, each of the same shape as a single model's. A tree enters with
its bank (arb_tree_issue_i.bank), and only the RAM of that bank is read for
it. The bank then picks the RAM output with a 2:1 word multiplexer after the
macro read, in stage b of each level and before the leaf sum. cm_arb gives
every tree of a pulse the same bank. The items taken from the bank are listed
in the following table.

============================  ===================  ==============================
Item                          Taken at             Source
============================  ===================  ==============================
node word                     stage b, each level  node RAM of the bank
leaf pair                     leaf sum             leaf-pair RAM of the bank
starting scores               leaf sum, first      regs_tree_global_i.base_score
                              tree                 [bank][k], signed
model class count             leaf sum, decision   regs_tree_global_i.class_last
                                                   [bank], n_b - 1
class map                     class decision       regs_tree_global_i.class_map
                                                   [bank]
score threshold               class decision       regs_tree_channel_i[channel]
                                                   .score_threshold[bank], signed
record bank                   decision register    decision_t.bank
============================  ===================  ==============================

The leaf sum holds four 24-bit scores, one per model class, with one adder.
The first tree of a pulse loads every score from its bank's base scores and
adds its leaf to class 0. A 2-bit counter at the leaf sum gives each later
tree the class after the one before, wrapping after class_last, so a tree's
class is t mod n_b without a divider and without a field in the levels. The
adder's operand is picked by that counter through a 4:1 multiplexer, and its
sum is written to the tree's class only, so the late sum passes one
multiplexer before the register.

The class decision sits in the same stage as the released one-score compare.
Model class 0 wins exactly when s_0 - s_k - thr >= 0 for every active class k
(for n_b = 1 the test is s_0 - thr >= 0), and each test is a 3:2 row and the
sign of a 26-bit sum. These run beside the differences s_0 - s_k and the three
compares of s_1 to s_3 that pick the best other class. The best class then
selects the margin m from the differences and, when class 0 loses, names the
winner, which the bank's class map turns into the decision class after the
saturated and pile-up rules. Each stage holds one carry chain, and the
decision path is the record read, the threshold multiplexer, the 26-bit sign
and the map. The decision register carries the winner in
decision_t.model_class and m in decision_t.score.

A model window word h below 63 maps to level floor(log2(h + 1)) and path
h + 1 - 2^level, and words 64 to 95 are the leaf pairs. An access reaches only
the RAM of regs_tree_model_i.bank. Its address is multiplexed into that
RAM's single port after the stage a register, and the engine is never stalled
for it. This relies on
cm_regs, which while the block is not idle lets the window reach only a
STANDBY bank, whose RAMs no tree reads (Comrie-PSD Interface Specification,
section 17.6). cm_tree_checker asserts that a window access and an engine
read never meet on one RAM in one cycle.

4.3 cm_rel
----------

cm_rel keeps a queue of 8 entries {13-bit release time, class} per channel.
The release time and the late check are formed in the cycle after the
decision register was loaded, so the lead is measured from that edge. A queue
head is compared with the next edge, and its strobe flop is loaded one edge
before the release edge. A full queue cannot occur under the dead time of the
specification, and a bound checker asserts against it.

Beside each queued decision cm_rel keeps its fine field f = {o, q}, which is
16 o + q, for cm_tof. The fields of a channel's two oldest entries are held
in flops and the rest in one 128 x 10 RAM at {channel, slot}, a
fakeregfile_128x64 forced by the wrapper's FORCE_MACRO. Where a push goes is
decided by the count left after a pop at the same edge: to the head at 0, to
the second flop at 1, and to the RAM at the channel's write slot otherwise,
so a decision that arrives as a pop empties the second flop goes straight
into it. A pop moves the second field to the head and, at a count of three
or more, requests a refill of the second from the RAM. A round-robin arbiter
reads one refill per edge, a request raised at an edge included, and sixteen
requests of one edge are written by sixteen edges later (REFILL_BOUND).
Two releases of one channel are at least 17 edges apart, so no channel pops
while its refill waits, which the checker asserts. A channel never holds
more than QUEUE_DEPTH - 1 unread words, so the write slot never reaches the
slot being read. rel_tof_fine_o is loaded with the head field at the pop
edge, with the strobe flop, so it is always the released decision's own.

4.4 Timing
----------

The timing rules of the engine are given in the following table, where t_h,
t_i, t_d and t_r are the edges of the specification, sections 9 and 10.

=======================  ======================================================
Signal                   Timing rule
=======================  ======================================================
holding slot             loaded at t_h, the edge after the record is presented
arb_tree_issue_o         first tree (first = 1) loaded at t_i >= t_h +
                         ARB_ELIGIBLE (1) when the engine is free, trees 1 to
                         T_b - 1 at the following edges, last = 1 on tree
                         T_b - 1, the slot's bank on every tree, no idle edge
                         while a pulse is eligible
arb_regs_stat_o          issue with each tree, grant with the first tree and
                         wait_cycles = t_i - t_h
tree_all_decision_o      loaded at t_d = t_i + T_b - 1 + ENGINE_DEPTH (28),
                         valid for one cycle
tree_regs_model_ready_o  one-cycle pulse with the read data, three edges after
                         the request
rel_out_*_o              strobe flop loaded at t_r - 1, seen high at edge t_r
                         only, t_r = stamp + L modulo 8192
rel_regs_late_o          one-cycle pulse when (t_r - t_d) mod 8192 is below
                         RELEASE_SETUP (3) or above 4095, and the decision is
                         not queued
=======================  ======================================================

5 Host side
===========

5.1 cm_regs
-----------

cm_regs holds the address decode, the write checks and the read multiplexer
of the pages, and it is built around the sub-modules below.

* cm_regs_apb sequences APB4 transfers and sends the one-cycle model,
  histogram, analyzer and time-of-flight requests, with PREADY low until the
  answer.
* cm_regs_global holds the global registers, STATUS.IDLE, the interrupt
  status and enables, the global read-back and the write checks of the
  global page.
* cm_regs_global_counters holds the engine, release, fabric and histogram
  counters, each a cm_regs_counter.
* cm_regs_channel (16) holds a channel's configuration, its score threshold
  for each bank and its trigger, loss, overrun and underrun counters.
* cm_regs_ring (2) holds a ring's registers and its drop counter.
* cm_regs_calc computes L_min and the effective dead times at T = T_max, one
  channel per cycle. A TREE_MAX write starts it, and a MODEL write does not,
  because T_b never changes L_min.
* cm_regs_bank holds TREE_MAX, BANK_SEL, the tree count and base score of
  each bank, the swap time and ARM, the swap compare, the bank states and the
  drain counter.
* cm_regs_msr holds the analyzer registers of section 18.5 of the
  specification, their refusal rules, the command pulses and the snapshot of
  the analyzer window.
* cm_regs_tof holds the time-of-flight registers of section 19.5, their
  refusal rules and the clear and run-start pulses. It checks a write
  against tof_regs_status_i as the analyzer's are checked, so against the
  state of edge x - 2, and loads the pulses at the completion edge x. A bin
  read sends one request to cm_tof and holds PREADY low until the answer.

A register write takes effect at the completion edge of its transfer. A TS_LO
read returns the live lower half at the edge that keeps the upper half for
the TS_HI read.

Every transfer is checked once, in the check cycle of cm_regs_apb, against
STATUS.IDLE, the bank states and ARM of that cycle. No other transfer
can arm a swap in between, so a page write found allowed is still allowed
when it commits. Every model page access, the window requests sent to
cm_tree included, reaches the bank of BANK_SEL.SEL. A window read checked at
the edge at which a swap fires is refused, so that no window access reaches a
bank after it has turned active.

An analyzer write is checked against busy of msr_regs_status_i as it arrives
in the check cycle, with no register on the way. That cycle ends with edge
x - 1 of a transfer that completes at x, and the status then shows the state
of edge x - 2. Because transfers are serial, no other command can make the
analyzer busy between the check and the completion, so cm_msr never receives
a START or CLEAR while busy.

A read of a low word of the analyzer window (0x0800 + 8 r) sends
regs_msr_read_o the cycle after its check and waits in its own sequencer state
for the response. It returns bits 31:0 and loads bits 47:32 into the snapshot
register, which a read of any high word returns without a request. The
snapshot is 0 after reset. Writes to the window are refused as writes to
read-only registers, and the aligned addresses from 0x0C28 to 0x0FFF are
unmapped.

The swap test (TS(e) - S) mod 2^48 < 2^47 is the sign of a 48-bit
difference. It is split at bit 24 to keep every stage within a 24-bit carry
chain, as listed below.

=====  ========  =============================================================
Stage  Edge      Registered
=====  ========  =============================================================
1      e         armed(e), the borrow of the low halves of TS(e) - S, and the
                 sign of the high-half difference for a borrow of 0 and of 1
2      e + 1     match(e), formed from armed(e) and the sign picked by the
                 borrow
fire   e + 2     active bank flipped, ARM cleared, DRAINING set, swap_stamp
                 loaded with the cycle counter minus 2, drain counter loaded
                 with L, both stages cleared
=====  ========  =============================================================

armed(e) is the ARM flop in the cycle ending at edge e. Clearing both stages
at the fire drops the later matches of a swap time that has already passed.
A disarm write completing at edge x clears the ARM flop at x + 1, so edge
x + 1 is still compared. SWAP_CTRL.ARM reads as the OR of the ARM flop, the
stage 2 match and the stage 1 result, which keeps it at 1 until e_s + 2 when
a disarm came too late to cancel. An ARM = 1 write sets the flop only when
ARM reads 0 at its completion edge and the other bank is STANDBY, because a
write accepted while ARM reads 1 can complete just after the swap.

The drain counter counts down once per edge while DRAINING. DRAINING ends at
the edge at which the counter reads 1, or at which the registered STATUS.IDLE
reads 1, and BANK_DRAINED is raised at that edge.

5.2 cm_fab, cm_hist and cm_dma
------------------------------

cm_fab decodes each decision through the channel's sink table in its arrival
cycle. Its event queue is built in flops, because the formatter reads the
8 x 293-bit head directly. A record whose bank differs from
regs_fab_hist_bank_i (HIST_CTRL.BANK) is not routed to the histogram queue,
so it is neither binned nor counted in FAB_DROP_HIST. The event and waveform
sinks take the records of both banks, and cm_fab_wave copies the record's
bank into the waveform header.

cm_hist takes hits only in write-slot cycles. Its three-stage binning
pipeline then lands each RAM read in a read-slot cycle, and the update of the
bin is written in the write slot three cycles after its read. An update still
pending for the same bin is forwarded in place of the RAM data, so
back-to-back hits on one bin are all counted. The sweep writes its first bin
only when the binning pipeline and the update register are empty, and a hit
that arrives with the clear request or during the sweep is dropped. A hit
taken before the request therefore writes its bin before the sweep reaches
it, and the sweep clears it. A clear request during a sweep restarts it from
bin 0. A host read is served in the first cycle that no hit or sweep uses the
RAM.

cm_dma_format turns a decision record into the five words of section 12.1 of
the specification and keeps it at the head of the fabric queue until its last
word is taken. Each cm_dma_ring places words at its split pointer and ends a
burst on the entry's last word, the sixteenth beat, the end of a 4 KB page or
the ring end. A burst is requested only when its last word is queued, so its W
beats are not held up. The used space is staged over three cycles, and the
bytes of accepted entries count as in flight until the staged space catches up,
which keeps free space from being overstated. A restart is taken only by a ring
that is stopped or has been disabled since its last restart. The split address
and the room to the ring end after a restart are added in two register stages,
low half first, and loaded two cycles after the restart, before the space
check lets the first entry in.

A disabled ring goes on taking and writing the words of an entry it has
accepted, and reports DRAINING until the entry's last word, so a restart
cannot cut it. A stopped ring takes the rest of the entry and discards it.
A restart in the middle of that entry moves the splitter to its drop state,
which discards words up to the entry's last word, so only a first word can
start an entry after the restart. The entry was counted among the stop's
drops and is not counted again.

cm_dma_axi arbitrates AW between the rings by burst and spends a turn when a
burst is taken into its two-entry AW output buffer. Each ring reports, from a
flop, that it has an entry in delivery (a first word waiting at an open ring,
an accepted entry still being split, or a burst not yet taken), and it never
does while stopped. While the waveform ring reports it, the event ring's
request is masked after one take until the waveform ring's next take, which
keeps the drain of a staged entry within 110 cycles. W beats pass through a
two-entry output buffer as well, so AWREADY and WREADY only move data between
the output registers and no ring state depends on them in the same cycle. An
order queue of 16 bursts sets the W order, and responses are registered before
they reach the rings.

A ring counts as busy from the take of a burst into the AXI port until its
response has been passed back, and while any W beat of a taken burst is owed,
whether the ring runs, is stopped or is disabled. STATUS.IDLE is therefore
never set while a burst waits for its AW, W or B handshake. cm_regs refuses
RING_CTRL.ENABLE = 1 while the ring reports DRAINING, and DRAINING covers the
same bursts, so a restart never finds a response of an earlier burst still to
come.

5.3 Waveform capture
--------------------

cm_fab_wave holds the capture requests and reads their windows, and
cm_fab_stage holds the staging buffer. A request is 129 bits (the header
fields of section 11.2 of the specification, CAPTURE_LEN and the stamp) and
waits in a flop FIFO of 8 until it is served or dropped. A routed record is
registered with its capture length for one cycle before it enters the FIFO.
Only the head is evaluated, and its result is used once it has been head for
8 cycles.

The window's place in the pair buffer is computed from the stamp, the
channel's PRE and the pair stream, so the pulse context through cm_arb and
cm_tree carries no extra field. In the cycle ending with edge k the pair
stream shows the sample taken at slot edge k - 1 with its buffer index i, and
the head's channel c is shown every second cycle. The trigger sample was taken
at the first slot edge of c after its stamp, and the gate start 2 PRE cycles
earlier. The head is evaluated in the seven register stages listed below.

0. The head's channel, stamp and CAPTURE_LEN are registered.
1. PRE of channel c, the trigger's slot edge s_t = stamp + 1 + a, where
   a = 1 when stamp and c have the same parity and 0 otherwise, and the pair
   stream of pair c / 2 with k - 1 are registered.
2. The gate start's slot edge s_g = s_t - 2 PRE is formed (13 bits).
3. In a cycle that shows channel c, the distance D = ((k - 1 - s_g) mod 8192)
   / 2 in samples and the index i are registered.
4. The gate start's index i - D modulo 1024 gives the first word
   (i - D) / 4 and the start lane l = (i - D) mod 4.
5. The reach r = D + l counts the samples from lane 0 of the first word to
   the live sample, and the span (l + N - 1) OR 3 from there to lane 3 of the
   last word. The reader takes (l + N - 1) / 4 + 1 words.
6. The window is complete when r >= span, and late when r >= 979 or the
   channel is not enabled.

The first word is rewritten when the sample 4 x 256 + 3 places after its
lane 0 is written, and a served window is read within WAVE_READ_BOUND = 96
cycles of the live sample its decision used, so the late limit is
1027 - 96 / 2 = 979. A late head is dropped at once, without waiting for the
reader or the staging buffer, so a head leaves at most 1,966 cycles after
its own gate start. A request can still reach the head older than that,
because requests are in record order and a request ahead of it can have a
later gate start. For requests X ahead of A, t_i(X) < t_i(A) gives

    s_g(X) - s_g(A) < 2 (LONG(A) - LONG(X)) + 15 T + max(T - 1, 1)

with T = T_max, because records leave the engine in issue order whatever
their banks. This is at most 2 (255 - 1) + 1,023 = 1,531 cycles at
T_max = 64. A request is therefore at most 1,531 + 1,966 = 3,497 cycles past
its gate start when it reaches the head (channel A with LONG = 255 and
PRE = 0 behind channel B with LONG = 1 while the head waits for a staging
slot), and it is dropped as late within its 8-cycle evaluation. The 13-bit cycle difference of stage 3 holds
8,191 cycles, so it never wraps.

A complete head is served when the reader is idle and the staging slot to be
filled is free. The reader then asks the pair buffer for one word in every
capture slot of the channel's macro. It predicts the slots from the pair
stream a cycle ahead (the macro is written in the cycle that shows the
channel's lane 3 and read for the feature stream in the next), so the take
does not wait on the pair buffer's ready. Each word
comes from the macro output in the next cycle and is registered in cm_fab,
so no pair holds a copy of it. Sample word j is formed from lanes l to 3 of
buffer word j and lanes 0 to l - 1 of buffer word j + 1 when that word
returns, and the last one is formed after the last return when the window
ends in its own buffer word. Lanes past sample N - 1 are cleared, and each
sample word is written to the staging RAM at the slot's base plus j.

The staging buffer has two slots of 64 sample words in one 128 x 64
one-read one-write RAM, with each slot's header fields in flops. Slots are
filled and drained in turn. A slot is drained only after its capture is
complete. Its two header words and then its sample words are issued one per
cycle into an output queue of four words, counting the word issued in the
previous cycle, so AXI backpressure reaches no further than the issue. The
slot is freed when its last sample word is issued. cm_fab reports busy while
a request waits, a capture is read, a slot is full or the output queue holds
a word.

5.4 Timing
----------

The timing rules of the host side are given in the following table.

=====================  ========================================================
Signal                 Timing rule
=====================  ========================================================
run                    loaded at the completion edge of the CTRL write
fab_regs_drop_*_o      one-cycle pulse per copy that found its queue full, and
                       for the waveform sink per late request, which leaves in
                       the first cycle without a full-queue drop
fab_hist_hit_o         accepted by cm_hist at most once every second cycle
hist_regs_clearing_o   high for the 4096-cycle sweep after reset and after a
                       regs_hist_clear_i pulse, hits then dropped with a
                       hist_regs_drop_o pulse
hist_regs_rdata_o      valid within 16 cycles of the regs_hist_read_i pulse
regs_dma_restart_i     one-cycle pulse per accepted RING_CTRL.ENABLE = 1 write,
                       bit 0 event ring and bit 1 waveform ring
dma_regs_*_event_o     one-cycle drop pulse per dropped entry, error pulse with
                       its response, watermark as a level
STATUS.CALC_BUSY       set for at most 40 cycles while L_min and the dead
                       times are computed, LATENCY and CTRL writes wait with
                       PREADY low
regs_arb_bank_o        active, draining and swap_stamp loaded at e_s + 2 and
                       seen from e_s + 3, draining cleared at e_s + L + 2 or
                       at an edge at which STATUS.IDLE reads 1
regs_fab_hist_bank_o   HIST_CTRL.BANK, loaded at the completion edge
regs_tree_model_o      bank is BANK_SEL.SEL at the check of the transfer
regs_msr_cfg_o         loaded at the completion edge of an accepted write, and
                       written only while the analyzer is not busy
regs_msr_command_o     one-cycle pulse registered at the completion edge x of an
                       accepted MSR_CTRL write, sampled by cm_msr at x + 1
regs_msr_read_o        one-cycle request in the cycle after the check of a
                       low-word read, PREADY low until msr_regs_rdata_i.valid
msr_regs_status_i      busy checked as it arrives in the cycle ending with edge
                       x - 1, which shows the state of edge x - 2
IRQ_STATUS.MSR_DONE    set at edge u + 49, the edge that samples done_event
=====================  ========================================================

5.5 cm_msr
----------

cm_msr is the multiplicity analyzer of section 18 of the specification. It
takes the four strobe vectors of cm_rel as they leave cm_top, its
configuration and one-cycle commands from cm_regs, and the timestamp of
cm_time. Its ports are listed in the following table. The parameter NUM_CHAN
(16) sets the width of the strobe vectors, and HISTORY_WORDS (2,048) the depth
of the history RAM, which the proofs reduce.

=====================  =====  ==================================================
Port                   Dir    Meaning
=====================  =====  ==================================================
rel_msr_neutron_i      in     neutron strobes, one bit per channel
rel_msr_gamma_i        in     gamma strobes
rel_msr_pileup_i       in     pile-up strobes
rel_msr_saturated_i    in     saturated strobes
time_msr_ts_i          in     timestamp TS(k) in the cycle ending with edge k
regs_msr_cfg_i         in     masks, P, G, D and count time, constant while busy
regs_msr_command_i     in     start, stop and clear pulses
regs_msr_read_i        in     one-cycle read request of result r
msr_regs_rdata_o       out    one-cycle read response with the 48-bit value
msr_regs_status_o      out    state, DONE, SATURATED and the run-end pulse
=====================  =====  ==================================================

The strobes sampled at edge k are those driven at edge k, and a command
sampled at edge k acts at edge k, so a START write that completes at edge x
reaches cm_msr at n0 = x + 1. msr_regs_status_o in the cycle ending with edge
k + 1 shows the state of edge k, and done_event is high in the cycle after
the edge u + 48 at which a run becomes IDLE. cm_regs checks a write against
busy in the cycle ending with edge x - 1 of a transfer that completes at x,
so against the state of edge x - 2. A read request is answered within 24
cycles while no update uses the bins, and waits for such cycles otherwise.
cm_regs never gives a start or clear while busy, and a command given then is
ignored.

The selected strobes of edge n are registered at edge n with the state of
edge n, and a two-stage popcount (groups of four channels, then their sum)
gives e(n), which enters the history at edge n + 2. One state register and
one phase counter hold the run. The counter times the 80 edges of a clear,
the D + G edges of the fill and the 48 edges of the drain. The count time is
loaded into a 48-bit down counter at the start, so the end of the count
compares a register with zero, and START_TS takes time_msr_ts_i at edge c0.

cm_msr_history keeps the history in one HISTORY_WORDS x 35 cm_ram_1rw, seven
counts of 5 bits to a word. Its seven-cycle frame restarts with each run, and
slot s of the frame presents edge 7w + s of the run. Word w is written in
slot 6, with the count of that edge taken from the input, tap t reads in slot
t, and slots 4 and 5 are spare, so the RAM never sees two requests in one
cycle.

The four taps sit at lags Delta + P, Delta + P + G, Delta + D and Delta + D
+ G, with Delta = 16. The lags are formed at the start of the run and load a
countdown in each tap. A tap reads one word per frame into a two-word buffer
from 8 edges (one frame plus the read latency) before its lag has elapsed, and
gives one count per cycle from the lag on, and 0 before it. The buffer is a
prefetch word and an output word that shifts out one count per cycle and
takes the next word at each word boundary, straight from the RAM when the
word returns in that cycle. Its read address
starts at word 0 and steps as the write address does. Word w is written in
cycle 7w + 6 of the run and first read at cycle 7w + Delta - 8 or later, so
Delta must be at least 15, two words plus the read latency. The value 16
leaves one cycle of slack. No tap reads a word from an earlier run, and a
word is read before it is overwritten for lags up to 7 HISTORY_WORDS + 7
edges, which covers the deepest lag of 12,302. A proof at a reduced
HISTORY_WORDS must keep Delta + D + G within that bound.

The trigger line delays e(n) and its counted flag by Delta, so the taps give
e(n - P), e(n - P - G), e(n - D) and e(n - D - G) in the cycle in which the
line gives edge n. window_ra_q and window_a_q add the first tap of their gate
and subtract the second. They are cleared at the start of a run, and from
then until the run is IDLE they hold the gate sums of the edge in trigger_q,
with the edges before n0 taken as 0. The next stage forms R+A (one less when
P = 0 and the edge has events), A and the bin indices clamped at 63. The
arrays are given the update of a counted edge with events, and the totals
that of every counted edge.

The pipeline stages of edge n are listed in the following table. The update
of edge n is sampled by the arrays and totals at n + 21, written to the
arrays by n + 25 and in the totals by n + 24, inside the 48-edge drain and
well inside the bound on a read made while a run is in progress.

=====================  ========================================================
Register               Contents, loaded at the edge given
=====================  ========================================================
event_q                selected strobes of edge n, at n
edge_q                 e(n) and its counted flag, at n + 2
trigger_line_q         edge n in stage i, at n + 3 + i (i = 0 to Delta - 1)
trigger_q              edge n, at n + Delta + 3
window_ra_q            R+A gate sum of edge n, at n + Delta + 3
window_a_q             A gate sum of edge n, at n + Delta + 3
update_q               events and multiplicities of edge n, at n + Delta + 4
bin_ra_q, bin_a_q      bin indices of edge n, at n + Delta + 4
=====================  ========================================================

A read of a bin goes to its array in the cycle of the request, and the
array's response is registered once more. Totals and START_TS, and every bin
and total while CLEARING (which reads 0), are answered in the cycle after the
request.

Each histogram is a cm_bin_array, a read-modify-write pipeline of three
stages around its cm_ram_1r1w, which cm_tof also uses. The stages of an update sampled at edge k are listed
in the following table.

=====================  ========================================================
Register               Contents, loaded at the edge given
=====================  ========================================================
read_q                 bin, events and forwarded events, at k (RAM read at k)
add_q, word_q          addend and the RAM word, at k + 1
write_q                saturated sum, at k + 2 (RAM write at k + 3)
=====================  ========================================================

The word read for an update lacks the updates of the three edges before it.
Instead of a 48-bit sum, each of them that hits the same bin adds its events
to the update's addend, which is 7 bits wide. The update of the third edge
before has left the pipeline by the add stage, so it is matched as the update
enters. Because every addend is positive, one clamp of the merged sum gives
the same value and saturation as separate adds. An update without events is
dropped at the input, because the carry of an earlier clamp on its bin would
otherwise flag it. After reset or clear_i the sweep waits until the pipeline
is empty and then writes 0 to one bin per cycle for 64 cycles.

cm_msr holds the one waiting host read and offers it to its array, which
takes it (read_taken_o) in the first cycle after the request in which no
update enters. Its RAM word is loaded into word_q, which no update needs at
that edge, and rdata_valid_o is high while word_q drives it on rdata_o. A read
sampled at edge j is answered at edge j + 3 at the earliest, and the value
answered at edge r holds every update sampled up to edge r - 6 and none after
it.

cm_msr_totals registers the products of e(n) with R+A(n) and A(n), 21 bits
each, at the edge that samples the update, and total_q takes the four
saturating sums at the next edge. A clear zeroes total_q and drops the update
in flight. Every 48-bit add starts from registers and ends in one, and the
products take a cycle of their own.

5.6 cm_tof
----------

cm_tof is the time-of-flight unit of section 19 of the specification. It
takes the four strobe vectors and the fine fields of cm_rel as they leave
cm_top, the 13-bit release counter of cm_time, and its configuration and
one-cycle commands from cm_regs. Its ports are listed in the following table.

=====================  =====  ==================================================
Port                   Dir    Meaning
=====================  =====  ==================================================
rel_tof_neutron_i      in     neutron strobes, one bit per channel
rel_tof_gamma_i        in     gamma strobes
rel_tof_pileup_i       in     pile-up strobes
rel_tof_saturated_i    in     saturated strobes
rel_tof_fine_i         in     fine field f = 16 o + q of each strobe's pulse
time_tof_cycle_i       in     release counter, one more at every edge
regs_tof_cfg_i         in     ENABLE and the eight slots, constant while busy
regs_tof_command_i     in     clear and run-start pulses
regs_tof_read_i        in     one-cycle read request of a bin of a slot
tof_regs_rdata_o       out    one-cycle read response with the 32-bit bin
tof_regs_status_o      out    state and SATURATED
=====================  =====  ==================================================

The strobes and fields sampled at edge n are those driven at edge n, and a
command or configuration change written at edge x is sampled at x + 1.
tof_regs_status_o in the cycle ending with edge k + 1 shows the state of
edge k. One state register and one phase counter hold the unit in IDLE,
CLEARING, PAIRING or DRAINING. The counter times the 136 edges of a clear
and the 16 edges of the drain, and its reset value stands for the edge before
edge 0, so the reset sweep covers edges 0 to 135 as a commanded one covers
x + 1 to x + 136. ENABLE moves IDLE to PAIRING at the edge that samples it,
and the strobes of that edge are masked with the next state, so the first
events are those of x + 1 and the last those of y.

Each slot is a cm_tof_slot with a pipeline of its own, so no slot waits for
another and no pair is dropped. cm_rel registers its strobes and fields, so a
slot selects its start and stop events straight from the ports (a 16-way
select by channel, the class masks and the slot enable) into its own
registers, and only the release counter and a flush flag are registered once
for all slots. The flush flag is set at an edge that is not PAIRING or that
takes a run start, and it voids the stored events, so no pair spans a
pairing start or a run start. The stages of an event at edge n are listed in
the following table.

=====================  ========================================================
Register               Contents, loaded at the edge given
=====================  ========================================================
start_q, stop_q        selected events and their fine fields, at n
cycle_q, fresh_q       release counter and flush flag, at n
last_start/stop_q      last start and stop events (release count and fine
                       field), at n + 1
update_q, bin_q        pair in the window and its bin, at n + 1
bin array              RAM read at n + 2, sum at n + 4, RAM write at n + 5
=====================  ========================================================

A stored event is its 13-bit release count and its 10-bit fine field, and c
is never formed on its own. The pair stage forms T - T0 = 8 (r_b - r_a) +
f_b - f_a - T0 modulo 2^16 in one sum. Both events are younger than the drop
age, so the true value lies in -33,639 to 33,767 units, and a negative value
reads as 31,897 or more. A window is at most 2^14 units wide, so the window
test, which masks bits 7 + w and up, is exact, and the bin is (T - T0) >> w.
A stored event is dropped when its count equals the current count minus
TOF_DROP_AGE (2,112), because no pair with an older event can fall inside a
window and a 16-bit time would alias past 4,096 edges. The drop is not seen
at the registers.

Each slot's bins are a cm_bin_array of 128 x 32 that adds one per update,
with the forwarding and saturation of section 5.5. The last update of a
pairing period is written at y + 5, inside the drain, and the saturation
pulse of a pair at n + 4 sets SATURATED at n + 5. A clear writes the 128
bins of all eight arrays in parallel at edges x + 3 to x + 130. A bin read is
held at the unit's top and taken by its slot's array in the first cycle
without an update there, and it is answered at t + 3 after the request at t
when the array is free. A read while CLEARING is answered with 0 at t + 1.
A read holds every pair whose bin was written before its RAM read, about six
edges before the response.

5.7 cm_gain
-----------

cm_gain is the gain tracking loop of section 20 of the specification. The
engine presents at most one decision per edge, so one pipeline serves all
channels, in any order of channels and with one channel at adjacent edges.
Each channel holds a 16-bit live gain G and a 16-bit signed accumulator A in
flops, reset to 256 and 0. Its ports are listed in the following table.

=====================  =====  ==================================================
Port                   Dir    Meaning
=====================  =====  ==================================================
tree_gain_decision_i   in     decision record of cm_tree, loaded at t_d
regs_gain_base_i       in     G_0 of each channel (CH_ENERGY.GAIN)
regs_gain_cfg_i        in     enable mask, E_c, H, a, b, K, S and M, constant
                              while busy
regs_gain_command_i    in     one-cycle reload and clear masks
gain_all_gain_o        out    live gains from their flops, to cm_feat through
                              cm_top and to cm_regs
gain_regs_accum_o      out    accumulators from their flops
gain_regs_limit_o      out    one-cycle pulse of a channel whose step was cut
                              short or stopped by a bound
gain_regs_busy_o       out    a record at the input, or a counted decision
                              before the edge after its gain write
=====================  =====  ==================================================

Stage 0 is the decision register of cm_tree. cm_gain uses its valid bit,
channel, class and energy E (feature 6) directly and has no input register,
because one would move the accumulator and gain writes an edge past the read
and load edges of section 20.2 of the specification. The stage 1 logic
therefore starts at the port and has its 1,500 ps. The stages of a decision
loaded at t_d are listed in the following table.

=========  =========  =========================================================
Stage      Edge       Contents and action
=========  =========  =========================================================
0          t_d        valid, channel, class and E of the record, in cm_tree
1          t_d + 1    count bit (gamma, channel enabled, E in a window), the
                      channel, the addend (a or -b), the addend less K and plus
                      K, and the bounds L_G and U_G from G_0 and M
2          t_d + 2    A read and written, up or down step, channel and bounds
3          t_d + 3    G read and written, limit pulse
=========  =========  =========================================================

Stage 1 compares E with E_c - H, E_c and E_c + H, each formed from the
settings at full width, and forms the two K-corrected addends from the
settings of the selected window. The bounds take G_0 of the channel by a
16-way select and saturate at 0 and 65,535. Stage 2 reads A of its channel
by a 16-way select and forms A plus each of the three addends in parallel.
It steps up when A + addend - K is not negative, steps down when
A + addend + K is zero or negative, and writes the matching sum back in the
same stage. Stage 3 likewise reads G, forms G + S and G - S, clamps the
result to the bound, leaves G where it is when it already lies at or beyond
the bound of the step, and loads the limit pulse of a step cut short or
stopped. Each state is read and written in one stage, so a decision of the
same channel at the next edge reads the value just written and nothing is
forwarded.

The port timing is given in the following table.

=====================  ========================================================
Signal                 Timing rule
=====================  ========================================================
tree_gain_decision_i   taken at t_d + 1
gain_regs_accum_o      written at t_d + 2, so sampled with the decision from
                       t_d + 3
gain_all_gain_o        written at t_d + 3, so an energy multiplier that loads
                       its gain at edge x >= t_d + 4 takes the new value
                       (G_1 = 4)
gain_regs_limit_o      loaded at t_d + 3, high when sampled at t_d + 4 only
gain_regs_busy_o       high when sampled at t_d + 1, and for a counted
                       decision up to t_d + 4
regs_gain_command_i    loaded by cm_regs at the completion edge x of the
                       write, and G and A written at x + 1
=====================  ========================================================

cm_feat loads a pulse's gain into its serial multiplier at t_h - 20
(GAIN_LOAD). cm_regs samples its read data two edges before a transfer
completes and sets a channel's limit flag from the pulse at t_d + 4, which
gives the read edges of section 20.2 of the specification.

A reload loads G with G_0 and clears A, and a clear clears A alone. Both
come only while STATUS.IDLE is set, and gain_regs_busy_o counts toward IDLE
from the edge at which the record is presented to the edge after the gain
write, so a command never meets a decision in the pipeline. A command would
win over an update of the same edge, and the checker asserts that none
meets one. G_0 and the settings are also written only while idle, so the
addends and bounds formed in stage 1 still hold in stages 2 and 3.

cm_gain must stay under 4,500 cells. It synthesizes to 3,704 cells at the
slow corner, of which 649 are flops (512 of state, 16 limit pulses and the
stage registers), and uses no macro. The worst setup slack before placement
is 190 ps, on the window compare from the energy port to the stage 1
addends, and the accumulator path (the 16-way select of A, the 18-bit adds
and the K compare) has 214 ps, both above the 10% margin of 188 ps.

6 Memories
==========

Every RAM is a cm_ram_1rw or cm_ram_1r1w wrapper with a read latency of one
edge, modelled in rtl/sim for simulation. On ASAP7 the wrapper takes from its
table of fakeram (single-port) or fakeregfile (one-read one-write) macros the
shape with the smallest total outline, each macro with a 4 um placement halo,
and tiles it in depth and width up to 16 macros. An array of at most 4096 bits
that would fill less than half of its macros is built in flops, which applies
to no instance here except the fine store of cm_rel, whose wrapper is told
to build it in a macro (FORCE_MACRO), because 1,280 flops behind a 128:1 read
multiplexer would cost some 4,000 cells. The instances are listed in the
following table.

==========================  ======  =============  ====================  ======
Instance                    Count   Depth x width  Macro                 Tiles
==========================  ======  =============  ====================  ======
cm_wbuf u_ram               16      256 x 64       fakeram_256x64        1
cm_tree level 0 u_nodes     2       64 x 25        fakeram7_64x25        1
cm_tree level 1 u_nodes     2       128 x 25       fakeram7_64x25        2
cm_tree level 2 u_nodes     2       256 x 25       fakeram7_256x32       1
cm_tree level 3 u_nodes     2       512 x 25       fakeram7_256x32       2
cm_tree level 4 u_nodes     2       1024 x 25      fakeram7_256x32       4
cm_tree level 5 u_nodes     2       2048 x 25      fakeram7_2048x39      1
cm_tree u_leaves            2       2048 x 32      fakeram7_2048x39      1
cm_tree u_records           1       32 x 105       fakeregfile_32x46     3
cm_hist u_bins              1       4096 x 24      fakeram7_2048x39      2
cm_fab_stage u_samples      1       128 x 64       fakeregfile_128x64    1
cm_msr_history u_ram        1       2048 x 35      fakeram7_2048x39      1
cm_msr u_bins_* u_ram       2       64 x 48        fakeregfile_64x64     1
cm_rel u_fine_ram           1       128 x 10       fakeregfile_128x64    1
cm_tof_slot u_bins u_ram    8       128 x 32       fakeregfile_128x64    1
==========================  ======  =============  ====================  ======

The tree instances are counted once per model bank. The design uses 58
macros in all. The FIFOs of cm_fab, cm_rel and cm_dma
are cm_fifo instances in flops.

7 Assertions
============

The checkers of dv/checkers are bound to their units and compiled into the
testbench builds. What each one checks is listed in the following table.

=====================  ========================================================
Checker                Checks
=====================  ========================================================
cm_adc_checker         slot pairing, sample ages, repeats and loss pulses
cm_front_checker       trigger rules, seed, gate ends and trigger event bound,
                       rising edges of both kinds rebuilt from the sample
                       stream, pile-up flag of each gate, dead-period losses,
                       re-arm timeout against the value read at each sample
cm_wbuf_checker        slot frame, 80-cycle readback, capture latency, words
cm_feat_checker        contexts, gate start, record latency, CFD round trip,
                       rebuilt stamps and sequence numbers against the
                       triggers, time base equal to TS(n_t) + 2 o and o in
                       its range
cm_time_checker        counter, timestamp, sync load, taps and CFD fractions
cm_arb_checker         slot ownership, grants, bank of each held pulse, turns
                       of exactly T_b trees of the issued bank, wait bound at
                       T_max
cm_tree_checker        decision order, depth and bank, one bank per pulse, no
                       window access and engine read on one RAM in one cycle
cm_rel_checker         no late decision (ALLOW_LATE lifts this in the unit
                       bench of cm_rel, which drives late decisions), no full
                       queue, one strobe at a time, no pop while the
                       channel's refill waits, the refill bound, one source
                       for the second field, every RAM word written before
                       its one refill and never overwritten unread
cm_rel_fine_checker    every field presented with a strobe equal to the one
                       pushed with its decision, none lost or duplicated
cm_fab_checker         sink decode, histogram bank filter, occupancy, one drop
                       per refused copy
cm_fab_wave_checker    request order, window reads complete and not rewritten,
                       staged words against the live stream, entry framing
                       and header bank,
                       staging overflow, turns, drop count, head age
cm_hist_checker        RAM schedule, bin counts, clear sweep, 16-cycle reads,
                       no update after the sweep of its bin
cm_dma_checker         AXI4 rules, burst shape and range, W order, pointers,
                       quiet bus when not busy, no response across a restart,
                       event bursts paced against waveform delivery
cm_dma_ring_checker    entry lengths, queue overflow, stop and accounting,
                       nothing pending at a restart, entry held by a disable,
                       entry tail discarded across a restart
cm_regs_checker        APB4 protocol, transfer bound, windows, 40-cycle calc,
                       one active bank, swap edge against a 48-bit compare,
                       drain length, tree counts within T_max, page writes
                       and window accesses of a standby bank while running,
                       swap time stable while armed
cm_msr_checker         window counts against a shadow of the events and never
                       below zero, first counted edge, RAM schedule, taps
                       reading only words of their run, configuration
                       constant and no start or clear while busy, nothing in
                       flight at idle, the clear sweep, one response per read
cm_tof_checker         no sweep meeting an update, one update per slot and
                       cycle, no stored event past the drop age, no event
                       while not pairing, read answered within its bound
cm_tof_port_checker    states exclusive and BUSY their OR, exact CLEARING
                       and DRAINING lengths, one answer per read within 64
                       cycles, clear only while IDLE
cm_gain_checker        A within (-K, K) after every update, steps of at most S
                       in their own direction that never pass or leave a
                       bound, limit pulses against the steps, no command
                       while a decision is in the pipeline, busy against the
                       stages, outputs known after reset
cm_fifo_checker        flags against the count, stable output while stalled
=====================  ========================================================
