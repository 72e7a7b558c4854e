.. ============================================================================
.. physical.rst : layout, equivalence and gate-level sign-off
.. ============================================================================

================================
Comrie-PSD Physical Design
================================

1 Design
========

The full design is well past 40,000 cells, so it is laid out unit by unit.
Each block is synthesized alone, placed and routed by the stock flow of
OpenROAD-flow-scripts on the ASAP7 platform, and signed off at the WC and BC
corners. Every block takes the same flow settings (syn/pnr/config.mk) and the
same constraints (syn/cm_top.sdc). The blocks are listed in the following
table.

==========  =================================================  ==============
Block       Contents                                           Macros
==========  =================================================  ==============
cm_tree     tree engine, node and leaf RAMs per bank, records  27
cm_time     timestamp and eight CFD lanes                      none
cm_rel      release queues and fine store                      1
cm_regs     registers, model banks, counters and latency       none
            calculator
cm_adc      sample capture                                     none
cm_hist     histogram                                          2
cm_dma      AXI4 ring writer                                   none
cm_arb      holding slots and arbiter                          none
cm_pair     cm_front, cm_wbuf and cm_feat of pair 0            2
cm_fab      record queues, capture reader and staging buffer   1
cm_msr      multiplicity analyzer, history and bin RAMs        3
cm_tof      time-of-flight unit and its eight bin RAMs         8
cm_gain     gain tracking pipeline, live gains and             none
            accumulators
==========  =================================================  ==============

cm_pair (rtl/cm_pair.sv) holds the three units of one channel pair, and
cm_top instantiates it once for each of its eight pairs, so the laid-out
block is the RTL of the chip. The pairs differ only in the PAIR parameter,
so pair 0 stands for all of them. The staging buffer of cm_fab is one
fakeregfile_128x64 macro behind cm_ram_1r1w.

cm_tree holds twelve macros for each of the two model banks and three for
its record buffer. A bank takes one to four macros for the node memory of
each level and one fakeram7_2048x39 for its leaf pairs. The 27 macros fit
the core at the shared settings. cm_msr holds one fakeram7_2048x39 for its
history and one fakeregfile_64x64 for each of its two histograms. cm_tof
holds one fakeregfile_128x64 for the bins of each slot, and cm_rel one for
its fine store.

2 Constraints
=============

The clock clk_i has a period of 1,875 ps (533.33 MHz). Every block is laid
out to the port delays of the following table, given against clk_i.

==================  ===========  ===========
Ports               Maximum      Minimum
==================  ===========  ===========
data inputs         375 ps       0 ps
rst_ni of a unit    375 ps       0 ps
outputs             375 ps       0 ps
==================  ===========  ===========

The maximum delay leaves 1,500 ps of the cycle for a path from an input port
to the first register, and for a path from the last register to an output
port. It is a figure that each block is laid out to on its own, not a share
of the cycle between two blocks, because both sides of a block boundary are
given 1,500 ps (section 7).

The minimum delay is 0 ps at every port. An input is driven by a register of
another block, or of the logic outside cm_top, which can change a few tens
of picoseconds after the clock edge. The hold check of a path from an input
port therefore takes no arrival time from its driver, and such paths are
repaired for hold like internal paths. An output may change no earlier than
the clock edge at its port.

The timing exceptions are listed in the following table.

==========  ==============  ===================================================
Port        Exception       Reason
==========  ==============  ===================================================
sync_i      false path      asynchronous, enters through a two-flop synchronizer
rst_ni      false path      in cm_top only, where it enters the reset
                            synchronizer
==========  ==============  ===================================================

In a unit, rst_ni is the output of the reset synchronizer of cm_top, so the
layout times its release (recovery and removal) with the delays of a data
input. Synthesis leaves rst_ni untimed because the reset net is unbuffered
before placement.

3 Flow settings
===============

The settings that differ from the platform's defaults are listed in the
following table.

======================  =============================  ========================
Variable                Value                          Reason
======================  =============================  ========================
CORNER, CORNERS         WC, and WC BC                  sign-off at both corners
WC_LIB_FILES,           cells of the corner and the    the macros have one
BC_LIB_FILES            macro Liberty files            Liberty view
ADDITIONAL_LEFS,        the seven macros in use
ADDITIONAL_LIBS
GDS_ALLOW_EMPTY         fake.*                         the macros have no GDS
CORE_UTILIZATION        40 (12 for cm_adc, 25 for      cm_adc is sized for its
                        cm_arb)                        4,411 port bits, cm_arb
                                                       for its hold buffers
CORE_ASPECT_RATIO       2 for cm_hist, 3 for cm_msr    the 167 um tall RAMs
MACRO_PLACEMENT_TCL     syn/pnr/cm_tof_macros.tcl      pin edges of the
                        and cm_fab_macros.tcl for      fakeregfile_128x64
                        cm_tof and cm_fab              macros between the M5
                                                       power straps
