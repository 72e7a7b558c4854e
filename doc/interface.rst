.. ============================================================================
.. interface.rst : Comrie-PSD interface specification
.. ============================================================================

==========================================
Comrie-PSD Interface Specification
==========================================

1 Design
========

Comrie-PSD is the digital core of a 16-channel readout ASIC for organic
scintillators. Each channel receives 14-bit ADC samples at 266.67 MSPS. The
block finds every pulse, measures eight features of it, classifies it with a
boosted-tree model of up to 64 complete trees of depth 6, and drives one
decision strobe per pulse exactly L cycles after the pulse's trigger sample.
Decision records can be written to an event ring in system memory over AXI4
and binned into an on-chip score-versus-energy histogram. An on-chip
multiplicity analyzer counts coincidences among the strobes, a
time-of-flight unit histograms the time between the pulses of eight
programmable channel pairs, and a gain tracking loop holds each channel's
energy calibration on the Compton edge of its gamma spectrum.

The block runs on one clock, clk_i, at 533.33 MHz. The datapath, the APB4
slave and the AXI4 master share it. Each channel delivers a sample every
second cycle, so one front-end pipeline serves a pair of channels and one tree
engine serves all sixteen.

2 Ports
=======

The ports of cm_top are listed below. Vectors indexed by channel use bit c
(or element c) for channel c.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - clk_i
     - in
     - 1
     - Clock, 533.33 MHz
   * - rst_ni
     - in
     - 1
     - Reset, active low, asserted asynchronously
   * - adc_valid_i
     - in
     - 16
     - Sample valid per channel
   * - adc_data_i
     - in
     - 16 x 14
     - Sample code per channel, unsigned
   * - sync_i
     - in
     - 1
     - Timestamp sync, asynchronous, rising edge active
   * - decision_neutron_o
     - out
     - 16
     - Neutron strobe per channel
   * - decision_gamma_o
     - out
     - 16
     - Gamma strobe per channel
   * - decision_pileup_o
     - out
     - 16
     - Pile-up strobe per channel
   * - decision_saturated_o
     - out
     - 16
     - Saturated strobe per channel
   * - psel_i, penable_i, pwrite_i
     - in
     - 1 each
     - APB4 control
   * - paddr_i
     - in
     - 16
     - APB4 byte address
   * - pwdata_i
     - in
     - 32
     - APB4 write data
   * - pstrb_i
     - in
     - 4
     - APB4 write strobes
   * - pprot_i
     - in
     - 3
     - APB4 protection, ignored
   * - pready_o
     - out
     - 1
     - APB4 ready
   * - prdata_o
     - out
     - 32
     - APB4 read data
   * - pslverr_o
     - out
     - 1
     - APB4 error
   * - axi_awid_o
     - out
     - 4
     - Write address ID (0 event ring, 1 waveform ring)
   * - axi_awaddr_o
     - out
     - 32
     - Write address, 8-byte aligned
   * - axi_awlen_o
     - out
     - 8
     - Beats minus one, at most 15
   * - axi_awsize_o
     - out
     - 3
     - Always 3 (8 bytes)
   * - axi_awburst_o
     - out
     - 2
     - Always 1 (INCR)
   * - axi_awlock_o
     - out
     - 1
     - Always 0
   * - axi_awcache_o
     - out
     - 4
     - Always 4'b0011
   * - axi_awprot_o
     - out
     - 3
     - Always 3'b000
   * - axi_awvalid_o, axi_awready_i
     - out, in
     - 1 each
     - Write address handshake
   * - axi_wdata_o
     - out
     - 64
     - Write data
   * - axi_wstrb_o
     - out
     - 8
     - Always 8'hFF
   * - axi_wlast_o
     - out
     - 1
     - Last beat of a burst
   * - axi_wvalid_o, axi_wready_i
     - out, in
     - 1 each
     - Write data handshake
   * - axi_bid_i
     - in
     - 4
     - Write response ID
   * - axi_bresp_i
     - in
     - 2
     - Write response (OKAY, EXOKAY, SLVERR, DECERR)
   * - axi_bvalid_i, axi_bready_o
     - in, out
     - 1 each
     - Write response handshake
   * - irq_o
     - out
     - 1
     - Level interrupt

2.1 Port timing
---------------

Every port other than clk_i, rst_ni and sync_i is synchronous to the rising
edge of clk_i. rst_ni is asserted asynchronously and released through the
block's reset synchronizer, and sync_i enters through a two-flop synchronizer
(section 7.1), so neither has a timing requirement against clk_i. The other
ports are timed at the pins as listed in the following table, relative to
the rising edge of clk_i at its pin.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Ports
     - Timing
   * - Inputs
     - Valid no later than 375 ps after an edge, so the block needs 1,500 ps
       of setup before the next edge, and stable until that next edge, so the
       block needs no hold time.
   * - Outputs
     - Valid no later than 1,500 ps after an edge, 375 ps before the next,
       and unchanged until that edge, so a receiver with a hold time of 0 ps
       at the next edge is met.

The figures are those that every unit's layout is timed to at its own ports
(Comrie-PSD Physical Design, section 2). The wiring of cm_top between the
pins and the units is not laid out, so it must be timed in the integrator's
layout.

3 Clock, reset and cycle numbering
==================================

3.1 Cycles
----------

Every time in this specification is counted in rising edges of clk_i. An
input is said to arrive at edge n when it is sampled at rising edge n. An
output is said to be driven at edge n when it holds its value when sampled at
rising edge n. The cycle number k counts edges from the end of reset. Edge 0
is the third rising edge at which rst_ni is sampled high, and k increases by
one at every edge. Slots, stamps and the timestamp are defined on k.

3.2 Reset
---------

rst_ni is asserted asynchronously and released synchronously inside the block.
A reset clears every control register, pointer, counter, queue and flag to
the values given in this specification, disarms a swap and makes bank 0 the
active bank (section 17). The contents of the model memories of both banks are
undefined after reset and must be loaded before a run. The histogram and the
results of the multiplicity analyzer and of the time-of-flight unit are
cleared by hardware after every reset (sections 13, 18 and 19). A reset ends
an analyzer run and turns pairing off.

While reset is asserted and until edge 0, pready_o is low, axi_awvalid_o and
axi_wvalid_o are low, axi_bready_o is low, every decision strobe is low,
irq_o is low and adc_valid_i is ignored. The block has one clock domain and
one reset. rst_ni must be asserted together with the resets of the AXI
interconnect and of the APB bridge, because AXI allows a valid signal to fall
in mid-burst only when both sides are reset. A reset of the block alone is
supported only while STATUS.IDLE is set.

4 Sample input
==============

4.1 Slots
---------

The channels are grouped in pairs. Pair p holds channels 2p and 2p+1. Channel
c owns the slot edges k with k mod 2 = c mod 2. A sample that arrives at edge
n (adc_valid_i[c] high) is taken by the first slot edge s of its channel with
s > n. Its age s - n is 1 or 2. A channel delivering a sample every second
cycle, at either phase, has every sample taken exactly once.

The samples of a channel form a sequence x[m] indexed by m. The port edge of
sample m is the edge at which its valid arrived.

4.2 Overrun and underrun
------------------------

An overrun happens when a valid arrives at an edge that is not a slot edge of
its channel while the previous sample has not been taken yet. The new sample
is dropped. An underrun happens when a slot edge finds no new sample since the
previous slot. The slot then repeats the previous sample (code and saturation
mark) and marks it repeated. A repeated sample's port edge is the previous
sample's port edge plus 2.

Overruns and underruns are counted per channel (CH_OVERRUNS, CH_UNDERRUNS)
only while CTRL.RUN is set and the channel is enabled, and an underrun is
counted only after the channel's first sample of the run. Events at edges
from x + 2 on after a CTRL.RUN = 1 write that completes at edge x are counted,
and events from y + 2 on after a RUN = 0 write that completes at edge y are
not. Each counted event raises its interrupt cause.

4.3 Saturation
--------------

A sample is saturated when its code is at or above SAT_HIGH, or at or below
SAT_LOW, of its channel.

5 Trigger
=========

5.1 Runs and the first sample
-----------------------------

A run starts with a write of CTRL.RUN = 1 (accepted only while STATUS.IDLE is
set). If the write completes at edge x, the first sample of the run on an
enabled channel is the first sample that is not repeated and whose slot edge
is at or after x + 2. It is the seed, with index n0. The trigger evaluates the
samples of the run from the seed on. A write of CTRL.RUN = 0 completing at
edge x stops triggering for samples whose slot edge is at or after x + 2.
Pulses already triggered finish.

5.2 Signal and baseline
-----------------------

The polarity-corrected sample is s[n] = x[n] when POLARITY = 0 and
s[n] = 16383 - x[n] when POLARITY = 1. The baseline tracker B is an unsigned
number with 8 fractional bits (22 bits). The baseline-subtracted signal is

    y[n] = s[n] - floor(B[n] / 256)

a signed 15-bit value, where B[n] is the tracker before it takes any sample
of step n. At the seed, B[n0] = 256 s[n0]. After step n,

    B[n+1] = B[n] + floor((256 s[n - PRE] - B[n]) / 2^BASELINE_SHIFT)   when c[n] >= PRE + 1
    B[n+1] = B[n]                                                         otherwise

where PRE is the channel's pre-trigger length and c[n] is the number of
consecutive samples up to and including n that are not frozen (c counts from
the seed, saturates at 31, and returns to 0 at a frozen sample). This keeps
every sample from a pulse's gate start to the end of its freeze out of the
baseline. The floor is an arithmetic shift of a signed difference.

5.3 Trigger states
------------------

Each channel has one state per sample, START, ARMED, DEAD, WAIT_REARM or
RECOVER, and an attempt flag. THR and REARM are the channel's trigger and
re-arm thresholds, with 1 <= REARM <= THR. The state of the seed is START.
The dead period of a pulse runs from the sample after its trigger sample until
the channel is ARMED again, so it covers the DEAD, WAIT_REARM and RECOVER
samples that follow the trigger.

A sample n of the dead period is a dead-time loss when it is a rising edge
(section 5.5) and is not the pulse's own edge. The own edge is the first
rising edge at or after the pulse's gate start g, wherever it falls. A loss
clears the attempt flag whether or not RUN applies to n, and it is counted in
CH_LOSSES only when RUN applies to n.
Pulses that arrive on the tail of an earlier one are therefore counted, and
PU_THR must be set below the rise over LAG samples of the smallest pulse to be
counted. A pulse on the tail or the fall of an earlier one has its own rising
edge when its rise lifts the one-sample step from below PU_THR to PU_THR or
more (section 5.5). A pulse without a rising edge of its own (a DC step
smaller than PU_THR, for example) takes the first rising edge of its dead
period as its own edge, and that edge is not counted. For each sample n of
the run, in state:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Action at sample n
   * - START
     - If n >= n0 + 16 and y[n] < REARM, the next sample is ARMED. Not frozen.
   * - ARMED
     - If RUN applies to n and y[n] >= THR, sample n is the trigger sample
       n_t. The attempt flag is cleared and the next sample is DEAD.
       Otherwise the next sample is ARMED. Not frozen, except the trigger
       sample itself.
   * - DEAD
     - Frozen. If y[n] < REARM, the attempt flag is set, and then a loss at n
       clears it. Sample n_t + DT - 1 is the last DEAD sample, and the sample
       after it is ARMED when the attempt flag (after that sample's own
       update) is set, else WAIT_REARM.
   * - WAIT_REARM
     - Frozen. If n is not a loss and y[n] < REARM, the next sample is ARMED.
       Otherwise, when n is the REARM_TIMEOUT-th consecutive WAIT_REARM
       sample, the next sample is RECOVER, else WAIT_REARM. A REARM_TIMEOUT
       written during a wait whose count has already passed it does not end
       the wait.
   * - RECOVER
     - Not frozen. If n is not a loss and y[n] < REARM, the next sample is
       ARMED, else RECOVER.

Each channel setting of sections 5.2 to 5.5 is taken at sample n with the
value in effect at the slot edge s of n. For a write that completes at one
of the edges s to s + 2, sample n takes the old or the new value (order
free). These settings are written only while STATUS.IDLE is set (section 15),
which matters here because the trigger states run on after RUN = 0.

