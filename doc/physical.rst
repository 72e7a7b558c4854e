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

The clock clk_i has a period of 1,875 ps (533.33 MHz). Every data input and
every output has a delay of 375 ps to clk_i, so a path from a port of a block
to its first register, or from its last register to a port, has 1,500 ps.
The timing exceptions are listed in the following table.

==========  ==============  ===================================================
Port        Exception       Reason
==========  ==============  ===================================================
sync_i      false path      asynchronous, enters through a two-flop synchronizer
rst_ni      false path      in cm_top only, where it enters the reset
                            synchronizer
==========  ==============  ===================================================

In a unit, rst_ni is the output of the reset synchronizer of cm_top, so the
layout times its release with the same input delay as a data port. Synthesis
leaves rst_ni untimed because the reset net is unbuffered before placement.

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
CORE_UTILIZATION        40 (12 for cm_adc)             cm_adc is sized for its
                                                       4,411 port bits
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
HOLD_SLACK_MARGIN       20 ps                          margin at the BC corner
TNS_END_PERCENT         100                            repair every path
POST_FINAL_REPORT_TCL   syn/pnr/corner_report.tcl      slack per corner and
                                                       unrouted nets
======================  =============================  ========================

The netlist of each block enters the flow by SYNTH_NETLIST_FILES, built with
the cells that the platform bars from the flow also barred in synthesis.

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

Every block but cm_hist was laid out from the RTL of the two model banks
(Comrie-PSD Interface Specification, section 17). cm_pair and cm_adc hold no
bank logic, but were laid out again because the bank fields widened the
configuration types at their ports. cm_hist keeps the figures of its earlier
layout, because its RTL and the package types it uses have not changed since.
cm_tree, cm_rel, cm_regs, cm_dma, cm_arb, cm_pair, cm_fab, cm_msr and cm_tof
were laid out on the final RTL of this tree, which holds the time-of-flight
unit. The crossing offset widened the pulse context at the ports of cm_arb,
cm_tree, cm_fab and cm_dma, cm_rel and cm_regs gained the fine store and the
time-of-flight registers, cm_pair forms the offset, and cm_msr takes the
shared bin array. cm_time, cm_adc and cm_hist keep the rows of their earlier
layouts, because their RTL and the package types they use have not changed
since. cm_gain, the gain tracking unit, was laid out on its own RTL at the
shared settings, which it needs no exception to. Its worst setup path at WC
runs from the energy port to the stage 1 addends. cm_regs was laid out again
with the gain tracking registers, and the other blocks keep their rows,
because their RTL and the package types at their ports are unchanged by gain
tracking.

==========  ======  ======  ========  ======  ========  ========  ========  ========  ========  ===  ======
Block        Cells  Macros  Area um2  Util %  WC setup   WC hold  BC setup   BC hold  Unrouted  DRC  Result
==========  ======  ======  ========  ======  ========  ========  ========  ========  ========  ===  ======
cm_tree     32,894      27    22,952    41.2     136.1      47.4     949.7      19.9         0    0  pass
cm_time      7,941       0     1,071    43.8     377.5      52.1     963.3      21.4         0    0  pass
cm_rel      12,784       1     2,009    42.5     330.6      75.0     918.3      23.7         0    0  pass
cm_regs     48,549       0     6,617    46.4     411.4      75.2    1067.0      32.3         0    0  pass
cm_adc       4,628       0       559    15.0     897.7      86.9    1216.0      40.2         0    0  pass
cm_hist      5,298       2     7,072    40.9     274.2      94.8     897.3      26.5         0    0  pass
cm_dma      23,081       0     3,280    42.8     118.7      57.7     833.8      25.3         0    0  pass
cm_arb      21,965       0     2,883    45.3     651.4      85.9    1192.6      39.3         0    0  pass
cm_pair     14,958       2     3,468    42.5     156.6      44.5     650.0      18.2         0    0  pass
cm_fab      20,058       1     3,105    44.2     797.2      58.2    1033.5      18.2         0    0  pass
cm_msr       8,262       3     4,861    41.2     228.9      59.2    1084.6      19.2         0    0  pass
cm_tof      13,029       8     3,635    42.8     425.3      53.8    1046.1      17.0         0    0  pass
cm_gain      4,598       0       591    48.4     199.9      56.3     874.2      24.3         0    0  pass
==========  ======  ======  ========  ======  ========  ========  ========  ========  ========  ===  ======