PLACE_DENSITY           0.60
MACRO_PLACE_HALO        2 2
PLACE_PINS_ARGS         every track                    cm_regs has 4,850 port
                                                       bits
SETUP_SLACK_MARGIN      10 ps
HOLD_SLACK_MARGIN       20 ps                          margin at both corners
TNS_END_PERCENT         100                            repair every path
POST_CTS_TCL            syn/pnr/hold_repair.tcl for    hold repair past the
                        cm_arb and cm_adc              buffer cap
POST_FINAL_REPORT_TCL   syn/pnr/corner_report.tcl      slack per corner and
                                                       unrouted nets
======================  =============================  ========================

The netlist of each block enters the flow by SYNTH_NETLIST_FILES, built with
the cells that the platform bars from the flow also barred in synthesis.

Each pulse bit of a pair record enters cm_arb at its port and reaches the
holding slots of both channels of the pair through one mux, so some 4,500
flops take their data almost straight from a port. Their clock arrives some
145 ps after the port edge at WC, and each of these paths needs a chain of
hold buffers. The stock repair adds buffers up to 20 percent of the
instances and then stops. On the shared settings it stopped there both after
the clock tree and after global routing, and cm_arb ended with hold slacks of
-116.5 ps at WC and -77.4 ps at BC at the holding slots, cm_adc with
-32.0 ps and -31.7 ps at its seeded registers. The two blocks therefore
repair hold once more after the clock tree without that cap
(syn/pnr/hold_repair.tcl), and cm_arb is placed at 25 percent utilization to
leave room for its chains.

A fakeregfile_128x64 has some 220 pins on one 33.6 um edge on M4, one to a
track. Where the macro placer left such an edge within about half a micron of
an M5 power strap, the strap's vias down to the M2 rails took the M4 tracks
beside the pins, and the router ended with hundreds of spacing faults and
shorts there (cm_tof with the shared halo and with a 6 um halo, and cm_fab
after a change of its netlist). The two blocks therefore place their macros
by hand, each pin edge midway between two straps of the 5.4 um pitch. cm_tof
stands its eight bin RAMs in two rows of four, with the pin edges of each two
facing each other across a channel of cells.

4 Results
=========

A block passes with every net routed, no DRC violation left by the router and
no negative setup or hold slack at either corner. The results of make pnr are
listed in the following table, as printed by make pnr-report. Cells are the
standard cells after routing without fill cells, area is the standard-cell
and macro area and slack is in picoseconds.

Every block was laid out on this tree to the port delays of section 2, with
the settings of section 3. On this tree cm_front takes its rising edges by the
crossing rule of the Comrie-PSD Interface Specification, section 5.5, and
cm_pair is the only block that holds it. The other twelve blocks gave the
same rows as their layouts before that change.

==========  ======  ======  ========  ======  ========  ========  ========  ========  ========  ===  ======
Block        Cells  Macros  Area um2  Util %  WC setup   WC hold  BC setup   BC hold  Unrouted  DRC  Result
==========  ======  ======  ========  ======  ========  ========  ========  ========  ========  ===  ======
cm_tree     37,868      27    23,428    42.0      86.2      41.1     863.8      18.5         0    0  pass
cm_time     10,279       0     1,258    51.8     164.3      52.3     861.0      23.6         0    0  pass
cm_rel      13,082       1     2,042    43.3     307.7      75.6     911.6      25.9         0    0  pass
cm_regs     51,842       0     6,914    48.5     102.5      81.1     831.5      34.8         0    0  pass
cm_adc       6,335       0       707    18.9     585.5      85.9    1074.8      35.6         0    0  pass
cm_hist      6,508       2     7,181    41.5      45.6     103.0     805.4      44.3         0    0  pass
cm_dma      27,803       0     3,674    47.9      32.9      56.7     789.1      23.2         0    0  pass
cm_arb      40,977       0     4,708    46.1     524.3      89.5    1060.9      29.7         0    0  pass
cm_pair     17,487       2     3,731    45.3     170.8      45.6     654.1      19.4         0    0  pass
cm_fab      23,589       1     3,417    48.6     431.6      58.3     997.3      18.9         0    0  pass
cm_msr       9,674       3     4,980    42.2     269.6      57.9     999.3      18.3         0    0  pass
cm_tof      14,651       8     3,770    44.4     348.3      62.2     970.3      12.7         0    0  pass
cm_gain      6,460       0       749    61.2      87.1      55.8     824.2      22.2         0    0  pass
==========  ======  ======  ========  ======  ========  ========  ========  ========  ========  ===  ======