DT is the channel's effective dead time in samples (section 9.3). A pulse lost
in the dead time therefore neither pulls the baseline nor triggers after the
dead time ends. REARM_TIMEOUT (CH_DEAD_TIME, 0 disables it) lets a channel
whose signal cannot fall below REARM recover by itself. A step of the DC
level, for example, triggers once and holds y above REARM while the baseline
is frozen. In RECOVER the baseline tracks again, with the trigger still
disarmed, until the step is absorbed and y falls below REARM. Triggers are
counted in CH_TRIGGERS.

5.4 Gates
---------

The gate start of a pulse is g = n_t - PRE. Its long gate holds samples g to
g + LONG - 1. The register rules of section 14 keep PRE + PEAK_WINDOW <= LONG,
SHORT <= LONG and every tail start below LONG for enabled channels.

5.5 Pile-up
-----------

The lagged derivative is d[n] = s[n] - s[n - LAG], with LAG from 1 to 8, and
the step is e[n] = s[n] - s[n - 1]. Every sample before the seed is taken as
s[n0], and d[n0 - 1] and e[n0 - 1] are taken as 0. A repeated sample
(section 4.2) is not compared: it is never a rising edge, and for the sample
after it, d[n - 1] and e[n - 1] are those of the last sample before it that
is not repeated.

Sample n is a derivative crossing when d[n] >= PU_THR and d[n - 1] < PU_THR,
and a step crossing when e[n] >= PU_THR and e[n - 1] < PU_THR. Each
comparison uses the PU_THR taken at the sample compared, so d[n - 1] and
e[n - 1] are compared with the PU_THR of sample n - 1.

Sample n is a rising edge when it is a crossing, of either kind, that does
not complete the rising edge before it. A crossing at n completes the last
rising edge m before it when the difference of its own kind (e for a step
crossing, d for a derivative crossing) is below PU_THR at m, no crossing of
its kind falls between m and n, and

- for a step crossing at n, d >= PU_THR at every sample from m to n - 1 that
  is not repeated (the steep part of a rise that the derivative found first),
- for a derivative crossing at n, n - m <= LAG - 1 (the step of m entering
  d).

With LAG = 1 the two kinds coincide. One rise therefore gives one rising
edge when its first rising sample lands just above or just below PU_THR,
when it starts with steps that do not shrink, and when it holds a repeated
sample. A pulse whose rise lifts the step from below PU_THR to PU_THR or more
has a rising edge of its own, also on the tail or the fall of an earlier
pulse and whatever d does there, unless that step crossing completes the
derivative crossing of the pulse before. Pulses whose rises run together, so
that no step between them falls below PU_THR, give one rising edge and count
as one pulse. A pulse whose rise, against the fall of an earlier pulse, never
lifts the step to PU_THR has no rising edge of its own. A pulse is pile-up
when two or more rising edges fall in its long gate.

5.6 Sequence numbers and stamps
-------------------------------

Each channel numbers its triggers from 0 at the start of a run, 16 bits,
wrapping. The stamp of a pulse is the cycle number of the trigger sample's
port edge, modulo 8,192. Its timestamp TS(n_t) is the timestamp at that edge
(section 7).

6 Features
==========

All features are computed over the gate of the pulse from the
baseline-subtracted samples with the baseline frozen at the trigger,

    b = floor(B[n_t] / 256),   v[m] = s[m] - b

so v[m] is signed and can be negative. sat21(z) clamps z to the signed 21-bit
range [-2^20, 2^20 - 1]. SUM_SHIFT is an arithmetic right shift (floor).

.. list-table::
   :header-rows: 1
   :widths: 8 12 80

   * - Index
     - Feature
     - Definition
   * - 0
     - short
     - sat21(floor(sum of v[m], m = g .. g + SHORT - 1, / 2^SUM_SHIFT))
   * - 1
     - long
     - sat21(floor(sum of v[m], m = g .. g + LONG - 1, / 2^SUM_SHIFT))
   * - 2
     - tail1
     - sat21(floor(sum of v[m], m = g + TAIL1 .. g + LONG - 1, / 2^SUM_SHIFT))
   * - 3
     - tail2
     - sat21(floor(sum of v[m], m = g + TAIL2 .. g + LONG - 1, / 2^SUM_SHIFT))
   * - 4
     - peak
     - P = max of v[m], m = n_t .. n_t + PEAK_WINDOW - 1
   * - 5
     - rise
     - m90 - m10 (section 6.1)
   * - 6
     - energy
     - sat21(floor(long x G / 2^ENERGY_SHIFT) + ENERGY_OFFSET), long being
       feature 1, G the channel's live gain (section 20.2), unsigned 16-bit,
       ENERGY_OFFSET signed 16-bit
   * - 7
     - flags
     - bit 0 saturated (a saturated sample in the long gate), bit 1 pile-up
       (section 5.5), bit 2 negative tail (the unshifted tail1 sum is
       negative), bit 3 CFD early (section 7.2), bit 4 underrun (a repeated
       sample in the long gate), other bits 0

Because y[n_t] >= THR >= 1, the peak P is at least 1.

6.1 Rise time
-------------

The rise window holds samples g to n_t + PEAK_WINDOW - 1. m10 is the first
sample of the window with 10 v[m] >= P, and m90 the first with
10 v[m] >= 9 P. Both exist because the peak sample satisfies both, and
m10 <= m90.

7 Timestamp and constant-fraction time
======================================

7.1 Timestamp
-------------

The timestamp TS is a 48-bit cycle counter. TS(0) = 0 and TS(k+1) = TS(k) + 1
modulo 2^48, except on a sync load. sync_i passes through a two-flop
synchronizer. When sync_i is sampled high at edge e after being sampled low at
edge e - 1, then TS(e + 4) = SYNC_VALUE (the value of SYNC_HI and SYNC_LO at
edge e), and counting continues from there. A sync load never moves a release
(section 10). For sync_i driven asynchronously, e is uncertain by one edge.
sync_i must stay high, and low, for at least two cycles each. A sync_i that is
high at the end of reset counts as sampled high at edge 0 after a low, so
TS(4) = SYNC_VALUE.

7.2 Constant-fraction time
--------------------------

The CFD level is cf P, with cf the channel's CFD_FRACTION (1 to 255). The
crossing sample m_c is the first sample of the rise window with
256 v[m] >= cf P. It exists because the peak sample satisfies it.

If m_c = g, the crossing is early. Flag bit 3 is set, the fraction q is 0 and
the time base is TS(n_t) - 2 PRE.

Otherwise, with a = v[m_c - 1] and b = v[m_c], the fraction is

    q = max { k in 0 .. 15 : 16 (16 a + k (b - a)) < cf P }

and the time base is TS(n_t) + 2 (m_c - 1 - n_t), modulo 2^48. The set always
holds k = 0. The record carries the time base and q, which place the crossing
at time base + 2 q / 16 cycles.

The offset of the crossing is o = m_c - 1 - n_t, or o = -PRE for an early
crossing, so that the time base is TS(n_t) + 2 o. It lies in -16 to 14,
because m_c is at most n_t + PEAK_WINDOW - 1. The time-of-flight unit times
a pulse by o and q on the cycle number (section 19.1).

8 Tree model
============

8.1 Evaluation
--------------

A model holds T trees (MODEL.T, 1 to 64) of depth 6, n model classes
(CLASSES.N, 1 to 4), one base score per model class, a class map and, per
channel, a score threshold. The block holds two models, and each pulse is
evaluated by the model of its bank (section 17), with T = T_b and n = n_b.
Each tree has 63 node words in heap order and 32 leaf-pair words. Evaluation
of tree t starts at the root with path p = 0. At level d (0 to 5) the node is
word 2^d - 1 + p, and its test gives a branch bit b. The next path is 2p + b.
After level 5 the leaf is the low half of leaf pair p5 when b5 = 0 and the
high half when b5 = 1, where p5 is the level-5 path.

A pulse has n scores s_0 to s_(n - 1), signed 24-bit values that cannot
overflow. Score s_k starts at the base score of model class k (BASE_SCORE for
class 0, BASE_SCORE_1 to BASE_SCORE_3 for the others), and the leaf of tree t
is added to s_(t mod n), in the round-major order of softmax boosting. A class
with no tree (T < n) keeps its base score. For n = 1 the single score s_0 is
the base score plus the sum of the leaves of trees 0 to T - 1.

The margin of model class 0 is

    m = s_0 - max(s_1, ..., s_(n - 1))

with the maximum of no terms taken as 0, so m = s_0 for n = 1. The margin is
signed and fits 24 bits. Model class 0 wins when m is at least the channel's
SCORE_THRESHOLD. Otherwise the model class k from 1 to max(n, 2) - 1 with the
largest s_k wins, the lowest k on a tie. For n of 1 and 2 that is class 1.

The class of the decision is found in this order: saturated when flag bit 0
is set, pile-up when flag bit 1 is set, and otherwise the class that the
class map (CLASSES.MAP_k) gives to the winning model class. A map entry can
name neutron, gamma or pile-up, never saturated. After reset the map gives
model class 0 neutron, 1 gamma, 2 pile-up and 3 gamma, so a model of one
class decides as a one-score model, neutron when its score is at least the
threshold and gamma otherwise. The event record and the waveform header carry
the margin m as their score and the winning model class, for every record,
including those decided by the saturated and pile-up rules. The decision
classes and their strobes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Class
     - Code
     - Strobe
   * - gamma
     - 0
     - decision_gamma_o
   * - neutron
     - 1
     - decision_neutron_o
   * - pile-up
     - 2
     - decision_pileup_o
   * - saturated
     - 3
     - decision_saturated_o

8.2 Node words
--------------

A node word has 25 bits. Bit 24 selects the node type.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Type
     - Bits
     - Field
   * - threshold
     - 24
     - 0
   * -
     - 23:21
     - feature index i
   * -
     - 20:0
     - threshold th, signed
   * - ratio
     - 24
     - 1
   * -
     - 23:21
     - feature index i
   * -
     - 20:18
     - feature index j
   * -
     - 17:14
     - shift k
   * -
     - 13:2
     - constant c, unsigned
   * -
     - 1:0
     - reserved, written as 0

A threshold node branches right (b = 1) when f_i >= th. A ratio node branches
right when f_i 2^k >= f_j c, compared exactly as signed integers. A leaf pair
word holds leaf 0 in bits 15:0 and leaf 1 in bits 31:16, each signed.

9 Engine timing and latency
===========================

9.1 Holding and arbitration
---------------------------

The engine takes one tree per cycle. A pulse occupies it for exactly T_b
consecutive cycles, where T_b is the tree count of the pulse's bank
(section 17.2). The cycle of a pulse's first tree is its issue edge t_i.

The features of a pulse are held at edge

    t_h = s_t + F(ch),   F(ch) = 2 (LONG - PRE) + 102

where s_t is the slot edge of the trigger sample and LONG and PRE are the
channel's. A held pulse can issue at any edge t >= t_h + 1 at which the
engine is free, that is no earlier pulse issues a tree at t. At every free
edge the engine starts the eligible pulse that comes first in round-robin
order after the channel of the last started pulse (channel 0 first after
reset, and from one run to the next the order continues where it stopped). This model decides the order of all records.

9.2 Latency parts
-----------------

The engine wait of a pulse is t_i - t_h. The decision of a pulse is presented
to the release stage at edge t_d = t_i + T_b - 1 + 28, and its release edge
is t_r = stamp + L. The parts of the latency are listed below, with
T = T_max, the tree-count limit of TREE_MAX (section 17.2).

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Part
     - Meaning
     - Exact value
   * - A
     - largest port age
     - 2
   * - F(ch)
     - trigger slot edge to features held
     - 2 (LONG - PRE) + 102
   * - W
     - largest engine wait
     - 15 T + max(T - 1, 1)
   * - P_e
     - first tree to decision presented
     - T - 1 + 28
   * - R
     - decision presented to earliest release
     - 3

The smallest safe latency is

    L_min = A + max over enabled channels of F(ch) + W + P_e + R