The layouts ran on a shared 8-core machine with a load average of 8 to 30,
two at a time with two threads each. cm_msr, cm_arb, cm_pair, cm_dma and
cm_tree took 35 minutes in all, cm_fab 5 minutes on its hand placement, and
cm_regs and cm_rel 25 minutes. cm_tof took 2.2 minutes on its hand placement,
synthesis included, laid out alone at a load average of about 16. cm_gain
took 0.9 minutes, synthesis included, laid out alone at a load average of
about 18.

5 Equivalence and gate level
============================

make equiv proves the routed netlist of each block equal to its RTL, with
the RAM macros compared at their pins. The results are listed in the
following table. cm_gain and cm_regs were checked on their layouts of
this tree, and the other blocks on the layouts of the table in section 4.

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

make gate synthesizes cm_top (make synth) and runs ten tests on its netlist
in the second simulator, with the ASAP7 cell models and the macro models of
dv/gate. Every register and memory word starts unknown. The testbench is
built with GATE_LEVEL defined, which drops its probe of the feature context
depth, because the netlist has no such signal. The fine fields at the input
of cm_tof are taken from the same port of the netlist, because synthesis
keeps the hierarchy of cm_tof. The gain tracking tests read the unit through
the registers and the record ring alone and probe nothing inside the
netlist. The bound checkers are not compiled into the gate-level build. The
results are listed in the following table.

==========================  ==================================================  ======
Test                        Checks                                              Result
==========================  ==================================================  ======
gate_one_pair_one_tree      one pair end to end through the one-tree model,     pass
                            every strobe, record and register read against the
                            model
gate_capture_windows        waveform windows of one pair through the capture    pass
                            reader and the staging buffer macro, every ring
                            entry against the model
gate_reset_x                in reset, every control output known and low; for   pass
                            512 cycles after reset and through one register
                            read, every control output known
gate_tof_edges              every phase of tof_edges on eight slots, with       pass
                            same-edge and earlier-event pairs, every fine field
                            at the input of cm_tof, every bin of every slot
                            read against the model after each phase, and
                            TOF_STATUS read through each clear sweep
gate_tof_registers          every refusal of the time-of-flight registers at    pass
                            each edge of the drain and of the clear sweep,
                            TOF_STATUS at those edges, and bin reads while
                            pairs are formed
gate_tof_reset              pairing from the end of the reset sweep, a reset    pass
                            while pairing under traffic, and every bin against
                            the model after each
gate_tof_sustained          16 x 1 Mcps for 200 us with flight pairs on four    pass
                            slots, every bin against the model and the peaks
                            against the flight times
gate_gain_edges             every phase of gain_edges, each energy recomputed   pass
                            from the record's long sum and a replay of the
                            loop, every G, A and step count against the model
gate_gain_registers         every refusal and reset value of the gain           pass
                            registers, GAIN_LIVE and GAIN_LIMIT read one edge
                            either side of their lags, the cause and irq_o
gate_gain_reset             a reset under traffic with tracking on, the reset   pass
                            values after it, and the loop stepping both ways
                            afterwards
==========================  ==================================================  ======

The control outputs are the decision strobes, axi_awvalid_o, axi_wvalid_o,
axi_bready_o, irq_o, pready_o and pslverr_o. A macro model returns the old
word on a write and X after a cycle without an access, as the RTL memory
models do, so the netlist is held to the same rule. Every test passed on
this tree. make gate took about 6 minutes, synthesis included, with three
tests at a time on a shared 8-core machine. The longest tests were
gate_tof_sustained (2.2 minutes) and gate_tof_edges (2.1 minutes), and
gate_gain_edges took 1.5 minutes.

The other tests of the time-of-flight unit count no bin of slot 0 past 1. A
netlist with bit 1 of the write data of slot 0's bin macro tied low passed
gate_tof_edges, gate_tof_registers and gate_tof_reset, and failed
gate_tof_sustained, whose peak bins of slot 0 read 0 and 1 where the model
held 12 and 27. The test list of make test runs tof_reset from a random
start state, but on the netlist that start ran far too slowly, so
gate_tof_reset starts from unknown values like every other gate-level test.
gate_gain_reset also starts from unknown values, and its run from a random
start state is left to the test list of make test.

6 Limits
========

The paths between blocks are not timed across the block boundary. They are
budgeted by the port delays of section 2, which give each side 1,500 ps of
the cycle. The reset of a unit is timed from its port, not through the reset
tree of the whole design. The blocks are not assembled into one layout.