The worst hold slack at BC is 12.7 ps, at a write data pin of a bin RAM of
cm_tof. In cm_adc, cm_arb, cm_hist and cm_gain the worst hold path at BC
starts at an input port, and in the other blocks it is internal, most often
into a RAM pin. The worst setup slack at WC is 32.9 ps, in cm_dma on the
space count of the waveform ring. Setup slack at WC fell in most blocks
(cm_hist from 274.2 ps to 45.6 ps). In cm_dma, cm_hist and cm_gain the worst
setup path ends in a chain of five to seven hold buffers, put in for a short
path into the same register, and in cm_dma and cm_hist that setup path
starts at an input port. The worst setup path of cm_pair has no register on
it. It runs from the energy offset of channel 0 at the input port through the
calibration adder of cm_feat to the energy of the record at the output port,
so it is timed whole only in the synthesis of the full design (section 7).
Its worst internal path ends in stage 1 of cm_front, at 191.8 ps. The worst
hold path of cm_pair at BC is the shift of one entry of the sample history of
cm_front into the next.

cm_pair has wide ports into registers, as cm_arb and cm_adc have, but the
stock repair closed its hold without reaching the buffer cap. It therefore
keeps the shared settings and takes no second hold repair.

The hold buffers are counted in the following table from the repairs after
the clock tree and after global routing. The growth is taken against the
cells of the block's previous layout on the earlier constraints. cm_gain and
cm_hist, laid out once more on the earlier constraints for comparison, gave
their previous rows exactly and took no hold buffer, so the growth can be
taken as the hold repair of the port paths. The growth of cm_pair also holds
the changes of cm_front since its previous layout.

==========  ============  ==============  ========
Block       Hold buffers  Previous cells  Growth
==========  ============  ==============  ========
cm_tree            5,951          32,894     4,974
cm_time            2,350           7,941     2,338
cm_rel               422          12,784       298
cm_regs            3,370          48,549     3,293
cm_adc             1,710           4,628     1,707
cm_hist            1,209           5,298     1,210
cm_dma             4,683          23,081     4,722
cm_arb            18,652          21,965    19,012
cm_pair            2,854          14,958     2,529
cm_fab             3,565          20,058     3,531
cm_msr             1,562           8,262     1,412
cm_tof             1,830          13,029     1,622
cm_gain            1,857           4,598     1,862
==========  ============  ==============  ========

The layouts ran one at a time with four threads each, on a shared 8-core
machine at a load average of 9 to 16. The thirteen blocks took 22 minutes in
all, synthesis included, and the flow of one block took 0.8 to 3.1 minutes,
cm_regs and cm_tree the longest. cm_pair took 1.3 minutes. The second hold
repair of cm_arb and cm_adc runs inside their flow.

5 Synthesis of the full design
==============================

make synth synthesizes cm_top whole, with the hierarchy of every unit kept,
and times it by an estimate of the layout before placement, built for 90
percent of the period. A channel's cells are half of those of cm_front,
cm_wbuf and cm_feat of one pair, RAM macros excluded. The figures of the
pair datapath on this tree are listed in the following table.

=====================================  ======================  ==============
Figure                                 Measured                Target
=====================================  ======================  ==============
Cells per channel                      5,780                   under 6,000
Cells per pair                         11,560
Cells of one cm_front                  3,477 to 3,540
Worst setup slack, slow corner         +198.4 ps               at least 188 ps
=====================================  ======================  ==============

The worst path of the design lies in cm_feat of pair 6, from token_q into
hold_decrement_q. cm_front synthesized alone (make synth TOP=cm_front
SYNTH_KEEP=cm_front AREA_GROUPS=front:cm_front:1:6000) counts 3,540 cells,
and its worst path, at +197.6 ps, runs from BASELINE_SHIFT at its input into
the baseline register.

6 Equivalence and gate level
============================

make equiv proves the routed netlist of each block equal to its RTL, with
the RAM macros compared at their pins. The results are listed in the
following table. Every block was checked on its layout of section 4. The
thirteen checks took 1.2 minutes in all, and that of cm_pair 7 seconds.

==========  ==================  ===========
Block       Macros              Result
==========  ==================  ===========
cm_tree     27                  equivalent
cm_time     none                equivalent
cm_rel      1                   equivalent
cm_regs     none                equivalent
cm_adc      none                equivalent
cm_hist     2                   equivalent
cm_dma      none                equivalent
cm_arb      none                equivalent
cm_pair     2                   equivalent
cm_fab      1                   equivalent
cm_msr      3                   equivalent
cm_tof      8                   equivalent
cm_gain     none                equivalent
==========  ==================  ===========

The check runs in mode replace with registers free, so a register may be
merged, copied or moved by synthesis and the router.