(the F term is 0 when no channel is enabled). cm_regs shows it in
LATENCY_MIN, refuses a write of LATENCY below it and refuses a run start while
LATENCY is below it. At T_max = 32 with LONG = 64 and PRE = 8 it is 789.

9.3 Effective dead time
-----------------------

The effective dead time of a channel, in samples, is

    DT = max(DEAD_TIME, LONG, ceil((W + 1) / 2), ceil(L / 16))

with W at T = T_max.

It keeps a channel's next gate clear of the previous one, its holding slot
free before its next features arrive (two triggers are at least 2 DT >= W + 1
cycles apart) and its release queue of eight entries from overflowing. It is
shown in CH_DEAD_TIME_EFF. Every loss in the block is a counted dead-time
loss, so the engine never loses a pulse.

9.4 Utilization
---------------

ENGINE_BUSY counts edges at which a tree is issued, and ENGINE_CYCLES counts
every edge, so that their ratio is the engine utilization. WAIT_MAX holds the
largest engine wait since it was last cleared.

10 Release
==========

The release stage keeps one in-order queue of eight entries per channel and a
13-bit release counter equal to k modulo 8,192. The strobe of a decision's
class on its channel is driven at edge t_r = stamp + L, for exactly one edge,
so that every strobe lands exactly L cycles after the port edge of its trigger
sample. Any number of channels can release at one edge. A sync load has no
effect on releases.

A queue never holds more than eight entries, because the effective dead time
of section 9.3 spaces a channel's triggers by at least L / 8 cycles. A
decision is late when (t_r - t_d) modulo 8,192 is below R or above 4,095.
A late decision is dropped, counted in LATE_COUNT and raises its interrupt
cause. L_min and the idle-only configuration rule keep this from happening.

11 Record fabric
================

Each decision record is routed by its channel's CH_SINKS table. Bit
3 x class + sink is set when records of that class go to that sink. Sink 0 is
the event ring, sink 1 the waveform ring and sink 2 the histogram. Each sink
has its own queue, so that one full sink never holds back another, and the
engine is never stalled. A record of a bank other than HIST_CTRL.BANK is not
offered to the histogram sink (section 17.7). A record reaches the fabric at
edge t_d + 1 (section 9.2), and it is routed, and its capture length taken,
with the CH_SINKS and HIST_CTRL.BANK values in effect at that edge.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Sink
     - Queue
     - A copy that finds the queue full
   * - event ring
     - 8 records
     - is dropped and counted in FAB_DROP_EVENT
   * - waveform ring
     - 8 capture requests
     - is dropped and counted in FAB_DROP_WAVE
   * - histogram
     - 4 hits
     - is dropped and counted in FAB_DROP_HIST

11.1 Waveform capture
---------------------

A record routed to the waveform sink is a capture request. Its window is the
N samples g to g + N - 1 of its channel, where g is the pulse's gate start
(section 5.4) and N is CH_SINKS.CAPTURE_LEN + 1 (1 to 256) at the edge at which
the record is routed. The samples are the slot samples of section 4 as taken
(code, saturation mark and repeat mark), not polarity-corrected.

Requests of all channels are served one at a time in the order of their
records, so the order of the waveform ring never depends on backpressure. A
request starts when the capture before it has been read, its whole entry fits
in the staging buffer, and the last sample of its window has been taken along
with up to three samples after it, because the pair buffer stores samples four
to a word and reads only complete words. A turn is therefore spent only when a
capture is served. The staging buffer
holds two entries of the largest size, so the next capture is read while the
previous one is written to memory. AXI backpressure stalls only the output of
the staging buffer, never the engine, the release stage or the reading of a
capture. It reaches the event ring only through the shared AXI port.

The pair buffer keeps the last 1,024 samples of each channel. A request that
would still be reading when the oldest sample of its window is overwritten is
dropped at its start and counted in FAB_DROP_WAVE, and no part of it is
written. The request at the head of the queue is dropped, without waiting for
the capture before it or for staging space, when the newest sample of its
channel is 982 or more samples after sample g. It is never dropped while that
distance is below 976, and in between it is either served or dropped (order
free).

11.2 Waveform entry format
--------------------------

A waveform entry is a two-word header followed by ceil(N / 4) sample words,
16 + 8 ceil(N / 4) bytes in all. Sample i of the window (0 to N - 1) is in
sample word i / 4 (integer division), bits 16 (i mod 4) + 15 to 16 (i mod 4).

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - 3:0
     - channel
   * -
     - 5:4
     - class
   * -
     - 6
     - bank
   * -
     - 23:8
     - sequence number
   * -
     - 47:24
     - score, signed
   * -
     - 56:48
     - sample count N
   * -
     - 62:61
     - winning model class
   * - 1
     - 3:0
     - CFD fraction q
   * -
     - 51:4
     - time base (48 bits)
   * -
     - 60:52
     - flags (feature 7) bits 8:0
   * - 2 and on
     - 13:0
     - sample code, in each 16-bit lane
   * -
     - 14
     - saturated
   * -
     - 15
     - repeated (underrun)
   * - any
     - other bits
     - 0, and so are the unused lanes of the last sample word

11.3 Waveform request wait
--------------------------

The wait of a request is counted from the edge at which its record reaches the
fabric to the start of its read, with the AXI port always ready. The parts of
the wait are given in the following table, for a capture of N samples and the
largest capture length N_max of the channels that route to the waveform sink.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Part
     - Cycles
     - Reason
   * - Last sample of the window
     - 2 (N - 1 - PRE) + 14
     - from the trigger sample, with the rest of its buffer word and the
       evaluation of the queue head, and at least 10 from the record
   * - Read of a capture
     - 89
     - 65 buffer words at most, read in six of every eight cycles
   * - Drain of a staged entry
     - 110
     - 66 words, and at most one event burst of 5 beats before each of its at
       most 7 bursts (section 12.3), with the start of the output pipeline
   * - Queue
     - 8 drains
     - 8 requests, each served when a staging slot is freed

A request is therefore served within W_cap = 2 N_max + 8 x 110 + 20 cycles of
its record, which is 1,412 cycles for N_max = 256, because the requests ahead
of it each wait at most for their own last sample and then for one drain. The
drain term holds whatever the event ring's backlog, because the AXI port
grants the event ring at most one burst between two waveform bursts while a
waveform entry is in delivery (section 12.3). A request served while sample g
is fewer than 976 samples behind the newest sample of its channel is read
completely before the buffer word holding sample g is rewritten. The record
arrives at most L_min - 5 cycles after the trigger, so with the AXI port
always ready no capture is dropped at its start when 2 PRE + L_min + W_cap is
at most 1,940 cycles for every channel that routes to the waveform sink. A
copy that finds eight requests waiting is dropped in any case (section 11).

The pair buffer's 1,024 samples set this horizon, and at long settings it
holds fewer requests than the queue. A request whose read has not started
when the newest sample of its channel is 982 samples after sample g is dropped
at the head and counted in FAB_DROP_WAVE (section 11.1), even with both rings
empty and the AXI port always ready. The capacity at the longest
settings is given in the following table for a sixteen-channel coincidence
(all triggers at one edge, N = 256, the AXI port always ready), derived from
the parts above.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Quantity
     - Value
   * - Settings
     - T_max = T_b = 64, LONG = 255, PRE = 16, L_min = 1,699
   * - Records
     - one every T_b = 64 cycles, the last at most 1,726 cycles (863 samples)
       after its gate start
   * - Time left for the last record
     - 216 cycles after its 10 cycles of evaluation, fewer than two drains
   * - Starts, in cycles after the gate start
     - the first by 776 and the second one read (89) later, then one per
       drain (110), from 975 on
   * - Captures served
     - at least 11 of the 16
   * - Captures dropped
     - at most 5, the last in record order, at the head

A request whose record reaches the fabric 1,726 cycles after its gate start
(the latest at these settings) is therefore served when at most one drain
must finish before a staging slot is free for it. When two or more must
finish first (two staged entries and a request ahead of it, for example), it
can be dropped, whatever the free space of the waveform ring.

12 Rings
========

The event ring and the waveform ring follow the same rules. The event ring
takes the event records below and uses AWID 0. The waveform ring takes the
entries of section 11.2 and uses AWID 1.

12.1 Record format
------------------

An event record is five 64-bit words (40 bytes), written in this order.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - 3:0
     - channel
   * -
     - 5:4
     - class
   * -
     - 6
     - bank
   * -
     - 23:8
     - sequence number
   * -
     - 47:24
     - score, signed
   * -
     - 60:48
     - stamp
   * -
     - 62:61
     - winning model class
   * - 1
     - 3:0
     - CFD fraction q
   * -
     - 51:4
     - time base (48 bits)
   * - 2
     - 20:0, 41:21, 62:42
     - features 0, 1, 2
   * - 3
     - 20:0, 41:21, 62:42
     - features 3, 4, 5
   * - 4
     - 20:0, 41:21
     - features 6, 7
   * -
     - 55:42
     - baseline b
   * - any
     - other bits
     - 0

12.2 Pointers and space
-----------------------

The ring occupies RING_SIZE bytes from RING_BASE. RING_WPTR and RING_RPTR are
byte offsets, multiples of 8, below RING_SIZE. The block writes entries at the
write pointer, and the host consumes them up to the write pointer and then
writes the read pointer. The used space is (WPTR - RPTR) mod SIZE and the
free space is SIZE - 8 - used. An entry can wrap from the ring end to its
base.

Entries are taken from the sink in order. An entry is written only if all its
bytes fit in the free space, computed with every earlier accepted entry
counted as used. Otherwise it is dropped whole and counted in RING_DROPS. RING_WPTR advances past an entry only after every
burst of that entry has returned OKAY (or EXOKAY), in entry order. A read of
RING_WPTR that completes at edge x includes every entry whose last OKAY or
EXOKAY handshake is at or before edge x - 4, and no later entry.

The watermark cause is raised at any edge at which RING_WMARK is not 0 and
the used space is at least RING_WMARK.

12.3 Bursts
-----------

Each entry is written by INCR bursts of at most 16 beats, each starting at the
entry's start or where the previous burst of the entry ended. A burst ends at
the entry's end, after 16 beats, at a 4 KB boundary or at the ring end,
whichever comes first, so no burst crosses a 4 KB boundary or the ring end.
The two rings share the AW and W channels, alternating by burst when both have
one ready. A ring's turn is spent only when its burst is taken into the AXI
port's two-entry output buffer, from which every burst is issued in the order
taken, so a burst granted is always served. While the waveform ring is
delivering an entry (from its first word waiting until its last burst is
taken), the event ring is granted at most one burst between two waveform
bursts, even when the waveform ring has no burst ready. A waveform burst is
requested only once all its words are queued, and the limit keeps a
backlogged event ring from filling those gaps. W beats
follow the AW order and never precede their burst's AW handshake. Several
bursts can be outstanding. Payloads are stable while valid is high and ready
is low.

12.4 Errors and restart
-----------------------

A burst is accepted when the AXI port takes it into its output buffer, which
can be before its AW handshake. A SLVERR or DECERR response stops the ring. A
stopped ring issues no new AW, completes every burst already accepted (all
its W beats and its response), and then discards its queued and new entries. Every entry that is not
committed (the failing one, later ones in flight, queued and new ones) is
counted once in RING_DROPS. RING_STATUS shows STOPPED, and DRAINING until the
last outstanding response has returned. The error cause is raised. A stopped
ring holds STATUS.IDLE low only while it is DRAINING, and its discarded
entries never do, so IDLE is reached once the interconnect has answered every
accepted burst. The other ring keeps running. A stopped ring stays enabled
(RING_CTRL.ENABLE and RING_STATUS.ENABLED read 1) until ENABLE = 0 is
written, so RING_BASE and RING_SIZE are refused while it is stopped.

Writing RING_CTRL.ENABLE = 1 to a stopped or disabled ring restarts it with
RING_WPTR set to RING_RPTR. The write is refused while the ring is DRAINING,
so no response to a burst from before a restart can arrive after it. The
write has no effect on a ring that is enabled and running. Writing
RING_CTRL.ENABLE = 0 disables the ring. Its accepted bursts finish (DRAINING
meanwhile) and commit, and every later entry is dropped and counted. A
disabled ring drops and counts every entry routed to it. Drop counts and the
watermark cause lag the event that causes them by at most the figures of
section 14.6.

An entry is in delivery from the take of its first word to the take of its
last, and the sink can still be delivering it after its ring stops or is
disabled. The outcome is defined as follows.

- An entry is accepted when its first word is taken from the sink, so at most
  four event entries and six waveform entries whose first AW follows a
  disable can still be written after it. These bounds follow from the ring's
  word queue (16 words for the event ring, 32 for the waveform ring), its
  queue of four bursts and the AXI port's two-entry buffer.
- An entry accepted before a disable is written whole and committed. DRAINING
  stays set until its last word is taken and every one of its bursts has
  returned its response, so a restart is refused until then.
- After a stop, the rest of the entry in delivery is discarded up to its last
  word, also when the ring is restarted in the meantime. The restarted ring
  takes only a first word as the start of an entry, so the tail is never
  read as a header. The entry is counted once in RING_DROPS, with the other
  entries dropped by the stop.

13 Histogram
============

The histogram has 64 x 64 bins of 24 bits that saturate at 2^24 - 1. A hit
from a record with score S (the margin m of section 8.1) and energy E
(feature 6) increments bin 64 sb + eb, where

    sb = clamp(floor((S - SCORE_OFFSET) / 2^SCORE_SHIFT), 0, 63)
    eb = clamp(floor((E - ENERGY_OFFSET) / 2^ENERGY_SHIFT), 0, 63)

with SCORE_OFFSET and SCORE_SHIFT of HIST_SCORE and ENERGY_OFFSET and
ENERGY_SHIFT of HIST_ENERGY.

Every hit counts exactly, including back-to-back hits on one bin. The
histogram accepts at most one hit every second cycle, and its queue holds
four. A bin read takes the bin memory for one cycle, and no hit is taken while
a read waits, so bin reads made while hits arrive at one every second cycle
can fill the queue. Writing HIST_CTRL.CLEAR = 1 starts a sweep of 4,096 cycles that sets
every bin to 0. A sweep also runs after every reset. Hits that arrive during a
sweep are dropped and counted in HIST_DROPS. The sweep after reset ends by
edge 4,200, and a sweep started by a write at edge x ends by edge x + 4,200.
A hit that arrives within 200 edges of a sweep's start or end is either
counted in its bin or dropped and counted in HIST_DROPS (order free). A hit
that arrives before the write that starts a sweep is cleared by that sweep,
even when its update is still in progress when the sweep starts, so at the
end of a sweep no bin holds a hit from before its start.
STATUS.HIST_CLEARING is set while a sweep runs. Bins are read through the
histogram window. Only records of the bank named by HIST_CTRL.BANK are hits
(section 17.7).

14 Registers
============

14.1 Access rules
-----------------

Registers are 32 bits wide at 4-byte aligned addresses. Unused bits read as 0
and are ignored on write. PSTRB selects the bytes written. Reads and writes
may add wait states, and a read or write completes within 64 cycles. A
transfer returns PSLVERR, and changes nothing, in these cases:

- the address is unmapped,
- a write to a read-only register other than a counter,
- a write of a field outside its range,
- a write marked idle-only while STATUS.IDLE is clear, which also raises the
  CFG_ERROR cause,
- a write to the model window with PSTRB other than 4'hF, and an access to
  the model window while STATUS.IDLE is clear that section 17.6 does not
  allow,
- the refusals stated for CTRL, LATENCY and the ring registers, which raise
  no cause,
- those of the model banks in section 17.6, of the multiplicity analyzer in
  section 18.5, of the time-of-flight unit in section 19.5 and of gain
  tracking in section 20.5, which also raise the CFG_ERROR cause.

A write refused for several reasons raises CFG_ERROR when any of them does.

A write that completes at edge x takes effect from edge x + 1, except where a
section states its own timing (CTRL.RUN in 5.1). Range checks apply to the
value after the strobed bytes are merged, and the idle-only rule applies
whatever the strobes. A transfer to an address that is not 4-byte aligned
returns PSLVERR. A write to a counter clears it, whatever the data and the strobes. Writes of
LATENCY and CTRL wait while the L_min computation runs (STATUS.CALC_BUSY),
which takes at most 40 cycles after a write that changes T_max (TREE_MAX), a
gate or an enable. Access columns below use RW, RO, W1C and idle (RW,
accepted only while STATUS.IDLE is set).

14.2 Map
--------

The map is divided as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Range
     - Contents
   * - 0x0000 to 0x00FF
     - global registers
   * - 0x0100 to 0x017F
     - event ring (0x0100) and waveform ring (0x0140)
   * - 0x0180 to 0x01FF
     - gain tracking registers (section 20.5)
   * - 0x0200 to 0x021B
     - multiplicity analyzer registers (section 18.5)
   * - 0x0300 to 0x035F
     - time-of-flight registers (section 19.5)
   * - 0x0400 to 0x07FF
     - channel c at 0x0400 + 0x40 c
   * - 0x0800 to 0x0C27
     - analyzer window, result r at 0x0800 + 8 r, RO (section 18.4)
   * - 0x1000 to 0x1FFF
     - time-of-flight window, bin i of slot s at 0x1000 + 0x200 s + 4 i, RO
       (section 19.4)
   * - 0x4000 to 0x7FFF
     - histogram window, bin i at 0x4000 + 4 i, RO
   * - 0x8000 to 0xFFFF
     - model window, tree t at 0x8000 + 0x200 t

The model window reaches the bank named by BANK_SEL.SEL. In it, node word h
(0 to 62) of tree t is at
0x8000 + 0x200 t + 4 h and leaf pair p (0 to 31) at
0x8000 + 0x200 t + 0x100 + 4 p. The other words of the window are unmapped.
Node words read back with bits 31:25 as 0. A word of the register ranges
that holds no register is unmapped, and so is every address outside the
ranges above.

14.3 Global registers
---------------------

The global registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x43505344
     - identification
   * - 0x004
     - VERSION
     - RO
     - 0x00060000
     - version
   * - 0x008
     - CTRL
     - RW
     - 0
     - 0 RUN. RUN = 1 is refused unless STATUS.IDLE is set, LATENCY >=
       LATENCY_MIN and every enabled channel meets the gate rules of 14.5.
   * - 0x00C
     - STATUS
     - RO
     - 0
     - 0 IDLE, 1 RUN, 2 CALC_BUSY, 4 EVENT_STOPPED, 5 WAVE_STOPPED,
       6 HIST_CLEARING
   * - 0x010
     - LATENCY
     - idle
     - 1024
     - 11:0 L. Refused when below LATENCY_MIN.
   * - 0x014
     - LATENCY_MIN
     - RO
     - note
     - 12:0 L_min of the current settings
   * - 0x018
     - MODEL
     - page
     - 1
     - 6:0 T_b of the selected bank, 1 to 64 and at most TREE_MAX
   * - 0x01C
     - BASE_SCORE
     - page
     - 0
     - 15:0 base score of model class 0 of the selected bank, signed
   * - 0x020
     - SYNC_LO
     - RW
     - 0
     - 31:0 sync value bits 31:0
   * - 0x024
     - SYNC_HI
     - RW
     - 0
     - 15:0 sync value bits 47:32
   * - 0x028
     - TS_LO
     - RO
     - 0
     - 31:0 timestamp bits 31:0. A read captures the whole timestamp at an
       edge within the transfer and returns its low half.
   * - 0x02C
     - TS_HI
     - RO
     - 0
     - 15:0 timestamp bits 47:32 captured by the last TS_LO read
   * - 0x030
     - IRQ_STATUS
     - W1C
     - 0
     - sticky causes (14.6)
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per cause
   * - 0x038
     - ENGINE_BUSY
     - counter
     - 0
     - edges with a tree issued. A write clears it and ENGINE_CYCLES.
   * - 0x03C
     - ENGINE_CYCLES
     - counter
     - 0
     - edges. A write clears it and ENGINE_BUSY.
   * - 0x040
     - WAIT_MAX
     - counter
     - 0
     - 15:0 largest engine wait
   * - 0x044
     - LATE_COUNT
     - counter
     - 0
     - late decisions
   * - 0x048
     - FAB_DROP_EVENT
     - counter
     - 0
     - event queue drops
   * - 0x04C
     - FAB_DROP_WAVE
     - counter
     - 0
     - capture requests dropped, because the request queue was full or the
       window was overwritten before it could be read
   * - 0x050
     - FAB_DROP_HIST
     - counter
     - 0
     - histogram queue drops
   * - 0x054
     - HIST_CTRL
     - RW
     - 0
     - 0 CLEAR (write 1 to start, reads 1 while a sweep runs), 4 BANK
       (bank of the records binned, section 17.7)
   * - 0x058
     - HIST_SCORE
     - RW
     - 0
     - 23:0 SCORE_OFFSET signed, 28:24 SCORE_SHIFT
   * - 0x05C
     - HIST_ENERGY
     - RW
     - 0
     - 20:0 ENERGY_OFFSET signed, 28:24 ENERGY_SHIFT
   * - 0x060
     - HIST_DROPS
     - counter
     - 0
     - hits dropped during a sweep
   * - 0x064
     - TREE_MAX
     - idle
     - 1
     - 6:0 T_max, 1 to 64 and at least the T_b of either bank
   * - 0x068
     - BANK_SEL
     - RW
     - 0
     - 0 SEL, the bank reached by the model page
   * - 0x06C
     - SWAP_CTRL
     - RW
     - 0
     - 0 ARM (section 17.5)
   * - 0x070
     - SWAP_LO
     - RW
     - 0
     - 31:0 swap time S bits 31:0, refused while ARM reads 1
   * - 0x074
     - SWAP_HI
     - RW
     - 0
     - 15:0 swap time S bits 47:32, refused while ARM reads 1
   * - 0x078
     - BANK_STATUS
     - RO
     - 0x00000010
     - 0 ACTIVE (bank of new triggers), 5:4 state of bank 0, 7:6 state of
       bank 1 (section 17.3)
   * - 0x07C
     - CLASSES
     - page
     - 0x00002101
     - 2:0 N, the model class count n_b of the selected bank, 1 to 4.
       9:8 MAP_0, 11:10 MAP_1, 13:12 MAP_2 and 15:14 MAP_3, the decision
       class codes (section 8.1) of model classes 0 to 3, each 0 to 2
   * - 0x080
     - BASE_SCORE_1
     - page
     - 0
     - 15:0 base score of model class 1 of the selected bank, signed
   * - 0x084
     - BASE_SCORE_2
     - page
     - 0
     - 15:0 base score of model class 2 of the selected bank, signed
   * - 0x088
     - BASE_SCORE_3
     - page
     - 0
     - 15:0 base score of model class 3 of the selected bank, signed

LATENCY_MIN after reset is the value for the reset settings with no channel
enabled, 2 + 16 + 28 + 3 = 49. The access "page" follows the model page rules
of section 17.6.

14.4 Ring registers
-------------------

Each ring has the registers below, at 0x0100 for the event ring and 0x0140 for
the waveform ring.

.. list-table::
   :header-rows: 1
   :widths: 10 16 14 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - RING_CTRL
     - RW
     - 0
     - 0 ENABLE. Writing 1 restarts the ring (12.4), refused while DRAINING.
   * - +0x04
     - RING_STATUS
     - RO
     - 0
     - 0 ENABLED, 1 STOPPED, 2 DRAINING, 5:4 last error response
   * - +0x08
     - RING_BASE
     - RW, ring disabled
     - 0
     - 31:3 base, 8-byte aligned
   * - +0x0C
     - RING_SIZE
     - RW, ring disabled
     - 0
     - 31:3 size in bytes, at least 64
   * - +0x10
     - RING_WPTR
     - RO
     - 0
     - write pointer
   * - +0x14
     - RING_RPTR
     - RW
     - 0
     - 31:3 read pointer, refused at or above RING_SIZE
   * - +0x18
     - RING_WMARK
     - RW
     - 0
     - 31:0 watermark in bytes, 0 disables
   * - +0x1C
     - RING_DROPS
     - counter
     - 0
     - entries dropped