make gate synthesizes cm_top (make synth) and runs twelve tests on its netlist
in the second simulator, with the ASAP7 cell models and the macro models of
dv/gate. Every register and memory word starts unknown. The testbench is
built with GATE_LEVEL defined, which drops its probe of the feature context
depth, because the netlist has no such signal. The fine fields at the input
of cm_tof are taken from the same port of the netlist, because synthesis
keeps the hierarchy of cm_tof. The gain tracking tests read the unit through
the registers and the record ring alone and probe nothing inside the
netlist. The bound checkers are not compiled into the gate-level build. The
results are listed in the following table.

==========================  ==================================================  ======  ========
Test                        Checks                                              Result  Time (s)
==========================  ==================================================  ======  ========
gate_one_pair_one_tree      one pair end to end through the one-tree model,     pass      40.4
                            every strobe, record and register read against the
                            model
gate_capture_windows        waveform windows of one pair through the capture    pass      31.4
                            reader and the staging buffer macro, every ring
                            entry against the model
gate_reset_x                in reset, every control output known and low; for   pass       4.0
                            512 cycles after reset and through one register
                            read, every control output known
gate_tof_edges              every phase of tof_edges on eight slots, with       pass     135.2
                            same-edge and earlier-event pairs, every fine
                            field at the input of cm_tof, every bin of every
                            slot read against the model after each phase, and
                            TOF_STATUS read through each clear sweep
gate_tof_registers          every refusal of the time-of-flight registers at    pass     114.6
                            each edge of the drain and of the clear sweep,
                            TOF_STATUS at those edges, and bin reads while
                            pairs are formed
gate_tof_reset              pairing from the end of the reset sweep, a reset    pass     102.0
                            while pairing under traffic, and every bin against
                            the model after each
gate_tof_sustained          16 x 1 Mcps for 200 us with flight pairs on four    pass     190.5
                            slots, every bin against the model and the peaks
                            against the flight times
gate_gain_edges             every phase of gain_edges, each energy recomputed   pass     127.6
                            from the record's long sum and a replay of the
                            loop, every G, A and step count against the model
gate_gain_registers         every refusal and reset value of the gain           pass      50.0
                            registers, GAIN_LIVE and GAIN_LIMIT read one edge
                            either side of their lags, the cause and irq_o
gate_gain_reset             a reset under traffic with tracking on, the reset   pass      70.2
                            values after it, and the loop stepping both ways
                            afterwards
gate_pileup_on_fall         a pulse of 500 codes five samples after one of      pass      35.5
                            3,000 codes, six times, each second pulse a
                            counted loss and each first record marked pile-up
gate_one_edge_per_rise      one pulse whose rise starts with two small steps,   pass      33.6
                            six times, with no loss and no record marked
                            pile-up
==========================  ==================================================  ======  ========

The control outputs are the decision strobes, axi_awvalid_o, axi_wvalid_o,
axi_bready_o, irq_o, pready_o and pslverr_o. A macro model returns the old
word on a write and X after a cycle without an access, as the RTL memory
models do, so the netlist is held to the same rule. Every test passed on
this tree, whose cm_front takes rising edges by the crossing rule. The times
in the table are those of each simulation. make gate took 8.8 minutes, of
which synthesis took half a minute, with two tests at a time on a shared
8-core machine at a load average of 8 to 16.

The other tests of the time-of-flight unit count no bin of slot 0 past 1. A
netlist with bit 1 of the write data of slot 0's bin macro tied low passed
gate_tof_edges, gate_tof_registers and gate_tof_reset, and failed
gate_tof_sustained, whose peak bins of slot 0 read 0 and 1 where the model
held 12 and 27. The test list of make test runs tof_reset from a random
start state, but on the netlist that start ran far too slowly, so
gate_tof_reset starts from unknown values like every other gate-level test.
gate_gain_reset also starts from unknown values, and its run from a random
start state is left to the test list of make test.

7 Limits
========

Paths between blocks are not timed across the block boundary in any layout.
Each side of a port is laid out against the maximum delay of 375 ps, so a
path from a register of one block to a register of the next is checked only
as two halves of up to 1,500 ps each, which together can take 3,000 ps of
the 1,875 ps cycle. Such a path is timed whole only in the synthesis of the
full design (make synth), by an estimate of the layout before placement.

The hold check at an input port takes its driver to change at the clock
edge at the port, with no clock tree or clock-to-output delay of its own.
The capturing register sees the edge after the tree of its block (some
90 ps at BC and 145 ps at WC in cm_arb), so the check holds as long as the
clock reaches the ports of two blocks together. The skew between the clock
ports of two blocks is not modelled.

The reset of a unit is timed from its port, not through the reset tree of
the whole design. The blocks are not assembled into one layout.