RING_BASE and RING_SIZE are refused while the ring is enabled or draining.
A RING_SIZE below 64, or at or below RING_RPTR, is accepted, and
RING_CTRL.ENABLE = 1 is then refused.

14.5 Channel registers
----------------------

Each channel has the registers below at 0x0400 + 0x40 c.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - CH_CTRL
     - idle
     - 0x00000240
     - 0 ENABLE, 1 POLARITY, 7:4 BASELINE_SHIFT, 11:8 DERIV_LAG (1 to 8)
   * - +0x04
     - CH_SAT
     - idle
     - 0x3FFF0000
     - 13:0 SAT_LOW, 29:16 SAT_HIGH
   * - +0x08
     - CH_TRIGGER
     - idle
     - 0x00320064
     - 13:0 THR, 29:16 REARM, 1 <= REARM <= THR
   * - +0x0C
     - CH_PILEUP
     - idle
     - 0x00000064
     - 13:0 PU_THR
   * - +0x10
     - CH_DEAD_TIME
     - idle
     - 0x04000000
     - 11:0 programmed dead time in samples, 27:16 REARM_TIMEOUT in samples
       (section 5.3, 0 disables)
   * - +0x14
     - CH_DEAD_TIME_EFF
     - RO
     - note
     - 11:0 DT (section 9.3)
   * - +0x18
     - CH_GATE0
     - idle
     - 0x08401008
     - 4:0 PRE (0 to 16), 15:8 SHORT (1 to 255), 23:16 LONG (1 to 255),
       28:24 PEAK_WINDOW (1 to 16)
   * - +0x1C
     - CH_GATE1
     - idle
     - 0x80001810
     - 7:0 TAIL1, 15:8 TAIL2, 18:16 SUM_SHIFT, 31:24 CFD_FRACTION (1 to 255)
   * - +0x20
     - CH_ENERGY
     - idle
     - 0x00080100
     - 15:0 GAIN, 20:16 ENERGY_SHIFT
   * - +0x24
     - CH_ENERGY_OFFSET
     - idle
     - 0
     - 15:0 ENERGY_OFFSET, signed
   * - +0x28
     - CH_SCORE_THRESHOLD
     - page
     - 0
     - 23:0 score threshold of the selected bank, signed
   * - +0x2C
     - CH_SINKS
     - RW
     - 0x003F0249
     - 11:0 class-to-sink table (section 11), 23:16 CAPTURE_LEN, samples per
       capture minus one (section 11.1)
   * - +0x30
     - CH_TRIGGERS
     - counter
     - 0
     - triggers
   * - +0x34
     - CH_LOSSES
     - counter
     - 0
     - dead-time losses
   * - +0x38
     - CH_OVERRUNS
     - counter
     - 0
     - overruns
   * - +0x3C
     - CH_UNDERRUNS
     - counter
     - 0
     - underruns

The gate rules checked at a run start, for every enabled channel, are
PRE + PEAK_WINDOW <= LONG, SHORT <= LONG, TAIL1 < LONG and TAIL2 < LONG. The
reset value of CH_DEAD_TIME_EFF is 64 (LONG), because with T = 1 and L = 1024
the other terms are 9 and 64.

14.6 Interrupts
---------------

Each cause sets its bit of IRQ_STATUS, which stays set until a one is written
to it. A cause that occurs at the edge of the clearing write leaves the bit
set. irq_o is the OR of the set bits whose IRQ_ENABLE bit is set, delayed by
at most two cycles.

A counter or cause follows its event with a lag. An event at edge e shows in
a read that completes at edge x when x >= e + lag, with the largest lags in
the following table. CFG_ERROR is set at the completion edge of the refused
write, BANK_DRAINED at the edge the bank becomes STANDBY, and MSR_DONE and
GAIN_LIMIT at the edges of sections 18.2 and 20.2.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Counter and cause
     - Edge e of the event
     - Largest lag
   * - CH_OVERRUNS, CH_UNDERRUNS, OVERRUN, UNDERRUN
     - the port edge of the dropped sample, the slot edge of the repeat
     - 4
   * - CH_TRIGGERS, CH_LOSSES, LOSS
     - the slot edge of the sample
     - 7
   * - LATE_COUNT, LATE
     - t_d of the decision
     - 5
   * - FAB_DROP_EVENT, FAB_DROP_HIST, FAB_DROP
     - t_d + 1 of the record
     - 4
   * - FAB_DROP_WAVE, FAB_DROP (queue full)
     - t_d + 1 of the record
     - 5
   * - FAB_DROP_WAVE, FAB_DROP (dropped at the head)
     - the head drop
     - 4, plus 1 for each queue-full drop counted in between
   * - HIST_DROPS, HIST_DROP
     - t_d + 1 of the record
     - 12
   * - RING_DROPS, EVENT_DROP, WAVE_DROP
     - the take of the entry's first word
     - 4, plus 1 for each drop of the ring still to be counted
   * - RING_DROPS after an error stop
     - the B handshake h of the error response
     - 4 + j for the j-th of the entries dropped by the stop
   * - EVENT_ERROR, WAVE_ERROR, RING_STATUS error field
     - the B handshake of the error response
     - 5 (4 for RING_STATUS.STOPPED)
   * - EVENT_WATERMARK, WAVE_WATERMARK
     - the B handshake that commits the entry, or the completion of a
       RING_RPTR or RING_WMARK write
     - 8, 7 and 5

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Bit
     - Cause
     - Raised when
   * - 0
     - CFG_ERROR
     - an idle-only write or a model page write is refused because the block
       is not idle, or a write is refused by a rule of section 17.6, 18.5,
       19.5 or 20.5.
       A refused CTRL.RUN = 1 does not raise it.
   * - 1
     - OVERRUN
     - an overrun is counted on any channel
   * - 2
     - UNDERRUN
     - an underrun is counted on any channel
   * - 3
     - LATE
     - a late decision is dropped
   * - 4
     - EVENT_WATERMARK
     - the event ring reaches its watermark
   * - 5
     - EVENT_ERROR
     - the event ring stops on an error response
   * - 6
     - EVENT_DROP
     - the event ring drops an entry
   * - 7
     - WAVE_WATERMARK
     - the waveform ring reaches its watermark
   * - 8
     - WAVE_ERROR
     - the waveform ring stops on an error response
   * - 9
     - WAVE_DROP
     - the waveform ring drops an entry
   * - 10
     - FAB_DROP
     - a sink queue drops a copy, or a capture request is dropped
   * - 11
     - HIST_DROP
     - the histogram drops a hit
   * - 12
     - LOSS
     - a dead-time loss is counted on any channel
   * - 13
     - BANK_DRAINED
     - the old bank becomes STANDBY after a swap (section 17.4)
   * - 14
     - MSR_DONE
     - an analyzer run ends and MSR_STATUS.DONE sets (section 18.2)
   * - 15
     - GAIN_LIMIT
     - a step of the gain tracking loop is cut short or stopped by a bound
       (section 20.1)

15 Idle
=======

STATUS.IDLE is set when RUN is clear and nothing is in flight. That means no
pulse between its trigger and its record in any front end, holding slot or the
engine, no entry in a release queue, no record or capture request in a sink
queue, no capture being read or staged, no entry queued or outstanding on an
enabled ring that is not stopped, no ring DRAINING (so no burst waits for
its AW, W or B handshake), no histogram sweep running and no decision in the
gain tracking loop's pipeline. Every write that changes timing or
classification (LATENCY, TREE_MAX, CH_CTRL, CH_SAT, CH_TRIGGER, CH_PILEUP,
CH_DEAD_TIME, CH_GATE0, CH_GATE1, CH_ENERGY, CH_ENERGY_OFFSET and the loop
settings of section 20.3) is accepted only while IDLE is set. The model page of a bank (section 17.1) is written
while IDLE is set, or while the bank is STANDBY and no swap is armed
(section 17.6). Ring read pointers, watermarks and enables, CH_SINKS, the
histogram controls, BANK_SEL, SWAP_CTRL, the interrupt registers, the sync
value, GAIN_LIMIT and the counters are writable at any time, and SWAP_LO and SWAP_HI
whenever no swap is armed. The multiplicity analyzer and the time-of-flight
unit have rules of their own (sections 18.5 and 19.5), and their states have
no effect on STATUS.IDLE.

IDLE follows the end of the last activity within the bounds below. A read of
STATUS that completes at edge x shows IDLE = 1 when RUN is clear and x is at
least

- 8 edges after the completion of the RUN = 0 write,
- 5 edges after the last decision strobe, and 10 edges after it when records
  go to the histogram, 4 more for each histogram bin read in that time,
- 5 edges after the last B handshake of each ring,
- 1 edge after the completion of the first read that shows
  STATUS.HIST_CLEARING = 0.

No bound holds while the AXI slave withholds AWREADY, WREADY or BVALID, a
stopped ring that is DRAINING included. RING_DROPS can still count the
entries dropped by an error stop after IDLE reads 1 (section 14.6).

16 Contention
=============

The outcome wherever two requests can meet on one address or resource is
listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Meeting
     - Outcome
   * - APB and the engine on a model word
     - Cannot meet. While not idle the model window reaches only a STANDBY
       bank, which the engine does not read, and while idle the engine reads
       nothing.
   * - A disarm write and the swap edge
     - The swap has happened when e_s is at or before the edge after the
       write completes, and is cancelled otherwise (section 17.5).
   * - A swap-time write and an armed swap
     - The write is refused while ARM reads 1.
   * - A model page, ARM = 1, SWAP_LO or SWAP_HI write and a change of a
       bank state, of ARM or of STATUS.IDLE
     - The write is accepted or refused (order free, section 17.6). A
       refused write changes nothing.
   * - A HIST_CTRL.BANK write and a record at one edge
     - The record is filtered with the old or the new bank (order free).
   * - A sync load and the swap compare
     - TS is defined per edge, so the compare sees the loaded value from the
       edge of the load.
   * - A hit and an APB read on one histogram bin
     - While hits arrive the read returns the bin's value at some edge of the
       transfer (order free). While idle it returns the exact count. The read
       can hold off hits (section 13).
   * - Two hits on one bin on close edges
     - Both count (forwarding).
   * - A HIST_SCORE or HIST_ENERGY write and a hit in flight
     - Each of the hit's offsets and shifts is the old or the new value
       (order free). The offsets are applied one stage before the shifts, so
       a hit never takes a new offset with an old shift.
   * - A hit and a clear sweep
     - The hit is dropped and counted in HIST_DROPS. A hit whose update is
       in progress when the sweep starts is cleared by the sweep.
   * - An APB read of a bin and a clear sweep
     - The read returns 0.
   * - The two rings on the AXI port
     - Alternate by burst. The order between rings is free, the order
       within a ring is entry order.
   * - Capture requests of several channels
     - Served in record order, one at a time.
   * - A restart and an entry in delivery
     - After a disable the entry is written whole, and the restart is
       refused until it has committed. After a stop the entry's tail is
       discarded up to its last word, even across the restart, and the
       entry is counted once in RING_DROPS (section 12.4).
   * - A CH_SINKS write and a record of that channel at one edge
     - The record is routed, and its capture length taken, with the old or
       the new value (order free).
   * - A read-pointer write and a space check
     - The check uses the old or the new pointer (order free). Sequence
       numbers show every drop.
   * - Several channels releasing at one edge
     - Every strobe is driven at that edge.
   * - Several pairs holding features at one edge
     - Each channel has its own slot. The round-robin rule of 9.1 orders them.
   * - A counter increment and a clearing write at one edge
     - Order free. The counter reads 0 or 1 afterwards.
   * - An interrupt cause and its clearing write at one edge
     - The bit stays set.
   * - A sync load and a trigger at one edge
     - TS is defined per edge, so TS(n_t) is exact.
   * - A configuration write and a running channel
     - The write is refused (section 15).
   * - A channel setting write and the trigger states after RUN = 0
     - A sample whose slot edge is the write's completion edge or one of
       the two edges before it takes the old or the new value (order free,
       section 5.3).
   * - An analyzer update and an APB read of the same bin or total
     - The read returns the value after the counted edges up to an edge m
       within the bounds of section 18.4 (order free). While the analyzer
       is IDLE it returns the exact value.
   * - Two triggers on one bin on close edges
     - Both count (forwarding).
   * - An analyzer START, CLEAR or configuration write and the end of BUSY
     - The write is accepted or refused (order free, section 18.5).
   * - An analyzer STOP and the end of the count time
     - The run ends at the earlier of the two (section 18.2).
   * - An APB read of a bin and the analyzer's clear sweep
     - The read returns 0.
   * - A pair and an APB read of the same time-of-flight bin
     - The read returns the value after the pairs of the event edges up to
       an edge m within the bounds of section 19.4 (order free). While the
       unit is IDLE it returns the exact value.
   * - Two pairs on one time-of-flight bin on close edges
     - Both count (forwarding).
   * - A TOF_CTRL, TOF_SLOT or TOF_WINDOW write and the end of BUSY,
       DRAINING or CLEARING
     - The write is accepted or refused (order free, section 19.5).
   * - A TOF_CTRL.ENABLE write and the strobes
     - The strobes of the edges given in section 19.3 are events, exactly.
   * - A start and a stop event of one slot at one edge
     - They pair with each other, and the pair is counted once
       (section 19.2).
   * - One strobe and several slots that name its channel
     - Every enabled slot takes it as an event of its own (section 19.2).
   * - A CTRL.RUN = 1 write and the stored events of a slot
     - An accepted write ends them. No pair joins an event at or before its
       completion edge with a later one (section 19.2).
   * - An APB read of a time-of-flight bin and a clear sweep, the sweep
       after reset included
     - The read returns 0.

17 Model banks
==============

17.1 Banks and the model page
-----------------------------

The block holds two models, bank 0 and bank 1. A bank holds the node words
and leaf pairs of section 8, its tree count T_b, its model class count n_b,
its class map, its n_b base scores and one score threshold per channel. A
pulse is classified entirely by one bank. Its T_b trees are read from that
bank, its scores start at that bank's base scores, and its class uses that
bank's threshold for its channel and that bank's class map. The event record
and the waveform header carry the bank (sections 11.2 and 12.1).

The model page of a bank is its model window, MODEL, CLASSES, BASE_SCORE,
BASE_SCORE_1 to BASE_SCORE_3 and the CH_SCORE_THRESHOLD registers of every
channel. BANK_SEL.SEL names the bank
that every model page access reaches. After reset bank 0 is active, bank 1 is
standby and BANK_SEL.SEL is 0, so a setup that never swaps works on bank 0
alone.

17.2 Tree count limit
---------------------

TREE_MAX holds T_max, 1 to 64. The engine wait W, P_e, L_min and the
effective dead time of section 9 are computed with T = T_max. A MODEL write
above T_max is refused, and so is a TREE_MAX write below the T_b of either
bank, so every pulse fits the latency and dead-time budgets. A pulse of a
bank with T_b trees occupies the engine for exactly T_b consecutive cycles,
back to back with the pulses before and after it whatever their banks, and
its decision is presented at t_d = t_i + T_b - 1 + 28.

17.3 Bank states
----------------

At every edge one bank is ACTIVE and the other is DRAINING or STANDBY, as
shown in BANK_STATUS.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - State
     - Code
     - Meaning
   * - STANDBY
     - 0
     - no pulse uses the bank
   * - ACTIVE
     - 1
     - pulses triggered from the last swap edge on use the bank
   * - DRAINING
     - 2
     - no new pulse uses the bank, and pulses triggered before the last swap
       edge may still be using it

17.4 Swap edge
--------------

The host writes the swap time S to SWAP_LO and SWAP_HI and then writes
SWAP_CTRL.ARM = 1. When that write completes at edge x, the swap is armed
from edge x + 1, and the swap edge e_s is the first edge e at or after x + 1
at which

    (TS(e) - S) mod 2^48 < 2^47

where TS(e) is the timestamp at edge e (section 7). A swap time 1 to 2^47
cycles ahead of TS is waited for. Any other swap time is taken as passed, and
the swap edge is then x + 1. A sync load that jumps over S and the wrap of
the timestamp need no special care, but the host must choose S within 2^47
cycles ahead of TS (about three days).

A pulse whose trigger sample's port edge n_t is before e_s is classified by
the old bank, and a pulse with n_t at or after e_s by the new bank. This
holds on every channel and at either slot phase.

The compare is pipelined, and its results are seen from edge e_s + 3. ARM
reads 1 from edge x + 1 to edge e_s + 2 and 0 from edge e_s + 3. From edge
e_s + 3 BANK_STATUS.ACTIVE names the new bank and the old bank is DRAINING
for exactly L edges, from e_s + 3 to e_s + L + 2. It is STANDBY from edge
e_s + L + 3, or from edge y + 1 if STATUS.IDLE reads 1 at an edge y during
the drain, whichever comes first. The BANK_DRAINED cause is raised when the
old bank becomes STANDBY. L edges are enough because a pulse triggered before
e_s is released at n_t + L < e_s + L, after the last read of its trees.

The swap edge and the drain work whether RUN is set or not. A swap made while
the block is idle leaves the old bank DRAINING at edge e_s + 3 only, and
STANDBY from e_s + 4. A reset disarms the swap and makes bank 0 active and
bank 1 standby.

17.5 Arming and disarming
-------------------------

A write of SWAP_CTRL.ARM = 1 is refused unless the bank that is not active
is STANDBY. Its T_b is always in range, because of the rules of section 17.2.
A write of ARM = 1 while ARM reads 1 changes nothing.

A write of ARM = 0 that completes at edge x cancels the swap if e_s would
come after edge x + 1. When e_s is at or before edge x + 1, the swap has
happened and the write changes nothing. BANK_STATUS.ACTIVE tells the two
outcomes apart. After a cancelling write ARM reads 0 from edge x + 2.

SWAP_LO and SWAP_HI are refused while ARM reads 1, so S is stable while a
swap is armed.

17.6 Model page access
----------------------

While STATUS.IDLE is set, the model pages of both banks can be read and
written, with or without a swap armed. While IDLE is clear, the following
rules apply to the bank named by BANK_SEL.SEL.

- A write to its model page is accepted only while it is STANDBY and ARM
  reads 0.
- A read of its model window is accepted only while it is STANDBY.
- Reads of MODEL, CLASSES, BASE_SCORE, BASE_SCORE_1 to BASE_SCORE_3 and
  CH_SCORE_THRESHOLD are always accepted.

The engine reads only the banks that pulses use, and each bank has memories
of its own, so a model window access to a standby bank never delays the
engine. Every refusal of this section returns PSLVERR and changes nothing. A
refused write also raises CFG_ERROR, and a refused window read does not. The
writes refused for the banks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Write
     - Refused when
   * - model window, MODEL, CLASSES, BASE_SCORE, BASE_SCORE_1 to
       BASE_SCORE_3, CH_SCORE_THRESHOLD
     - IDLE is clear, and the selected bank is not STANDBY or ARM reads 1
   * - MODEL
     - the new T_b is above TREE_MAX (also while idle)
   * - CLASSES
     - the new N is 0 or above 4, or a new MAP_k is 3, saturated (also while
       idle)
   * - TREE_MAX
     - IDLE is clear, or the new T_max is below the T_b of either bank
   * - SWAP_CTRL.ARM = 1
     - the bank that is not active is not STANDBY (also while idle)
   * - SWAP_LO, SWAP_HI
     - ARM reads 1

A MODEL or TREE_MAX write of 0 or above 64 is a range error as in section
14.1. It is not compared with TREE_MAX or the T_b of the banks, so it raises
CFG_ERROR only when the first row of the table, or for TREE_MAX a clear IDLE,
also refuses it. A window read checked at the edge at which a swap makes its
bank active is refused.

A model page write, a write of ARM = 1 and a SWAP_LO or SWAP_HI write are
checked against the bank states, ARM and STATUS.IDLE at one edge of their
transfer, so a write that meets a change of any of them (for example edge
e_s + 3 of a swap, the end of a drain or the edge at which IDLE is set) is
accepted or refused (order free). A write of ARM = 1 checked at an edge at
which ARM reads 1 changes nothing.

17.7 Histogram filter
---------------------

HIST_CTRL.BANK names the bank whose records are binned. A record of the
other bank is not offered to the histogram sink and is not counted in
FAB_DROP_HIST. The two banks' scores are on different scales, and their
records leave the engine interleaved for up to L cycles after a swap, so
only the filter can keep them apart. The field can be written at any time.

17.8 Swap procedure
-------------------

A swap under traffic is made in these steps.

1. Write BANK_SEL.SEL with the standby bank. Write its model window, MODEL,
   CLASSES, base scores and CH_SCORE_THRESHOLD registers, and read them
   back.
2. Write HIST_CTRL with BANK set to the standby bank and CLEAR set, and wait
   until STATUS.HIST_CLEARING reads 0.
3. Write SWAP_LO and SWAP_HI, then SWAP_CTRL.ARM = 1.
4. Wait for the BANK_DRAINED cause. The old bank is then STANDBY and can be
   loaded for the next swap.

18 Multiplicity analyzer
========================

The multiplicity analyzer counts coincidences among the decision strobes in
the manner of the shift-register analyzers of neutron multiplicity counters.
Every selected strobe is an event, and every event is a trigger. For each
trigger the analyzer counts the events of the R+A gate and of the A gate,
bins both counts, and adds them to running totals over a count time set by
the host. It works on the strobes as they leave the block, so it sees exactly
their timing, and it runs whether CTRL.RUN is set or not.

18.1 Events and gates
---------------------

Edge n carries e(n) events, the number of channels c with MSR_SELECT.CHANNELS
bit c set whose strobe is driven at edge n with a class whose bit is set in
MSR_SELECT.CLASSES. Bit d of CLASSES selects decision class code d of section
8.1 (0 gamma, 1 neutron, 2 pile-up, 3 saturated). e(n) is 0 to 16.

For a trigger at edge n, with P the predelay, G the gate length and D the
long delay of MSR_GATE and MSR_DELAY, the multiplicities are

    R+A(n) = sum of e(n') over P <= n - n' < P + G, minus 1 when P = 0
    A(n)   = sum of e(n') over D <= n - n' < D + G

so with P = 0 a trigger counts the other events of its own edge but not
itself. Every one of the e(n) triggers of an edge has these two
multiplicities. P is 0 to 1,023, G is 1 to 4,095 and D is P + G to 8,191, so
the A gate never overlaps the R+A gate.

18.2 Runs
---------

The analyzer is in one of the states below, shown in MSR_STATUS. BUSY is set
in every state but IDLE.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - CLEARING
     - every bin is being set to 0
   * - FILLING
     - events enter the history, and no trigger is counted
   * - COUNTING
     - every edge is counted, and its triggers update the results
   * - DRAINING
     - the updates of the last counted edges are being written
   * - IDLE
     - nothing runs, and every result is final

A write of MSR_CTRL.START = 1 that completes at edge x starts a run. The
first edge of the run is n0 = x + 1, and the run is FILLING from n0 to
c0 - 1, where c0 = n0 + D + G is the first counted edge. A run counts COUNT
edges, from c0 to c0 + COUNT - 1, where COUNT is the 48-bit count time of
MSR_COUNT_LO and MSR_COUNT_HI. With COUNT = 0 it counts until the host stops
it. A write of MSR_CTRL.STOP = 1 that completes at edge y ends the run: no
edge from y + 1 on is counted, and a stop during FILLING ends the run with
no edge counted. A stop while no run fills or counts changes nothing.

The end edge u of a run is the first edge that it does not count (c0 + COUNT
or y + 1, whichever comes first, and y + 1 for a stop during FILLING). The
run is DRAINING from u to u + 47 and IDLE from u + 48. MSR_STATUS.DONE is set
from edge u + 48 until the next start or clear, and the MSR_DONE cause sets
its bit of IRQ_STATUS at edge u + 49. The timestamp TS(c0) is recorded as the
result START_TS (section 18.4) when c0 is counted. A run that counts no edge
leaves START_TS unchanged, and a clear does not change it.

A write of MSR_CTRL.CLEAR = 1 that completes at edge x sets every bin, every
total and MSR_STATUS.SATURATED to 0. The analyzer is CLEARING from edge x + 1
to x + 80 and IDLE from x + 81. The same clear runs after every reset, from
edge 0 to edge 79, so no run starts from the contents of the bin memories.

While BUSY is set, a write of START = 1 or CLEAR = 1 and a write to
MSR_SELECT, MSR_GATE, MSR_DELAY, MSR_COUNT_LO or MSR_COUNT_HI is refused,
whatever its strobes. The refusals are listed in section 18.5. A read of
MSR_STATUS shows the state at one edge of the transfer. They keep every sweep clear of a run and
of the updates in flight, and the gates constant while a run uses them.

18.3 Results
------------

The results are two histograms of 64 bins, R+A and A, and four totals. Bin b
of a histogram (0 to 62) counts the triggers whose multiplicity is b, and bin
63 those whose multiplicity is 63 or more. The results of every counted edge
n with e(n) > 0 are updated as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Result
     - Update at a counted edge n
   * - R+A bin
     - bin min(R+A(n), 63) gains e(n)
   * - A bin
     - bin min(A(n), 63) gains e(n)
   * - TRIGGERS
     - gains e(n)
   * - RA_SUM
     - gains e(n) R+A(n)
   * - A_SUM
     - gains e(n) A(n)
   * - EDGES
     - gains 1, also when e(n) = 0

Bins and these totals are 48 bits wide and saturate at 2^48 - 1. An update
that would pass 2^48 - 1 leaves the value at 2^48 - 1 and sets
MSR_STATUS.SATURATED within 32 edges of the counted edge of that update. The
flag stays set until a clear, so it is final once the analyzer is IDLE. Results add up over
runs until a clear. The reals of a run are RA_SUM - A_SUM, and the reals per
trigger are (RA_SUM - A_SUM) / TRIGGERS.

18.4 Reading the results
------------------------

Results are read through the analyzer window, in which result r is at 0x0800
+ 8 r (bits 31:0) and 0x0804 + 8 r (bits 47:32). The results are numbered as
follows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - r
     - Result
   * - 0 to 63
     - R+A bin r
   * - 64 to 127
     - A bin r - 64
   * - 128
     - TRIGGERS
   * - 129
     - RA_SUM
   * - 130
     - A_SUM
   * - 131
     - EDGES
   * - 132
     - START_TS, the timestamp TS(c0) of the last run that counted an edge

A read of a low word captures all 48 bits of its result at one edge of the
transfer and returns bits 31:0. A read of a high word returns bits 47:32 of
the last low-word capture of any result (0 after reset), so a result is read
whole by reading its low word and then its high word. Writes to the window
are refused as writes to read-only registers.

While the analyzer is IDLE every read returns the exact value. While a run is
FILLING, COUNTING or DRAINING, a read of a bin or total returns its value
after the updates of every counted edge up to some edge m and of none after
it, where m is at least the setup edge of the transfer minus 64 and at most
its completion edge (order free). While CLEARING every bin and total reads 0.
A bin read waits for an edge at which no update uses its histogram's memory.
Such an edge comes within 18 edges at any rate the block's strobes can reach,
because the effective dead time spaces the strobes of a channel by at least
W + 1 = 17 edges (section 9.3), so a read completes within the 64 cycles of
section 14.1.

18.5 Registers
--------------

The analyzer's registers are listed below. The access "busy" is RW, refused
while MSR_STATUS.BUSY is set.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200
     - MSR_CTRL
     - W
     - 0
     - 0 START, 1 STOP, 2 CLEAR, each acting when written 1. Reads 0.
   * - 0x204
     - MSR_STATUS
     - RO
     - 0x00000003
     - 0 BUSY, 1 CLEARING, 2 FILLING, 3 COUNTING, 4 DRAINING, 8 DONE,
       9 SATURATED
   * - 0x208
     - MSR_SELECT
     - busy
     - 0x0002FFFF
     - 15:0 CHANNELS, one enable per channel. 19:16 CLASSES, one enable
       per decision class code.
   * - 0x20C
     - MSR_GATE
     - busy
     - 0x00400008
     - 9:0 P, the predelay, 0 to 1,023. 27:16 G, the gate length, 1 to
       4,095.
   * - 0x210
     - MSR_DELAY
     - busy
     - 0x00000800
     - 12:0 D, the long delay, P + G to 8,191
   * - 0x214
     - MSR_COUNT_LO
     - busy
     - 0
     - 31:0 count time bits 31:0, in edges
   * - 0x218
     - MSR_COUNT_HI
     - busy
     - 0
     - 15:0 count time bits 47:32

Each write below returns PSLVERR, changes nothing and raises CFG_ERROR.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Write
     - Refused when
   * - MSR_CTRL
     - more than one of START, STOP and CLEAR is 1, or START or CLEAR is 1
       while BUSY is set
   * - MSR_SELECT, MSR_COUNT_LO, MSR_COUNT_HI
     - BUSY is set
   * - MSR_GATE
     - BUSY is set, the new G is 0, or the new P + G is above D
   * - MSR_DELAY
     - BUSY is set, or the new D is below P + G

A write is checked against BUSY at one edge of its transfer, so a write that
meets the end of BUSY is accepted or refused (order free). Raising P + G
above D therefore takes a MSR_DELAY write first.

18.6 Procedure
--------------

A measurement is made in these steps.

1. Wait until MSR_STATUS.BUSY reads 0, which it does from edge 80 after
   reset.
2. Write MSR_SELECT, MSR_DELAY, MSR_GATE and the count time.
3. Write MSR_CTRL.CLEAR = 1 if the previous results are not to be added to,
   and wait until BUSY reads 0.
4. Write MSR_CTRL.START = 1, and wait for the MSR_DONE cause (or write STOP
   = 1 when the count time is 0).
5. Read the bins and totals.

19 Time of flight
=================

The time-of-flight unit measures the time between the pulses of two channels
for eight programmable channel pairs, called slots, and builds one histogram
of 128 bins per slot. It takes the decision strobes as they leave the block
and the constant-fraction time of each strobe's pulse, so it sees exactly
their release order, and it runs whether CTRL.RUN is set or not. Typical
uses are a gamma in one detector followed by a neutron in another, and a
neutron scattered from one detector into its neighbour.

19.1 Event times
----------------

The time of a pulse is its CFD crossing on the cycle number, in units of 1/8
cycle (234.375 ps),

    c = 8 (n_t + 2 o) + q

with o the offset of the crossing and q its fraction (section 7.2). Here n_t
stands for the cycle number k of the trigger sample's port edge, the edge at
which TS(n_t) is taken, so 2 o is in cycles. A sync load never moves c.
Where neither a sync load nor a wrap of the timestamp took effect between
two triggers, the difference of their c equals the difference of their
records' CFD times, each taken as 8 x time base + q.

19.2 Slots and pairs
--------------------

Slot s (0 to 7) names a start channel A and a stop channel B, different
from each other, a start-class mask, a stop-class mask, a window and an
enable (TOF_SLOT and TOF_WINDOW of section 19.5). While pairing is on
(section 19.3) and the slot is enabled, a strobe driven at edge n on channel
A with a class whose bit is set in the start-class mask is a start event at
edge n, and a strobe on channel B with a class of the stop-class mask is a
stop event. Bit d of a mask selects decision class code d of section 8.1.
The time of flight of a start event a and a stop event b is

    T = c_b - c_a

signed. Events are taken in the order of their edges. Each event pairs with
the latest event of the other role at or before its own edge, so a start
event and a stop event at one edge pair with each other, and that pair is
counted once. A slot therefore forms at most one pair per edge:

- a start and a stop event at edge n form the pair of the two;
- a start event alone at edge n pairs with the latest earlier stop event;
- a stop event alone at edge n pairs with the latest earlier start event.

An event with no event of the other role before it forms no pair. No pair
joins two events of which one is at or before an edge x and the other after
it, where x is the completion edge of a write that turned pairing on
(section 19.3) or of an accepted write of CTRL.RUN = 1, so no pair spans a
time with pairing off or two runs, between which L or a gate may have
changed. Every slot takes every strobe of its own channels, whatever the
other slots name, and keeps its own events.

The window of a slot is a signed start T0 and a bin width of 2^w units, where
w (0 to 7) is the W field of TOF_WINDOW. Bin i (0 to 127) counts the pairs
with

    T0 + i 2^w <= T < T0 + (i + 1) 2^w

and a pair outside the window is not counted. Both window ends lie within
+-16,384 units (+-2,048 cycles), that is T0 >= -16,384 and T0 + 128 x 2^w
<= 16,384. The bins span 30 ns at w = 0 and 3.84 us at w = 7.

Every pair of a start and a stop event of one run and one pairing period
whose T lies inside the window is counted exactly once when

    T0 > -E   and   T0 + 128 x 2^w <= E,   E = 8 (2 DT_min - 1) - S

with DT_min the smaller effective dead time of the two channels in samples
(section 9.3) and S = max(16 (PEAK_WINDOW_max - 2) + 15, 0) + 16 PRE_max, where
PEAK_WINDOW_max and PRE_max are the larger of the two channels' values. Two
strobes of a channel are at least 2 DT - 1 edges apart (two triggers are at
least 2 DT slot edges apart, and a port age is 1 or 2), and the fine field
16 o + q of a pulse of the channel lies in -16 PRE to
max(16 (PEAK_WINDOW - 2) + 15, 0), so no second event of either channel can
fall between the two events of such a pair. With a wider window each event
still pairs only with the latest event of the other role. A pair whose two
events lie at different edges is then formed exactly when no other event of
the earlier event's role lies after the earlier event and at or before the
later one. Events of the later event's role between the two do not prevent
it.

19.3 Runs
---------

The unit is in one of the states below, shown in TOF_STATUS. BUSY is set in
every state but IDLE.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - CLEARING
     - every bin of every slot is being set to 0
   * - PAIRING
     - pairing is on, and the strobes of enabled slots are events
   * - DRAINING
     - pairing is off, and the updates of the last pairs are being written
   * - IDLE
     - nothing runs, and every bin is final

A write of TOF_CTRL with ENABLE = 1 that completes at edge x while the unit
is IDLE turns pairing on. The strobes driven at edges from x + 1 on are
events, and the unit is PAIRING from edge x + 1. A write with ENABLE = 0
that completes at edge y while the unit is PAIRING turns pairing off. The
strobes driven at edges up to y are events and none from y + 1 on. The unit
is DRAINING from y + 1 to y + 16 and IDLE from y + 17. A write with
CLEAR = 0 and with ENABLE = 1 while PAIRING, or ENABLE = 0 while not
PAIRING, changes nothing and is accepted. ENABLE reads 1 while the unit is
PAIRING and 0 otherwise, and the bytes that a write does not strobe keep
that value.

A write of TOF_CTRL.CLEAR = 1 that completes at edge x sets every bin and
TOF_STATUS.SATURATED to 0. The unit is CLEARING from edge x + 1 to x + 136
and IDLE from x + 137. The same clear runs after every reset, from edge 0 to
edge 135, so no count starts from the contents of the bin memories. A reset
also turns pairing off.

While BUSY is set, a write of CLEAR = 1 and a write to TOF_SLOT or
TOF_WINDOW are refused, the latter whatever its strobes, and while DRAINING
or CLEARING a write of ENABLE = 1 is refused. The refusals are listed in
section 19.5. They keep a sweep clear of the updates in flight, and a slot's
channels, classes and window constant while its pairs are formed and binned.
A read of TOF_STATUS shows the state at one edge of the transfer.

19.4 Results
------------

A pair adds one to its bin. Bins are 32 bits wide and saturate at
2^32 - 1. A pair that would pass 2^32 - 1 leaves the bin at 2^32 - 1 and
sets TOF_STATUS.SATURATED within 8 edges of the later edge of its two
events, so before the unit leaves DRAINING. The flag stays set until a
clear. The bins add up over pairing periods and runs until a clear.

Bin i of slot s is read at 0x1000 + 0x200 s + 4 i, one 32-bit word. Writes
to the window are refused as writes to read-only registers. While the unit is
IDLE every read returns the exact value. While it is PAIRING or DRAINING a
read returns the bin's value after the pairs of every event edge up to some
edge m and of none after it, where m is at least the setup edge of the
transfer minus 64 and at most its completion edge (order free). While
CLEARING every bin reads 0. A read waits for an edge at which no pair of its
slot updates the slot's memory. Such an edge comes within 18 edges at any
rate the block's strobes can reach, because a slot forms at most one pair
per strobe of its two channels, so a read completes within the 64 cycles of
section 14.1.

19.5 Registers
--------------

The time-of-flight registers are listed below. The access "busy" is RW,
refused while TOF_STATUS.BUSY is set. Slot s has TOF_SLOT at
0x320 + 8 s and TOF_WINDOW at 0x324 + 8 s.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x300
     - TOF_CTRL
     - RW
     - 0
     - 0 ENABLE, pairing on (section 19.3). 1 CLEAR, acting when written 1,
       reads 0.
   * - 0x304
     - TOF_STATUS
     - RO
     - 0x00000003
     - 0 BUSY, 1 CLEARING, 2 PAIRING, 3 DRAINING, 8 SATURATED
   * - 0x320 + 8 s
     - TOF_SLOT
     - busy
     - 0x00002110 + 0x22 s
     - 3:0 START, channel A. 7:4 STOP, channel B. 11:8 START_CLASSES,
       15:12 STOP_CLASSES, one enable per decision class code. 16 ENABLE.
   * - 0x324 + 8 s
     - TOF_WINDOW
     - busy
     - 0
     - 15:0 T0, signed, in units of 1/8 cycle. 18:16 W, the bin width
       shift w (section 19.2).

The reset value of TOF_SLOT names channel 2s as A and 2s + 1 as B, gamma as
the start class and neutron as the stop class, with the slot disabled. Each
write below returns PSLVERR, changes nothing and raises CFG_ERROR.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Write
     - Refused when
   * - TOF_CTRL
     - CLEAR is 1 while BUSY is set, CLEAR and ENABLE are both 1, or ENABLE
       is 1 while DRAINING or CLEARING
   * - TOF_SLOT
     - BUSY is set, or the new START equals the new STOP
   * - TOF_WINDOW
     - BUSY is set, the new T0 is below -16,384, or the new
       T0 + 128 x 2^w is above 16,384

A write is checked against the state at one edge of its transfer, so a write
that meets a change of state is accepted or refused (order free).

19.6 Procedure
--------------

A measurement is made in these steps.

1. Wait until TOF_STATUS.BUSY reads 0, which it does from edge 136 after
   reset.
2. Write TOF_WINDOW and TOF_SLOT of each slot used, with ENABLE set in
   TOF_SLOT.
3. Write TOF_CTRL.CLEAR = 1 if the previous bins are not to be added to,
   and wait until BUSY reads 0.
4. Write TOF_CTRL.ENABLE = 1, start the run and let it go on for the
   measurement time.
5. Write TOF_CTRL.ENABLE = 0, wait until BUSY reads 0 and read the bins.

20 Gain tracking
================

The gain tracking loop holds the energy calibration of each channel steady
while the gain of its SiPM drifts with temperature and bias. Organic
scintillators show no photopeak, so the reference is the Compton edge of the
gamma spectrum, and the block's own gamma decisions select the pulses. Each
tracked channel has a live gain G, which takes the place of CH_ENERGY.GAIN in
the energy feature (section 6), and a signed accumulator A. Both are kept
for every channel, and tracking is enabled per channel.

20.1 The loop
-------------

A decision counts for the loop when its decision class is gamma (code 0,
after the rule order and the class map of section 8.1, so a saturated or
pile-up pulse never counts) and the bit of its channel is set in
GAIN_CTRL.ENABLE. A late decision (section 10) counts like any other, although
the release stage drops it. With E the energy of the decision's record (feature 6),
E_c the edge energy (GAIN_EDGE), H the half width (GAIN_HALF), a and b the
low and high weights (GAIN_WEIGHT), a counted decision forms

    s = A + a   when E_c - H <= E < E_c   (low window)
    s = A - b   when E_c <= E < E_c + H   (high window)

and a decision outside both windows changes nothing. With K the step
threshold (GAIN_THRESHOLD), the new accumulator and the step are

    s >= K:        A = s - K, up step
    s <= -K:       A = s + K, down step
    otherwise:     A = s, no step

so A keeps the excess over K. Because K is at least max(a, b), A lies in
(-K, K) after every decision and one decision takes at most one step.

The bounds of G are L_G = max(G_0 - M, 0) and U_G = min(G_0 + M, 65,535),
with G_0 the channel's CH_ENERGY.GAIN and M the limit (GAIN_STEP.LIMIT). With
S the step size (GAIN_STEP.STEP), the steps move G as listed below. A step
never passes a bound and never moves G away from [L_G, U_G], also when a
lowered M has left G outside that range.

.. list-table::
   :header-rows: 1
   :widths: 14 22 34 30

   * - Step
     - Condition
     - New G
     - Limit flag
   * - up
     - G < U_G
     - min(G + S, U_G)
     - set when G + S > U_G
   * - up
     - G >= U_G
     - G
     - set
   * - down
     - G > L_G
     - max(G - S, L_G)
     - set when G - S < L_G
   * - down
     - G <= L_G
     - G
     - set

A step cut short or stopped by a bound sets the channel's bit in GAIN_LIMIT
and raises the GAIN_LIMIT interrupt cause (section 14.6). The bit stays set
until a one is written to it. A step that sets the bit at the edge of the
clearing write leaves it set.

The loop settles where the mean drift of A is zero, that is where the rates
of counted gammas in the two windows satisfy r_high / r_low = a / b. The
Compton edge is a falling edge, so the ratio falls as the edge moves down
across the windows. A gain that is too low puts the edge below E_c, more
gammas fall in the low window, A rises and G steps up, and a gain that is too
high steps G down.

20.2 Timing
-----------

The live gain in effect at edge x is the value of G after every decision
with t_d + G_1 <= x, where t_d is the edge at which the decision is
presented to the release stage (section 9.2) and

    G_1 = 4

Every pulse takes its gain once, at edge t_h - G_2, with t_h its holding edge
(section 9.1) and

    G_2 = 20

so its energy is sat21(floor(long x G / 2^ENERGY_SHIFT) + ENERGY_OFFSET) with
G the live gain of its channel in effect at edge t_h - G_2. Both t_d and t_h
are fixed by the trigger edges and the configuration, so the gain of every
pulse follows from the decisions before it. Decisions are presented at most
one per edge, in any order of channels. Two decisions of one channel are
presented at least two edges apart while one bank is used. Across a bank swap
(an old-bank pulse with T_b = 64 followed by the channel's next pulse on a
new bank with T_b = 1) the wait bound of section 9.2 allows them at adjacent
edges, which would need an engine wait of 961 edges at T_max = 64. The loop
takes every sequence of decisions, adjacent decisions of one channel
included.

A read of GAIN_LIVE whose transfer completes at edge x returns the G of every
decision with t_d <= x - 6 and the A of every decision with t_d <= x - 5. A
read of GAIN_LIMIT that completes at edge x shows the bits set by every
decision with t_d <= x - 7 and by no later decision. The cause of a decision's limit bit is set in
IRQ_STATUS at the same edge as the bit. A write of one to a GAIN_LIMIT bit
or to the cause that completes at edge x clears what the decisions with
t_d <= x - 5 set, and a decision with t_d >= x - 4 sets the bit again.

20.3 Settings and modes
-----------------------

Every loop setting (GAIN_CTRL, GAIN_EDGE, GAIN_HALF, GAIN_WEIGHT,
GAIN_THRESHOLD and GAIN_STEP) is written only while STATUS.IDLE is set, as
CH_ENERGY is. STATUS.IDLE counts a decision in the loop's pipeline as in
flight (section 15), so an accepted write never meets an update. An accepted
write that completes at edge x acts as follows, from edge x + 1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Write
     - Effect on G and A
   * - CH_ENERGY of channel c
     - G of channel c is loaded with the new GAIN, and its A is set to 0
   * - GAIN_CTRL
     - A of every channel whose ENABLE bit goes from 0 to 1 is set to 0. A
       channel whose bit goes to 0 keeps its G and A, so its gain is frozen
   * - GAIN_EDGE, GAIN_HALF, GAIN_WEIGHT, GAIN_THRESHOLD
     - A of every channel is set to 0
   * - GAIN_STEP
     - none

An accumulator gathered against old windows or weights would step the gain
the wrong way in the next run, which is why a change of E_c, H, a, b or K
clears every A. G and A persist across runs, because a drift does not stop
between them. A reset sets every G to 256, the reset value of
CH_ENERGY.GAIN, every A to 0 and every GAIN_LIMIT bit to 0. A channel that is
never tracked therefore always runs at its CH_ENERGY.GAIN.

20.4 Choosing the settings
--------------------------

The settings are chosen from a reference gamma spectrum taken or computed
at the wanted gain, that is with the Compton edge of the source's line at
the wanted energy. E_c is set at the energy to be held, on the falling part
of the edge, typically where the spectrum has fallen to half or two thirds
of its value at the edge's maximum. H is set so that both windows lie on the
edge's slope, typically 10% to 20% of E_c. The weights are the counts N_low
and N_high of the reference spectrum in the two windows, scaled to integers
of 1 to 255 with a / b = N_high / N_low. Each step integrates about K / a
low-window gammas, so a larger K gives a smoother and slower gain. S sets
the size of a step, and is chosen below the wanted gain resolution (for
example 1 in 1,000 of G_0). M bounds the excursion from G_0 and so guards
against a source change or a run without gammas in the windows.

20.5 Registers
--------------

The gain tracking registers are listed below. GAIN_LIVE of channel c is at
0x1C0 + 4 c.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x180
     - GAIN_CTRL
     - idle
     - 0
     - 15:0 ENABLE, one bit per channel
   * - 0x184
     - GAIN_EDGE
     - idle
     - 0x00001000
     - 20:0 E_c, signed
   * - 0x188
     - GAIN_HALF
     - idle
     - 0x00000400
     - 20:0 H
   * - 0x18C
     - GAIN_WEIGHT
     - idle
     - 0x00000101
     - 7:0 LOW, the weight a. 15:8 HIGH, the weight b.
   * - 0x190
     - GAIN_THRESHOLD
     - idle
     - 0x00000040
     - 15:0 K
   * - 0x194
     - GAIN_STEP
     - idle
     - 0x00400001
     - 15:0 STEP, the step size S. 31:16 LIMIT, the limit M.
   * - 0x198
     - GAIN_LIMIT
     - W1C
     - 0
     - 15:0 limit flag of each channel
   * - 0x1C0 + 4 c
     - GAIN_LIVE
     - RO
     - 0x00000100
     - 15:0 G, the live gain. 31:16 A, signed.

Each write below returns PSLVERR, changes nothing and raises CFG_ERROR. The
range checks use the value after the strobed bytes are merged and the current
values of the other registers.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Write
     - Refused when
   * - any loop setting
     - STATUS.IDLE is clear
   * - GAIN_EDGE
     - the new E_c - H is below -2^20, or the new E_c + H is above
       2^20 - 1
   * - GAIN_HALF
     - the new H is 0, E_c - H is below -2^20, or E_c + H is above
       2^20 - 1
   * - GAIN_WEIGHT
     - the new a or b is 0, or the larger of them is above K
   * - GAIN_THRESHOLD
     - the new K is below max(a, b) or above 32,767
   * - GAIN_STEP
     - the new S is 0

Every M from 0 to 65,535 is in range. A write
to GAIN_LIVE is refused as a write to a read-only register, without
CFG_ERROR. GAIN_LIMIT is written at any time.

20.6 Procedure
--------------

Tracking is set up in these steps, with STATUS.IDLE set.

1. Write CH_ENERGY of each channel with its nominal gain G_0, which also
   loads its G and clears its A.
2. Write GAIN_EDGE, GAIN_HALF, GAIN_THRESHOLD, GAIN_WEIGHT and GAIN_STEP,
   raising K before the weights where the new weights exceed the current K.
3. Write GAIN_CTRL with the channels to track, and start the run.
4. Read GAIN_LIVE at any time to follow the gains, and GAIN_LIMIT or the
   GAIN_LIMIT cause to find a channel that has reached a bound.
