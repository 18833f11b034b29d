================================
Maratea-C2C Implementation Notes
================================

1. Flow
=======

Both builds are synthesized with the stock OpenROAD flow on the ASAP7 PDK at
the core clock of 333 MHz (3,000 ps), with the sideband clocks of build B at
125 MHz (8,000 ps). Units are synthesized on their own as their
RTL lands, so that long paths are found before the whole top is assembled.
The configuration (``syn/config.mk``) and the constraints
(``syn/constraints.sdc``) are the same for every unit and for the top. Only
the top module and its file list change.

The flow settings are listed in the table below.

===================== ==========================================================
Setting               Value
===================== ==========================================================
Frontend              slang, assertions ignored, ``SYNTHESIS`` and
                      ``MC_FAKERAM`` defined
Coarse synthesis      ``-noabc``, final mapping by the flow's timing-driven ABC
                      script at 3,000 ps
Standard cells        ASAP7 RVT, NLDM models
Macros                ``fakeram7_256x256``, ``fakeram7_64x256``,
                      ``fakeregfile_128x64``, ``fakeregfile_64x64``,
                      ``fakeregfile_32x46``
Macro halo            2 um each side
Core utilization      40%
===================== ==========================================================

1.1 Corners
-----------

Two corners are defined. Synthesis timing reports setup at the slow corner,
and a routed layout is signed off with setup and hold at both corners. The
macros use the same library file in both corners.

====== =================================== ===========================
Corner Libraries                           Check
====== =================================== ===========================
WC     ASAP7 RVT SS, fakeram               Setup and hold after layout
BC     ASAP7 RVT FF, fakeram               Setup and hold after layout
====== =================================== ===========================

1.2 Memories
------------

The single-port RAM wrapper ``mc_ram_sp`` maps to ASAP7 fakeram macros when
``MC_FAKERAM`` is defined. A depth that is a multiple of 256, or from 65 to
255, uses ``fakeram7_256x256``, any other depth ``fakeram7_64x256``, tiled in
rows and columns. The macros are black boxes in synthesis and are timed from their
liberty views.

The register file wrapper ``mc_rf_1r1w`` maps every file over 4,096 bits to
the fakeregfile macros under the same define, tiled from
``fakeregfile_128x64`` (depth of 128 or more), ``fakeregfile_64x64`` or
``fakeregfile_32x46``. The macro views give no order between a read and a
write of one entry at the same edge, so the wrapper holds each write for one
cycle and forwards it to a read of the same entry. A flip-flop file can take
the same held write with the ``HOLD_WRITE`` parameter, which the staging
buffer uses to end its late write enables at one flop. The descriptor links of
``mc_rxbuf`` take 32 ``fakeregfile_128x64`` macros and its cells 8
``fakeram7_256x256`` macros.

Both wrappers take a ``MACRO`` parameter that maps an array of any size to
the macros under ``MC_FAKERAM``. A register file mapped this way always takes
the held write. The staging buffer uses it for its link and cell header
files (34 ``fakeregfile_128x64`` in all with the channel files), and each
lane of ``mc_lane_rx`` for its 32 x 66 deskew file (two ``fakeregfile_32x46``
per lane), which are below 4,096 bits but would otherwise take most of their
units' cells in flip-flops and read selects.

Every other array is built from flip-flops. The slang frontend runs with
``--no-implicit-memories`` because per-channel and per-cell tables written
from unrolled loops become Yosys memories with one write port per loop
iteration, whose write priority pass does not finish. Indexed updates are
therefore written as an AND of two predecoded halves of the index, in
generate loops.

1.3 Hierarchy
-------------

Each top is read from its own file list and instantiates the modules listed
in the table below. The transmit units sit in ``mc_tx_path`` and the receive
units in ``mc_rx_path``, so the same two modules are synthesized in both
builds. ``rtl/mc_build_b.f`` lists both build B tops for the testbench.

============== ======================= ==========================================================
Top            File list               Modules instantiated
============== ======================= ==========================================================
mc_top_duplex  ``rtl/mc_top_duplex.f`` mc_sync_reset, mc_tx_path, mc_link_phy, mc_rx_path, mc_csr
mc_top_tx      ``rtl/mc_top_tx.f``     mc_sync_reset (core and sideband), mc_sbfc_rx, mc_tx_path,
                                       mc_link_phy_tx, mc_csr
mc_top_rx      ``rtl/mc_top_rx.f``     mc_sync_reset (core and sideband), mc_link_phy_rx,
                                       mc_rx_path, mc_sbfc_tx, mc_csr
============== ======================= ==========================================================

1.4 Reduced configuration
-------------------------

Layout and the gate-level checks of a whole top need a smaller design than
the full configuration. ``CFG_REDUCED`` in ``mc_pkg`` keeps every format,
lane, buffer and protocol parameter of build A and cuts only the channel
count, as listed in the table below. The staging and receive buffers keep
their full size, so their RAMs and register files stay macros as at full
size. The logic that the reduced size leaves out is the per-channel logic
(counters, limit and deficit registers, statistics and their selects), which
repeats the same logic for every channel.

=================== ========== ===========
Parameter           ``CFG_A``  Reduced
=================== ========== ===========
Channels            256        16
=================== ========== ===========

Channel numbers keep their 8-bit link width, so traffic at this size must
stay on channels 0 to 15. Wrappers in ``syn/reduced`` instantiate a unit or a
top with ``CFG_REDUCED``, and ``make synth`` or ``make pnr`` takes them by
name (``SYN_TOP=mc_top_duplex_reduced``, ``SYN_TOP=mc_txcred_reduced
SYN_UNIT=txcred``). The full size is covered by ``make synth`` alone.

2. Constraints
==============

Every unit port is taken to meet a register in the neighbouring unit. The
budget gives 40% of the period to the neighbour on each side of the boundary,
so a path from an input port to a register of the unit has 60% of the period,
and a combinational path from an input port to an output port has 20%. The
minimum delays stand for a neighbour that launches from a flip-flop with no
logic after it, and are used for hold.

The constraint values are listed in the table below (times in ps).

======================== ======= ==========================================
Constraint               Value   Applies to
======================== ======= ==========================================
Clock period             3000    ``clk``
Clock uncertainty, setup 50      ``clk``
Clock uncertainty, hold  10      ``clk``
Input delay, maximum     1200    Every input except ``clk``
Input delay, minimum     150     Every input except ``clk``
Output delay, maximum    1200    Every output
Output delay, minimum    150     Every output
Driving cell             BUFx2   Every input except ``clk``
Output load              2 fF    Every output
False path               from    ``rst_n``
======================== ======= ==========================================

The reset port is a false path because reset is asserted asynchronously and
released through ``mc_sync_reset``. The clock is never relaxed to make a unit
pass.

The sideband ports of build B are timed against their own clocks. The
transmit side launches data and the forwarded clock edge aligned, so its
outputs must settle within 1 ns of each edge of ``sb_clk``. The receive side
sees the clock 2 ns after the data edge with 0.5 ns of skew either way, which
gives input delays of 1,500 to 2,500 ps against both edges of ``sb_rx_clk``.
Every path between the core clock and a sideband clock is a Gray-coded
pointer, a handshake or a two-flop synchronizer. It is held to one core period
by a maximum delay, so that the bits of a Gray code or a held word never skew
by more than the destination samples, and hold is not checked across the
domains.

3. Running
==========

A unit is synthesized and timed with ``make synth``. ``SYN_TOP`` names the
module. A unit that is not yet listed in the top file list is read from the
RTL files of its unit test list, named by ``SYN_UNIT`` (the folder under
``dv/unit``). For example:

.. code-block:: sh

   make synth SYN_TOP=mc_lane_rx SYN_UNIT=lane BUILD=build/syn

The flow output goes to ``<BUILD>/flow/<module>``. After synthesis,
``syn/timing.tcl`` loads the netlist with the constraints and writes the cell
count, the worst setup slack at the slow corner, the ten worst endpoints with
their logic depth, the worst register-to-register path, and the full report
of the worst path to ``logs/asap7/<module>/base/1_4_timing.log``.

This timing is taken before placement. Clocks are ideal, wires carry no
parasitics, and recovery checks on asynchronous reset pins are left out
because the reset tree is only buffered at placement. Logic depth counts the
cell outputs along a path, less the launching flip-flop.

4. Results
==========

Register-to-register paths should keep 300 ps of slack before placement,
because wires take part of it after placement. The cell budget of the
architecture plan is no longer a target. Cells and flip-flops are recorded
for every run, and storage that can sit in macros is placed there.

The results of every unit synthesized so far are listed in the table below.
The last row of each unit is the latest run. The rows ``mc_txbuf`` (3),
``mc_rxbuf`` (4), ``mc_credgen`` (4) and ``mc_rxbuf_reduced`` are of revision
46c4f59, which holds the exact receive check, the register file macros of
``mc_txbuf`` and the one-hot head writes of ``mc_rxbuf_out``. ``mc_pack`` (3)
is of the second queue rework (revision 169fb19). The other rows are of the
revisions before.
Slack is the worst setup slack at the slow corner, over all endpoints
including ports. Internal slack is the worst register-to-register slack.
Cells include flip-flops and macros.

=================== ========================================================== ======== ====== ======== ===========
Module              Make target                                                Cells    Flops  Slack ps Internal ps
=================== ========================================================== ======== ====== ======== ===========
mc_crc32            ``make synth SYN_TOP=mc_crc32 SYN_UNIT=pack``              4,281    160    1,327.3  2,698.5
mc_pack_framer      ``make synth SYN_TOP=mc_pack_framer SYN_UNIT=pack``        7,616    1,120  277.4    2,542.6
mc_pack             ``make synth SYN_TOP=mc_pack SYN_UNIT=pack``               55,521   4,893  134.9    1,644.9
mc_pack (2)         ``make synth SYN_TOP=mc_pack SYN_UNIT=pack``               46,771   4,933  81.6     1,709.9
mc_pack (3)         ``make synth SYN_TOP=mc_pack SYN_UNIT=pack``               46,410   4,933  110.5    1,399.0
mc_lane_tx          ``make synth SYN_TOP=mc_lane_tx SYN_UNIT=lane``            14,024   1,041  266.0    2,343.4
mc_lane_rx          ``make synth SYN_TOP=mc_lane_rx SYN_UNIT=lane``            108,198  18,188 107.1    1,753.8
mc_lane_rx (2)      ``make synth SYN_TOP=mc_lane_rx SYN_UNIT=lane``            25,874   3,591  119.8    1,829.5
mc_sbfc_tx          ``make synth SYN_TOP=mc_sbfc_tx SYN_UNIT=sbfc``            1,550    396    243.6    2,361.4
mc_sbfc_rx          ``make synth SYN_TOP=mc_sbfc_rx SYN_UNIT=sbfc``            2,228    511    1,361.8  2,394.3
mc_sched_rr         ``make synth SYN_TOP=mc_sched_rr SYN_UNIT=sched``          5,554    255    -93.3    2,081.9
mc_txcred           ``make synth SYN_TOP=mc_txcred SYN_UNIT=sched``            94,109   7,004  62.2     1,496.5
mc_credgen          ``make synth SYN_TOP=mc_credgen SYN_UNIT=credgen``         443,075  29,465 30.3     30.3
mc_credgen (2)      ``make synth SYN_TOP=mc_credgen SYN_UNIT=credgen``         357,017  28,837 -83.0    -83.0
mc_credgen (3)      ``make synth SYN_TOP=mc_credgen SYN_UNIT=credgen``         347,342  28,837 497.2    625.0
mc_credgen (4)      ``make synth SYN_TOP=mc_credgen SYN_UNIT=credgen``         354,702  28,325 927.1    1,032.1
mc_sched            ``make synth SYN_TOP=mc_sched SYN_UNIT=sched``             225,830  19,369 -369.1   646.4
mc_txbuf            ``make synth SYN_TOP=mc_txbuf SYN_UNIT=txbuf``             367,780  52,379 -249.9   653.8
mc_txbuf (2)        ``make synth SYN_TOP=mc_txbuf SYN_UNIT=txbuf``             333,233  47,059 -279.3   502.8
mc_txbuf (3)        ``make synth SYN_TOP=mc_txbuf SYN_UNIT=txbuf``             176,709  20,261 -276.7   466.9
mc_txbuf (4)        ``make synth SYN_TOP=mc_txbuf SYN_UNIT=txbuf``             191,653  20,265 -276.7   468.2
mc_rxbuf            ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``             315,197  28,297 -199.7   -114.2
mc_rxbuf (2)        ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``             328,195  28,704 -57.7    428.2
mc_rxbuf (3)        ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``             334,314  28,738 118.1    393.5
mc_rxbuf (4)        ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``             342,832  31,092 136.0    296.1
mc_rxbuf (5)        ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``             341,470  31,091 121.2    418.6
mc_rxbuf (6)        ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``             404,485  36,769 218.6    470.4
mc_rxbuf (7)        ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``             422,451  39,348 153.7    264.6
mc_rxbuf (8)        ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``             420,198  39,416 14.2     14.2
mc_rxbuf (9)        ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``             432,128  39,300 163.3    532.4
mc_rxbuf (10)       ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``             428,906  39,364 140.5    532.9
mc_stats            ``make synth SYN_TOP=mc_stats SYN_UNIT=stats``             131,794  18,215 649.7    971.4
mc_csr              ``make synth SYN_TOP=mc_csr SYN_UNIT=csr``                 139,794  19,249 937.8    937.8
mc_txbuf_reduced    ``make synth SYN_TOP=mc_txbuf_reduced SYN_UNIT=txbuf``     41,772   4,800  218.4    901.8
mc_credgen_reduced  ``make synth SYN_TOP=mc_credgen_reduced SYN_UNIT=credgen`` 37,403   2,409  560.6    1,346.0
mc_rxbuf_reduced    ``make synth SYN_TOP=mc_rxbuf_reduced SYN_UNIT=rxbuf``     133,460  10,927 132.6    291.4
mc_csr_reduced      ``make synth SYN_TOP=mc_csr_reduced SYN_UNIT=csr``         40,809   7,002  1,085.8  1,549.8
=================== ========================================================== ======== ====== ======== ===========

The seven large units in the table were run with ``SYNTH_HIERARCHICAL=1
SYNTH_MINIMUM_KEEP_SIZE=0`` added to the make target, so that ABC maps each
module on its own. Flat ABC mapping of these units did not finish within 40
minutes. ``mc_csr`` includes ``mc_stats``, and both carry the statistics RAM
macro (2,751.9 um2 of their areas of 21,467 and 20,476 um2). ``mc_txbuf`` holds
16 register file macros in 69,585 um2.

The latest full-size runs of ``mc_txbuf``, ``mc_rxbuf`` and ``mc_credgen``
used one core each and took 10, 27 and 20 minutes at peaks of 1.3, 2.1 and
2.5 GB. No endpoint fails in ``mc_credgen`` or ``mc_rxbuf``. The earlier runs
of these units on a machine short of memory took up to 1 h 49.

``mc_txbuf`` (3) holds its link and cell header files in 34
``fakeregfile_128x64`` macros (42 macros in all), which takes it from 333,233
to 176,709 cells and from 47,059 to 20,261 flip-flops. It still fails only on
paths from the ``grant_onehot`` input port with its 1,200 ps budget, by up to
276.7 ps (2,868 endpoints, total negative slack 121,675 ps), 2,740 of them at
the unit's own level and 128 in the write address registers of the link file
banks. Register to register it keeps +466.9 ps, from a read of ``u_chan_word``
into the cell count of ``mc_txbuf_list``. Inside ``mc_top_tx`` the grant comes
from a register of ``mc_sched``.

``mc_txbuf`` (4) adds the staging share of the Staging Buffer chapter
(section 5), with the same flags and ``SYN_CORES=2``. It took 9 minutes at a
peak of 1.1 GB. The share adds 14,944 cells, most of them the compare of
each channel's count with the share, and 4 flip-flops. The worst path and
its endpoints are those of (3): it fails only from the ``grant_onehot``
port, by up to 276.7 ps (2,865 endpoints, total negative slack 120,268 ps).
Register to register it keeps +468.2 ps on the same path as (3), from a
read of ``u_chan_word`` into the cell count of ``mc_txbuf_list``, and no
path through the share is among the ten worst.

``mc_rxbuf`` (4) carries the exact receive check and the one-hot head writes.
It has 8,518 more cells and 2,354 more flip-flops than (3). Its worst path overall is +136.0
ps. Register to register the worst path, +296.1 ps over 52 cells, runs from
the record FIFO count through the placement plan into the byte count of
``mc_rxbuf_arb``, 3.9 ps under the 300 ps aim. ``mc_rxbuf`` (5), of revision
55e3f77 with the voided releases at initialization (``SYN_CORES=2``, 32
minutes), keeps every endpoint positive (+121.2 ps) and +418.6 ps register
to register over 50 cells, from the parsed record into a head descriptor of
``mc_rxbuf_out``.

``mc_rxbuf`` (6), of revision 20dddfe (``SYN_CORES=2``, 23 minutes), adds the
head class registers of the output arbiter and enables the head registers,
beat counts and forward hit of ``mc_rxbuf_out`` through flags per source
that the check outcome only gates (Receive Buffer chapter, sections 4.5 and
6.3). No endpoint fails. Register to register the worst path, +470.4 ps
over 49 cells, runs from the grant channel register of ``mc_rxbuf_arb`` into
a beat count of the same module, so the path from the parsed record into the
head registers (+418.6 ps in (5)) is no longer the worst. The worst path
overall, +218.6 ps, runs from the ``link`` input to the ``evt`` output, both
ends ports. The two changes add 5,678 flip-flops and 63,015 cells.

``mc_rxbuf`` (9), of revision 3043d54 (``SYN_CORES=2``), raises every credit
event of a record at its check and keeps only cells and abort entries in the
record FIFO, whose shift no longer waits on the check (Receive Buffer
chapter, section 6.4). No endpoint fails. Register to register the worst
path, +532.4 ps over 53 cells, runs from the read data of a link register
file macro into a beat count of ``mc_rxbuf_arb``. The path from the parsed
record into the FIFO entries, the worst path of (7), keeps +945.8 ps over
43 cells (an OpenSTA query on the netlist of the run). The worst path
overall, +163.3 ps, runs from the ``link`` input to the ``evt`` output.
``mc_rxbuf`` (10), of revision d8276ce (``SYN_CORES=2``, 37 minutes at a peak
of 1.4 GB), adds the four copies of the parsed channels, so that each group of
channel table reads drives its own register (Receive Buffer chapter, section
6.3). The buffer chains on the parsed channel, about 900 ps in the whole-top
run of b244f42, were the largest part of that top's failing path. Its worst
paths are those of (9): +532.9 ps register to register and +140.5 ps from
``link`` to ``evt``. The same make target on revision 49938fe, the revision
of the whole-top run of section 4.2, gave the same netlist size and the same
figures (``SYN_CORES=2``, a machine running CI at the same time).

``mc_credgen`` (4) exports the unused credit and adds the build B head order
of the changed queue. Its worst register-to-register path is +1,032.1 ps.

``mc_pack`` (3) cuts the shift counts to 6 bits, limits the third shifter to
the bytes where a third record can start, and leaves the channel occupancy
decode out of the latency queue. It stays above the 40,000 cells that a layout
run here can take. The two queues hold about 33,300 cells (per queue 2,224
entry flip-flops with their write enables, three 10-way head views of 278 bits
and about 2,000 fan-out buffers) and the packer datapath about 13,100. With
the same flags, revision 46c4f59 gave 48,573 cells, not the 46,771 of row (2).
Register files do not help here, because a record must be packable in the
cycle it arrives and ``mc_rf_1r1w`` holds each write for a cycle.

``mc_rxbuf_reduced`` keeps the full 2,048-cell buffer and its RAM and register
file macros at 16 channels and is 133,460 cells. Most of it does not scale with
the channel count: ``mc_rxbuf_out`` 27,168, ``mc_rxbuf_parse`` 24,105,
``mc_rxbuf_place`` 21,802 with a 2,048-way cell decode of 10,861,
``mc_rxbuf_link`` 12,293 and the glue of ``mc_rxbuf`` itself 26,646. It is too
large for one layout run and would have to be laid out module by module.

``mc_credgen`` (3) works out every register's next value for each of the
five possible net changes of T in the rule, from the read-ahead registers,
so that the share compare only selects one. Its worst register-to-register
path, +625.0 ps over 40 cells, still runs from the update stage of
``mc_credgen_state`` into the ``avail_ge1`` registers of a bank, where the
revision before failed by 83.0 ps over 59 cells. The worst path overall,
+497.2 ps, starts at the ``evt`` input with its 1,200 ps budget.

``mc_rxbuf`` (3) drives the free and release events of ``evt`` from a
register, so the grant channel register no longer reaches the port (that
path failed by 57.7 ps), and it decides whether a granted beat is the last of
its channel from the arbiter's busy flag instead of a tail lookup. The worst
path, +118.1 ps over 33 cells, runs from the ``link`` input into the beat
counter of ``mc_rxbuf_arb``. Register to register the worst path, +393.5 ps
over 60 cells, runs from the grant channel register through the head read
and the placement into the record FIFO. Free and release events now reach
``mc_credgen`` one cycle later.

``mc_txbuf`` (2) keeps the tail, previous cell and packet class of each
channel in a 256 by 21 register file (``u_chan_word``) read a cycle ahead,
which removes 5,320 flip-flops and 34,547 cells and adds two register file
macros. Register to register it keeps +502.8 ps (from the new register file
into the ingress state). The unit still fails only on paths from the
``grant_onehot`` input port, now by 279.3 ps into the carried pair count of
the ingress state (total negative slack 112,355 ps).

The largest groups are now the eight banks of ``mc_credgen`` (about 156,000
cells) and its six read-ahead reads (about 83,000), because every channel
has six write sources of 56 bits and every update slot reads 56 bits of any
of the 256 channels.

In the latest row of every unit, every register-to-register path meets
3,000 ps at the slow corner. A unit measured on its own charges a path from
an input port to an output port with both 1,200 ps budgets. In
``mc_sched_rr`` the path from ``req_second`` to ``idx`` has 13 cells, about
640 ps of logic, between the two budgets, and inside ``mc_sched`` it is not a
port path. In ``mc_txcred`` the worst path runs from ``busy`` to
``rel_valid`` between the two budgets.

The ``mc_credgen`` figure is for its banked credit state: eight
``mc_credgen_bank`` modules of 32 channels each hold the registers and tables,
the update rules return steps that each channel adds to its own registers, and
every 256-way read sits in its own ``mc_credgen_read`` module. The run took 44
minutes at a 1.1 GB peak. The worst path, 60 cells deep, runs from a
registered update channel through the window read, the rule and the channel's
12-bit adder to the unused-credit compare. Its 30.3 ps of slack before
placement is thin.

The ``mc_txbuf`` figures are for the split unit (ingress, list, allocator,
bank and output modules). Every channel decode uses ``mc_onehot``, the link and
cell header files hold each write for one cycle in ``mc_rf_1r1w``
(``HOLD_WRITE``) with a read forward, and counts and quota flags are prepared
for each append value.
Every register-to-register path meets 3,000 ps with 653.8 ps to spare. The
failing paths start at the ``grant_onehot`` port with its 1,200 ps input
budget: -249.9 ps into the ingress state, -141.0 ps into the skid state and
-3.7 ps into the link files. At the top ``grant_onehot`` comes straight from a
register of ``mc_sched``, and the whole-top run of section 4.2 meets there.

``mc_sched`` keeps the per-channel counts, deficits and quanta in eight
``mc_sched_bank`` modules, builds its pick trees in one module each, decodes
channels with ``mc_onehot`` and applies the link enable at the roots of the
pick trees. Its register-to-register paths meet 3,000 ps with 646.4 ps to
spare, and the paths from ``link`` now meet (+134.4 ps to ``byp_gnt``). The
failing paths run from the ``bulk_busy`` and ``head_lat`` ports, which come
from registers of ``mc_txbuf`` and ``mc_pack`` at the top, to ``byp_gnt``
(-369.1 and -290.3 ps, combinational at both ends) and into the deficit
registers (-247.1 ps).

``mc_rxbuf`` plans the placement of both parsed records for each of the
four outcomes of the credit check from registers, so the late check result
only picks a plan, and it decides a forward hit by comparing channels. The run
took 32 minutes and still fails: -411.9 ps register to register, from the
head of the record FIFO through a plan and the link write address into the
link selector registers (71 cells), and -532.5 ps from the ``avail_ge1`` port
to the event outputs, both ends ports. Before this change the unit failed by
685.4 ps register to register and 1,691.2 ps from ``avail_ge1``.

In the next revision, link writes reach the link selector one cycle late,
the record FIFO keeps its oldest records in entries 0 and 1, the second
placement slot picks from bank choices worked out ahead, and the free and
release events are formed for each plan. Its run took 33 minutes and failed
by 269.0 ps, from the link read address register of ``mc_rxbuf_link``
through the link selector lookup, the read stage of ``mc_rxbuf_out`` and the
placement plans to the ``evt`` output (45 cells), and by 113.3 ps register to
register.

The figures in the table are for the revision after that, in which the
selector bit of a link read is looked up in the read cycle and registered,
so the link data of the next cycle passes only a 2:1 choice. The run took 63
minutes on a loaded machine. The path through the link data no longer fails.
The worst slack is -199.7 ps, from ``avail_ge1`` to ``evt`` (16 cells, both
ends ports). Register to register the unit fails by 114.2 ps, on a 66-cell
path from the grant channel register of ``mc_rxbuf_arb`` through the head
descriptor read and the placement plans into the head registers of
``mc_rxbuf_out``.

4.1 Worst paths
---------------

The worst path of each unit is listed in the table below.

================ ================================ ======================= ====== ========== ========
Module           Start                            End                     Depth  Arrival ps Slack ps
================ ================================ ======================= ====== ========== ========
mc_crc32         ``data[259]`` (port)             ``partial_q[85]``       9      1,588.5    1,327.3
mc_pack_framer   ``flit_ready`` (port)            ``nak_sent`` (port)     7      1,472.6    277.4
mc_pack          ``link.init`` (port)             ``bulk_busy`` (port)    8      1,615.1    134.9
mc_lane_tx       ``phy_tx_ready`` (port)          ``train_take`` (port)   6      1,484.0    266.0
mc_lane_rx       ``marker_err_limit`` (port)      ``marker_fail`` (port)  11     1,642.9    107.1
================ ================================ ======================= ====== ========== ========

Except in ``mc_crc32``, the worst path runs combinationally from an input port
to an output port and uses the 20% left between the two boundary budgets. At
the top these paths meet registers in the neighbouring units and are timed
there as a whole. The worst register-to-register paths keep more than
1,600 ps of slack. The deskew buffer of ``mc_lane_rx`` accounts for most of
its flip-flops.

4.2 Whole tops
--------------

The three full-size tops were last synthesized whole on one revision,
0e7334c, with per-module ABC (``make synth SYN_TOP=<top>
SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0``, ``SYN_CORES=4`` for
``mc_top_duplex`` and 2 for the build B tops, all three at the same time),
and timed with the per-unit count of failing endpoints of
``syn/timing.tcl``. These are the rows marked (7) for ``mc_top_duplex`` and
``mc_top_rx`` and (5) for ``mc_top_tx`` in the table below. Every top meets
3,000 ps at the slow corner with no failing endpoint in any unit and a total
negative slack of zero, and the sideband clock of build B meets as well. The
hold check before placement, with ideal clocks, fails by 11.7 ps in each top
from a register straight into the write data of a register file macro,
whose library hold time is 50 ps, which is left to hold repair in layout.
The peaks are those that the flow's step logs report, without the ABC
processes.

In ``mc_top_duplex`` (1 h 19) and ``mc_top_tx`` (45 minutes) the worst path
runs from the link state register of ``mc_train_fsm`` into the ingress state
of ``mc_txbuf``, with +176.4 ps over 52 cells and +136.7 ps over 54 cells.
In ``mc_top_rx`` (39 minutes) the worst path, +221.3 ps over 30 cells, runs
from the port ``rx_chan_ready`` into a beat count of ``mc_rxbuf_arb``, and
the worst register-to-register path, +468.1 ps over 54 cells, from the grant
channel register of the same module into a beat count. The OpenSTA query of
paths into and out of ``mc_rxbuf`` described below for row (6) was not run
on row (7). The three tops of an earlier whole run, on ae501ae, are rows (4)
of ``mc_top_duplex`` and ``mc_top_tx`` and (6) of ``mc_top_rx``.

Row (6) of ``mc_top_duplex`` is a run of revision 49938fe (``SYN_CORES=4``,
the same flags, 2 h 00, a peak of 4.2 GB as the flow's step logs report it
without the ABC processes), which holds the receive buffer with every credit
event at its check, the record FIFO of cells and aborts and the four copies
of the parsed channels, and the staging buffer with physical reservations
(Staging Buffer chapter, section 5). It meets 3,000 ps with no failing
endpoint and a total negative slack of zero. The worst path, +130.2 ps over
54 cells, runs from the link state register of ``mc_train_fsm`` into the
ingress state of ``mc_txbuf``, the route of the worst path of row (3). An
OpenSTA query on the netlist of the run gives +502.2 ps for the worst path
that starts or ends at a register of ``mc_rxbuf`` (54 cells, from the grant
channel register of ``mc_rxbuf_arb`` into a beat count of the same module),
+689.5 ps into the record FIFO entries and +708.8 ps from the record register
of ``mc_rxbuf_parse``. The worst path into ``mc_rxbuf`` from a port of the top
is +317.4 ps, from ``rx_chan_ready``. The unit run of ``mc_rxbuf`` on the
same revision gave the figures of row (10) of section 4.

Row (5) of ``mc_top_duplex`` is a run of revision b244f42, which holds the
receive buffer with the cell-less close of aborted packets, the class of the
next beat and the late-gated head enables (``SYN_CORES=4``, the same flags,
2 h 29 on a loaded machine). It fails 3,000 ps by 33.7 ps at 735 endpoints,
all in ``mc_rxbuf``. The worst path, 60 cells, runs from the record register
of ``mc_rxbuf_parse`` through the credit check and the record FIFO count
into the FIFO entry registers (``fifo_ahead``). The unit run of the same
revision, row (7) of ``mc_rxbuf``, met with 264.6 ps on its worst
register-to-register path, from the FIFO count into the same entries, so
the unit run alone does not show the failure. Row (8) is a discard queue for
orphan records that was tried and not kept. It left 14.2 ps on the path from
the record register into the FIFO entries, and the build A test
reinit_sweep hung on seed 1 with it.

The timer changes (``mc_replay``, ``mc_train_fsm`` and ``mc_txcred`` take
their limit register when the timer starts) came after the runs on ae501ae
and are in the runs on 0e7334c. They add 56 flip-flops to ``mc_top_duplex`` and ``mc_top_tx`` and 24 to
``mc_top_rx``, each loaded from a register and compared as the live register
was before.

On the earlier revisions the register-to-register paths of ``mc_rxbuf`` in
the whole tops fell short of the unit runs. Row (4) of ``mc_top_duplex``
(+42.8 ps, 56 cells) and row (6) of ``mc_top_rx`` (+161.0 ps, 52 cells) ran
from the record register of ``mc_rxbuf_parse`` through the credit check and
the placement plans into the head registers of ``mc_rxbuf_out``, and row (5)
of ``mc_top_duplex`` into the record FIFO. In the path report of row (5) about
880 ps of the 60-cell path were a chain of 15 buffers on one channel bit of
the record register, which fed every channel table read of ``mc_rxbuf``. The
channel copies of row (10) of section 4 and the shorter check remove that
chain. In row (4) of ``mc_top_tx`` the worst path, 50 cells with +369.4 ps, ran from the
link state register of ``mc_train_fsm`` into the deficit registers of
``mc_sched``, and the worst path of ``mc_top_rx`` outside ``mc_rxbuf`` was the
sideband output at +373.9 ps.

The runs on eda3f17 at the previous release, rows (3) and (5), met as well.
Their worst paths were +110.1 ps in ``mc_top_duplex`` (54 cells, from the link
state register of ``mc_train_fsm`` into the ingress state of ``mc_txbuf``),
+240.2 ps in ``mc_top_tx`` (46 cells, from the same register into the deficit
registers of ``mc_sched``) and +382.0 ps register to register in
``mc_top_rx`` (59 cells, from the grant channel register of ``mc_rxbuf_arb``
into the record FIFO of ``mc_rxbuf``).

The earlier runs are described after the table. Both build B tops were
first synthesized whole with per-module ABC (``make synth
SYN_TOP=<top> SYN_CORES=2 SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0``).
The first runs of both used the RTL before the shared path modules and before
the later changes to ``mc_rxbuf``, ``mc_txbuf``, ``mc_sched``,
``mc_rxchk``, ``mc_train_fsm`` and ``mc_sbfc_tx``. The second run of
``mc_top_rx`` used the shared path modules and the reworked ``mc_rxbuf``, but
not the later changes to ``mc_train_fsm`` and ``mc_sbfc_tx``. The second run
of ``mc_top_tx`` used the RTL of an earlier release before the staging buffer's
register files were folded into ``mc_rf_1r1w``. The results are listed in the
table below.

================= ========= ======= ====== ======== =========== ========= =======
Top               Cells     Flops   Macros Slack ps Internal ps Wall time Peak GB
================= ========= ======= ====== ======== =========== ========= =======
mc_top_tx         832,188   98,314  21     198.6    198.6       1 h 30    4.8
mc_top_tx (2)     831,068   99,020  21     178.6    178.6       0 h 54    4.8
mc_top_tx (3)     800,986   93,701  23     240.2    240.2       1 h 14    4.6
mc_top_tx (4)     615,222   66,935  47     369.4    369.4       0 h 46    3.7
mc_top_tx (5)     630,192   67,000  47     136.7    136.7       0 h 45    2.2
mc_top_rx         962,505   94,919  41     -938.4   -938.4      1 h 21    5.4
mc_top_rx (2)     991,196   94,923  41     -316.5   -316.5      0 h 54    5.6
mc_top_rx (3)     993,364   94,923  41     -485.3   -485.3      1 h 38    5.5
mc_top_rx (4)     986,063   94,934  41     -26.2    -26.2       1 h 59    5.5
mc_top_rx (5)     943,246   97,328  41     373.9    382.0       1 h 29    5.6
mc_top_rx (6)     887,754   85,859  57     161.0    161.0       0 h 52    5.3
mc_top_rx (7)     959,149   94,164  57     221.3    468.1       0 h 39    2.9
mc_top_duplex     1,709,734 176,481 59     -561.8   -561.8      2 h 56    9.0
mc_top_duplex (2) 1,624,345 176,281 59     -181.3   -181.3      3 h 42    9.3
mc_top_duplex (3) 1,588,432 170,995 61     110.1    110.1       2 h 39    9.1
mc_top_duplex (4) 1,344,537 131,472 101    42.8     42.8        1 h 36    7.9
mc_top_duplex (5) 1,438,965 139,792 101    -33.7    -33.7       2 h 29    8.4
mc_top_duplex (6) 1,434,907 139,811 101    130.2    130.2       2 h 00    4.2
mc_top_duplex (7) 1,436,852 139,812 101    176.4    176.4       1 h 19    4.2
================= ========= ======= ====== ======== =========== ========= =======

``mc_top_tx`` meets 3,000 ps at the slow corner in both runs. Its worst path,
51 cells in the second run, runs from the link state register of the training
unit into the ingress state of ``mc_txbuf``, and the next ones from the same
register into the deficit registers of ``mc_sched`` (+235.3 ps). The port paths that fail in the unit runs of ``mc_txbuf``
(from ``grant_onehot``) and ``mc_sched`` (from ``link``) start at registers of
the neighbouring units at the top and meet there.

In the first run of ``mc_top_rx`` every one of the 25,096 failing endpoints
started at the record register of ``mc_rxbuf_parse``. The worst path, 78
cells, ran through the placement logic of ``mc_rxbuf_place`` into the forward
beat register of ``mc_rxbuf_out``, and the same register also failed into the
link file selects, the free list, the write data of the eight receive RAM
macros and, through the outputs of ``mc_rxbuf``, 512 endpoints of
``mc_credgen``. With the reworked ``mc_rxbuf`` the top fails by 316.5 ps, the
total negative slack falls from 8,741 ns to 2,140 ns, and 14,783 endpoints
fail, 14,271 of them in ``mc_rxbuf`` and 512 in ``mc_credgen`` (-161.0 ps). The worst path, 73
cells, now runs from the link read address register of ``mc_rxbuf_link``
through ``mc_rxbuf_out``, the placement plans of ``mc_rxbuf_place`` and
``mc_rxbuf_out`` again into the link selector decoder and its registers.

The third run of ``mc_top_rx`` used the RTL of an earlier release, in which
``mc_rxbuf_place`` also returns the source of each candidate so that
``mc_rxbuf`` no longer selects it a second time. It fails by 485.3 ps with a
total negative slack of 4,766 ns. The worst path, 73 cells, starts at the
record FIFO head register of ``mc_rxbuf`` and ends at the link selector
registers of ``mc_rxbuf_link``. Its timing step ran out of machine memory
after the path report was written, so the endpoint counts of this run were
not read. The machine also ran other builds, so its wall time is longer.

The fourth run of ``mc_top_rx`` used the RTL of an earlier release, with
the link selector looked up in the read cycle, but before the later
changes to ``mc_rxbuf``, ``mc_credgen`` and ``mc_rxchk`` (``make synth
SYN_TOP=mc_top_rx SYN_CORES=2 SYNTH_HIERARCHICAL=1
SYNTH_MINIMUM_KEEP_SIZE=0``). It fails by 26.2 ps with a total negative
slack of 1,546 ps. The worst path, 63 cells, starts at the read data of a
link register file macro of ``mc_rxbuf_link`` and runs through the head
descriptor read of ``mc_rxbuf_out`` and the placement plans of
``mc_rxbuf_place`` into the head registers of ``mc_rxbuf_out``. No other unit
appears among the worst paths, and the sideband clock meets with 373.9 ps.
The machine ran several testbench builds at the same time, so the wall time
is longer than the run needs.

``mc_top_duplex`` was synthesized whole once, from the same RTL as the third
run of ``mc_top_rx`` (``make synth SYN_TOP=mc_top_duplex SYN_CORES=2
SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0``). It fails by 561.8 ps with
a total negative slack of 5,342 ns. Its ten worst paths, 74 cells each, take
the same route as in ``mc_top_rx``, from the record FIFO head of ``mc_rxbuf``
into the link selector registers. The report lists only the worst paths, so
whether any unit outside ``mc_rxbuf`` fails in this top was not read.

The second run of ``mc_top_duplex`` used the RTL at the start of this
release, before the later changes to ``mc_credgen``, ``mc_rxbuf`` and
``mc_txbuf`` (same make target, ``SYN_CORES=2``). Its wall time includes an
hour in which the machine's memory was full with other builds. It fails by
181.3 ps with a total negative slack of 71,841 ps. Its ten worst paths, 60
cells each, run from the pool register of ``mc_credgen_state`` into the
``avail_ge1`` registers of all eight banks, the path that ``mc_credgen`` (3)
of section 4 meets on its own with 625.0 ps. ``mc_rxbuf`` no longer appears
among the worst paths. The cell count fell by 85,389 against the first run.

4.3 Layout
----------

Layout is run unit by unit with ``make pnr``, which takes the synthesized
unit through floorplan, placement, clock tree, routing and the final reports
at both corners. For example:

.. code-block:: sh

   make pnr SYN_TOP=mc_sbfc_rx SYN_UNIT=sbfc SYN_CORES=2 BUILD=$PWD/build_pnr

Hold repair aims 20 ps beyond zero slack (``HOLD_SLACK_MARGIN`` in the flow
configuration). After the flow, ``syn/signoff.tcl`` loads the routed design
with its extracted parasitics and writes the setup and hold slack at the slow
and at the fast corner and the number of signal nets without a routed wire to
``reports/asap7/<module>/base/6_signoff.rpt``. ``syn/pnr_report.py`` then
prints the figures of the run in one table. The target fails when a report or
a figure is missing or cannot be read, when any of the four worst slacks is
negative, and when a router DRC violation or an unrouted net remains.

The results are listed in the table below. Cells include the tap and tie
cells and every buffer added by the flow, but no filler cells. Slack is the
worst slack in ps at each corner, and the total negative slack was zero in
every run. Rows whose revision reads "earlier" were laid out for an earlier
release, and rows marked n.r. were laid out before the report held setup and
hold at both corners, so only setup at the slow corner and hold at the fast
corner were checked for them. Every routed run had no router DRC violation
and no unrouted net.

===================================== ======== ========= ======== ======== ======= ====== ======= ======
Make target (make pnr SYN_TOP=...)    Revision Cells     Area     Util     Setup   Hold   Setup   Hold
                                                         um2      %        WC      WC     BC      BC
===================================== ======== ========= ======== ======== ======= ====== ======= ======
``mc_sbfc_rx SYN_UNIT=sbfc``          d448c38  2,798     382.2    44.6     1,468.9 57.3   1,443.2 20.6
``mc_sbfc_tx SYN_UNIT=sbfc``          d448c38  2,403     327.1    47.3     347.9   49.7   459.3   16.4
``mc_crc32 SYN_UNIT=pack``            160f534  5,230     750.0    43.1     1,322.8 93.0   1,534.7 37.0
``mc_pack_framer SYN_UNIT=pack``      earlier  9,132     1,357.7  43.4     228.3   n.r.   n.r.    34.5
``mc_rxchk SYN_UNIT=rxchk``           160f534  8,979     1,488.7  47.6     1,327.8 42.2   1,544.2 17.1
``mc_replay SYN_UNIT=replay``         earlier  9,228     6,443.9  42.6     20.0    n.r.   n.r.    35.5
``mc_train_fsm SYN_UNIT=train``       85b2985  878       96.1     47.9     283.5   72.4   427.9   27.1
``mc_train_disc SYN_UNIT=train``      160f534  2,422     264.6    44.6     231.1   50.5   404.7   27.2
``mc_txcred_reduced SYN_UNIT=txcred`` cbbdb9d  7,694     856.2    42.0     141.7   47.3   363.1   27.5
``mc_sched_reduced SYN_UNIT=sched``   cbbdb9d  15,904    1,908.2  42.5     19.3    51.8   300.9   27.4
``mc_lane_tx SYN_UNIT=lane``          earlier  17,617    1,970.0  33.6     246.6   n.r.   n.r.    36.7
``mc_lane_rx SYN_UNIT=lane``          ec4f6cd  37,263    5,916.1  35.0     13.6    n.r.   n.r.    22.2
``mc_train_send SYN_UNIT=train``      88b6463  15,178    1,733.9  32.8     68.9    n.r.   n.r.    33.0
``mc_link_phy_tx SYN_UNIT=trainb``    0e7334c  15,342    1,767.6  32.4     231.8   46.2   402.6   25.6
===================================== ======== ========= ======== ======== ======= ====== ======= ======

The runs of ``mc_sbfc_rx`` and ``mc_sbfc_tx`` at d448c38 hold the core-side
reset synchronizers of the sideband crossings. Each used ``SYN_CORES=2`` and
took 21 minutes at a peak of 1.7 GB on a loaded machine. The worst setup
slack of ``mc_sbfc_rx`` at the fast corner is on an input port path, because
the capture clock arrives earlier there while the input budget stays the
same. ``mc_train_disc`` was laid out at 160f534 with ``SYN_CORES=1`` in 29
minutes at a peak of 3.1 GB. ``mc_train_fsm`` (``seen`` only after a peer
training word) was laid out at 85b2985 with ``SYN_CORES=1`` in 13 minutes at
a peak of 1.0 GB. ``mc_link_phy_tx``, which holds it, was laid out at
0e7334c, where only frames of kind 0 count as training frames, with
``SYN_CORES=2`` in 38 minutes at a peak of 5.5 GB. Its run at 85b2985 gave
14,678 cells and +296.7, +43.9, +417.9 and +29.6 ps.
``mc_txcred_reduced`` and ``mc_sched_reduced`` (the release floor of at least
two credits) were laid out at cbbdb9d with ``SYN_CORES=1`` and 2, in 54 and 48
minutes at peaks of 2.5 and 5.2 GB. ``mc_sched`` at cbbdb9d also has the
``credit_two`` output, which the reduced wrapper leaves open. A run of
``mc_sched_reduced`` at 756b68d, before the floor, gave 15,913 cells and
+18.4, +44.9, +307.1 and +26.3 ps (1 h 26 at a peak of 5.4 GB).

The run of ``mc_pack_framer`` used ``SYN_CORES=1`` and took 1 h 08 at a peak
of 5.5 GB. Two settings were needed for ``mc_sbfc_tx``. The forwarded clock output
``sb_tx_clk`` hangs on the ``sb_clk`` net, and the flow's buffer on that port
was taken by clock tree synthesis for an existing clock buffer, so the whole
``sb_clk`` tree was skipped and hold repair on the unbalanced flip-flops
reached the flow's buffer limit with -19.3 ps left. The flow configuration
therefore buffers only the inputs of this unit. The run after that routed
with one hold violation of -9.7 ps, on the path from ``sb_clk`` to the
``sb_tx_clk`` port itself. That port leaves through no register and is the
capture reference at the far side, so the constraints keep both its delays
but exclude it from hold checks, and the table gives the run with that
exception.

``mc_lane_tx`` (``make pnr SYN_TOP=mc_lane_tx SYN_UNIT=lane SYN_CORES=2``)
passed clock tree synthesis and global routing with 16,917 cells, 1,925.9
um2 and 43.9% utilization. After global routing its worst slack over both
corners was 271.5 ps for setup and 34.6 ps for hold. Its detailed routing
did not finish in the time available for an earlier release, which left no
routed figures. After an hour at 4.6 GB, on a machine whose memory was
full with other builds, detailed routing had reached 80% of its first
iteration with 4,178 violations still to be repaired. The unit is now placed
at 30% utilization and a placement density of 0.45 (flow configuration). A
second run (``SYN_CORES=3``) reached global routing with 17,617 cells, 1,970.1
um2 and 33.6% utilization, setup slack of 253.5 ps and hold slack of 37.6 ps
over both corners, and 1,224 hold buffers from the repair after clock tree
synthesis. Its detailed routing had reached 50% of the first iteration with
1,285 violations after 32 minutes when the kernel stopped it for lack of
machine memory, after 1 h 38 at a 5.0 GB peak of its own. The third run, of this
release with the same settings and ``SYN_CORES=4`` on a mostly quiet
machine, routed in 1 h 09 at a peak of 6.9 GB. Detailed routing took about
45 minutes and seven iterations, from 6,271 violations after the first to
none.

Hold checks use a smaller clock uncertainty than setup checks. With the
setup uncertainty on hold as well, hold repair after clock tree synthesis
reached the flow's buffer limit in both units, with 1,007 endpoints of
``mc_lane_tx`` and 418 of ``mc_sbfc_rx`` short by up to 74 and 70 ps. Most of
them were flip-flop to flip-flop paths with no logic. With the hold
uncertainty, repair after clock tree synthesis added 64 hold buffers in
``mc_sbfc_rx`` and 853 in ``mc_lane_tx``.

``mc_crc32`` and ``mc_rxchk`` were laid out at 160f534 with ``SYN_CORES=1``
in 33 and 51 minutes at peaks of 3.3 and 3.2 GB. ``mc_crc32`` was routed once
before with the earlier constraints, before the
report script, with 1,313.9 ps of setup slack, 16.5 ps of hold
slack and no DRC violation. An earlier run of it without the hold margin
routed with 31 hold violations of at most 2.5 ps at the fast corner.

The runs marked "earlier" used ``SYN_CORES=2``, except ``mc_lane_tx`` with
``SYN_CORES=4``, and the RTL of an earlier release. Each unit was laid out on its own. The three units marked ``_reduced`` were
laid out at ``CFG_REDUCED`` through their wrappers in ``syn/reduced``, which
only set the configuration and narrow the per-channel ports, and every other
row is at full size. The full size of every unit is covered by ``make synth``
in section 4. ``mc_sched_reduced`` holds the scheduler with its
``mc_sched_rr``, ``mc_txcred`` and banks at 16 channels and meets with
19.3 ps, on the port-to-port path from ``byp_req`` to ``byp_gnt``. The
training modules ``mc_train_fsm`` and ``mc_train_disc`` were laid out on
their own. ``mc_train_send`` contains ``mc_lane_tx`` and ``mc_train_receive``
contains ``mc_lane_rx``. ``mc_train_send`` (revision 88b6463,
``SYN_CORES=2``) is placed at 30% utilization and a placement density of
0.45, as ``mc_lane_tx`` is, and routed in 1 h 07 at a peak of 5.3 GB on a
loaded machine. ``mc_link_phy_tx`` holds ``mc_train_fsm`` and
``mc_train_send`` with the build B transmit glue. ``mc_replay`` holds the replay RAM in two ``fakeram7_256x256``
macros and meets with 20.0 ps. Its detailed routing took 53 minutes at a
peak of 6.9 GB.

``mc_lane_rx`` (``SYN_CORES=3``, revision ec4f6cd) is placed at 30%
utilization and a placement density of 0.45, as ``mc_lane_tx`` is. Its 520
PHY input bits are registered straight from the ports, and at the fast
corner the clock tree reaches those flip-flops about 270 ps after the launch
edge of the port budget, so each needs about 130 ps of hold repair. The first
attempt stopped in clock tree synthesis when hold repair reached the flow's
limit of added buffers (20% of the instances) with 5,846 buffers and the
worst hold at -81.3 ps. The flow configuration therefore skips the flow's own
repair after clock tree synthesis for this unit and runs ``syn/cts_hold.tcl``
instead, which repairs with a limit of 40% and then legalizes the placement.
The second attempt continued from the first one's placement, with the same
RTL and settings up to that step. It added 8,052 hold buffers, which brought
the unit from 27,349 to 37,263 cells, and routed in 1 h 48 at a peak of 12.5
GB, 86 minutes of it in detailed routing (8,002 violations after the first
pass, none after the sixth). Its worst setup path, +13.6 ps, runs from the
``marker_err_limit`` input port to the ``marker_fail`` output port, which the
constraints charge with both port budgets of 1,200 ps.

``mc_sched_rr`` is not laid out as a unit of its own. Laid out alone on an
earlier release (8,111 cells), it failed setup by up to 120.0 ps on ten paths
from input ports straight to output ports, 13 cells from ``req_first`` to
``idx``, which the constraints charge with both port budgets of 1,200 ps,
while every register met with 713 ps. Inside ``mc_sched`` these ports are
internal nets, its logic is routed inside ``mc_sched_reduced`` above, and
its 256-wide trees are timed inside the full ``mc_sched`` by ``make synth``.
Port budgets taken from the full ``mc_sched`` would be needed to constrain
it alone, and that unit itself fails only on its own port paths.

The units and runs without routed figures are listed in the table below.
Cells are those of ``make synth``, or of the flow after global routing where
the run got that far. Detailed routing holds nearly all of the time and the
peak memory of a run, about 5 thread-minutes per 1,000 cells, and its memory
grows faster than the cell count (``mc_pack`` had reached 11.6 GB at 20% of
its first pass).

======================== ========= =============================================
Module                   Cells     Result
======================== ========= =============================================
mc_csr_reduced           45,566    Second attempt stopped in detailed routing
                                   (iteration 1 at 50%, 7,918 violations, 13.6
                                   GB) after 2 h 24. After global routing
                                   +825.3 ps setup, +21.4 ps hold
mc_credgen_reduced       35,646    Second attempt, at 30% utilization, stopped
                                   at 10% of its first detailed routing pass
                                   after 1 h 03 at 7.7 GB, to free memory for
                                   the top-level tests. After global routing
                                   +641.2 ps setup and no hold violation. The
                                   first, on an earlier release at 38,819
                                   cells, also stopped in detailed routing
mc_pack                  49,289    Second attempt (revision 88b6463, 30%
                                   utilization, density 0.45) stopped in
                                   detailed routing after its first pass left
                                   25,102 violations, at 16.7 GB after 1 h 35.
                                   After global routing +30.2 ps setup, +30.6
                                   ps hold, 6,202.8 um2. The first attempt, at
                                   58,403 cells, stopped at 20% of its first
                                   detailed routing pass
mc_txbuf_reduced         41,772    Synthesis only. Not run for lack of machine
                                   time
mc_rxbuf_reduced         133,460   Synthesis only. Most of its logic does not
                                   scale with the channel count (section 4)
mc_train_receive         n/a       Contains ``mc_lane_rx``
mc_top_tx                800,986   Not run, size
mc_top_rx                943,246   Not run, size
mc_top_duplex            1,588,432 Not run, size
======================== ========= =============================================

The second attempt at ``mc_csr_reduced`` found no congestion in global
routing (14.3% of the resources, no overflow) and added 2,419 hold buffers
after clock tree synthesis. Its first detailed routing pass took 51 minutes
and left 10,403 violations, mostly end-of-line spacing on M2, so the limit
was routing time and memory on a machine shared with whole-top syntheses,
and the utilization was left at 40%.

Every module of ``rtl/`` is listed below with the routed runs of the first
table that contain it. A module in a ``_reduced`` run is routed at
``CFG_REDUCED``, and every other at full size.

+----------------------------------------------+----------------------------------------------+
| Module                                       | Routed in                                    |
+==============================================+==============================================+
| mc_sbfc_rx, mc_ddr_in                        | mc_sbfc_rx                                   |
+----------------------------------------------+----------------------------------------------+
| mc_sbfc_tx, mc_ddr_out, mc_sync_handshake    | mc_sbfc_tx                                   |
+----------------------------------------------+----------------------------------------------+
| mc_async_fifo, mc_rf_dual_clock, mc_crc8,    | mc_sbfc_rx, mc_sbfc_tx                       |
| mc_sync_bit, mc_sync_bus, mc_sync_reset      |                                              |
+----------------------------------------------+----------------------------------------------+
| mc_crc32                                     | mc_crc32, mc_pack_framer, mc_rxchk           |
+----------------------------------------------+----------------------------------------------+
| mc_pack_framer                               | mc_pack_framer                               |
+----------------------------------------------+----------------------------------------------+
| mc_rxchk                                     | mc_rxchk                                     |
+----------------------------------------------+----------------------------------------------+
| mc_replay, mc_ram_sp                         | mc_replay                                    |
+----------------------------------------------+----------------------------------------------+
| mc_train_fsm                                 | mc_train_fsm, mc_link_phy_tx                 |
+----------------------------------------------+----------------------------------------------+
| mc_train_disc                                | mc_train_disc                                |
+----------------------------------------------+----------------------------------------------+
| mc_txcred                                    | mc_txcred_reduced, mc_sched_reduced          |
+----------------------------------------------+----------------------------------------------+
| mc_sched, mc_sched_bank, mc_sched_rr,        | mc_sched_reduced                             |
| mc_sched_tree, mc_onehot                     |                                              |
+----------------------------------------------+----------------------------------------------+
| mc_lane_tx                                   | mc_lane_tx, mc_train_send                    |
+----------------------------------------------+----------------------------------------------+
| mc_train_send                                | mc_train_send, mc_link_phy_tx                |
+----------------------------------------------+----------------------------------------------+
| mc_link_phy_tx                               | mc_link_phy_tx                               |
+----------------------------------------------+----------------------------------------------+
| mc_lane_rx, mc_lane_rx_deskew, mc_rf_1r1w    | mc_lane_rx                                   |
+----------------------------------------------+----------------------------------------------+

The modules that no routed run contains are listed in the table below with
the reason.

+----------------------------------------------+----------------------------------------------+
| Module                                       | Reason                                       |
+==============================================+==============================================+
| mc_credgen, mc_credgen_bank,                 | ``mc_credgen_reduced`` stopped in detailed   |
| mc_credgen_queue, mc_credgen_read,           | routing in both attempts                     |
| mc_credgen_rule, mc_credgen_slot,            |                                              |
| mc_credgen_state                             |                                              |
+----------------------------------------------+----------------------------------------------+
| mc_csr, mc_csr_events, mc_stats,             | ``mc_csr_reduced`` stopped in detailed       |
| mc_stats_bank                                | routing in both attempts                     |
+----------------------------------------------+----------------------------------------------+
| mc_pack, mc_pack_queue                       | Both layout attempts stopped in detailed     |
|                                              | routing (49,289 cells in the second)         |
+----------------------------------------------+----------------------------------------------+
| mc_txbuf, mc_txbuf_alloc, mc_txbuf_bank,     | ``mc_txbuf_reduced`` (41,772 cells) not run  |
| mc_txbuf_free, mc_txbuf_ingress,             |                                              |
| mc_txbuf_link, mc_txbuf_list, mc_txbuf_out,  |                                              |
| mc_txbuf_quota                               |                                              |
+----------------------------------------------+----------------------------------------------+
| mc_rxbuf, mc_rxbuf_arb, mc_rxbuf_link,       | ``mc_rxbuf_reduced`` is 133,460 cells, no    |
| mc_rxbuf_out, mc_rxbuf_parse, mc_rxbuf_place | layout per module run yet                    |
+----------------------------------------------+----------------------------------------------+
| mc_train_receive                             | Own logic not run, its ``mc_lane_rx`` and    |
|                                              | ``mc_train_disc`` are routed                 |
+----------------------------------------------+----------------------------------------------+
| mc_link_phy_rx                               | Build B training glue with one counter, not  |
|                                              | run                                          |
+----------------------------------------------+----------------------------------------------+
| mc_link_phy, mc_tx_path, mc_rx_path          | Connecting wrappers without registers        |
+----------------------------------------------+----------------------------------------------+
| mc_top_duplex, mc_top_tx, mc_top_rx          | Tops, 0.8 to 1.6 million cells (section 4.2) |
+----------------------------------------------+----------------------------------------------+
| mc_pkg, mc_lane_pkg, mc_crc32_table_pkg      | Packages without logic                       |
+----------------------------------------------+----------------------------------------------+

4.4 Gate-level reset from X
---------------------------

The synthesized netlist is simulated in Icarus Verilog from an unknown state,
to show that reset alone brings every control output to a known level. The
netlist is read with the ASAP7 RVT cell models and ``empty.v`` of the flow
and with the project's own macro models in ``dv/macros``. The testbench is
written by ``dv/gate/gate_tb.py`` from the port list of the netlist's top
module, so one script serves the three tops and any unit. Icarus ignores the
specify blocks of the cell models, so the run has zero delay and checks logic
only.

Every flip-flop, macro output and input starts at X. The clocks run from the
start, ``clk`` at 3.0 ns and every other input ending in ``_clk`` at 8.0 ns.
The other inputs are left undriven for two core cycles. Every input ending in
``rst_n`` is then asserted for 16 core cycles while every remaining input is
held at 0, the resets are released together, and the outputs are sampled
just before each of the next 48 rising edges of ``clk``. No edge of one clock
meets an edge of the other, a reset change or a sample, because zero-delay
cells would race there.

An output whose name ends in ``data``, ``keep``, ``dest``, ``user``,
``last`` or ``body`` is a data output. Its unknown bits at the end of the run
are printed but do not fail the check, because data is only defined while
its valid or sync output is asserted. Every other output is a control output
(valid, ready, interrupt, enables, PHY valid, sideband clock and sync, APB
ready and error, and the unit outputs such as ``ctrl`` of ``mc_csr``). A
control output fails the check if any of its bits is X or Z in any sample,
and each failing port is printed with the first cycle and the number of
cycles it was unknown. The check also fails when the netlist or the cell
models are missing, or when the testbench does not finish.

The check is run on the netlist that ``make synth`` wrote for the same
module, or on another netlist named by ``GATE_NETLIST``:

.. code-block:: sh

   make gatex SYN_TOP=mc_sbfc_tx SYN_UNIT=sbfc
   make gatex SYN_TOP=mc_top_rx GATE_NETLIST=<netlist>

Icarus runs under a virtual memory limit of 7.6 GiB (``GATE_MEM_KB``), and the
peak memory and run time of both the compile and the run are written beside
the log in ``<BUILD>/gate/<module>``.

The results are listed in the table below. Memory is the peak resident size
of the compile, which is larger than that of the run.

================= ======== ====== ================ ======== ========== =======
Module            Cells    Flops  Control ports    Result   Memory GiB Time s
================= ======== ====== ================ ======== ========== =======
mc_sbfc_tx        1,649    399    4 (4 bits)       Pass     0.04       1
mc_sbfc_rx        2,228    511    3 (56 bits)      Pass     0.04       1
mc_pack           57,720   4,893  4 (261 bits)     Pass     0.59       16
mc_csr            139,674  19,258 5 (137 bits)     Pass     1.85       63
mc_top_rx         993,364  94,923 6 (6 bits)       Not run  7.20       229
mc_top_duplex     629,736  86,464 7 (22 bits)      Pass     6.29       153
mc_top_tx_reduced 176,619  21,304 6 (21 bits)      Pass     1.95       43
mc_top_rx_reduced 259,195  26,319 6 (6 bits)       Pass     2.77       121
================= ======== ====== ================ ======== ========== =======

The units were synthesized from the RTL of this revision with the make
targets of section 4, ``mc_csr`` with per-module ABC. ``mc_csr`` carries the
statistics RAM macro. Every data output was known at the end of the run
except ``pay_data`` of ``mc_pack`` (416 bits), whose payload registers have
no reset and are loaded only with a flit.

A copy of the ``mc_sbfc_tx`` netlist with every ``RESETN`` pin of its
flip-flops tied high fails the check on ``sb_tx_sync``, unknown in all 48
cycles.

The ``mc_top_duplex`` row and the two build B rows are for the reduced
configuration (section 4.5), the build B rows on the RTL of ae501ae.
The ``mc_top_rx`` netlist was taken from a whole-top synthesis of the RTL of
this revision with the module hierarchy kept. Its compile did not finish.
Icarus had reached 7.20 GiB without writing its output when the kernel
stopped it, because the machine ran out of memory. The unit compiles took 10
to 14 KiB per cell, which points to 10 to 13 GiB for a whole top. The three
tops can therefore only be checked with ``GATE_MEM_KB`` raised, on a machine
with that much memory to spare. At full size their control outputs have not
been checked at gate level. The reduced ``mc_top_duplex`` took 10.5 KiB per
cell and passes.

4.5 Reduced whole top
---------------------

The reduced configuration cuts the channel count to 16 and keeps the full
1,024 staging cells and 2,048 receive cells, so the buffers keep the RAM and
register file macros of the full size. Build B has its own wrappers in
``syn/reduced``, ``mc_top_tx_reduced`` and ``mc_top_rx_reduced``. They take
``CFG_B`` with the channel count of ``CFG_REDUCED``, because ``CFG_REDUCED``
carries the in-band acknowledge and the 256-entry replay buffer of build A.
Each top is synthesized whole with per-module ABC:

.. code-block:: sh

   make synth SYN_TOP=mc_top_tx_reduced SYN_CORES=2 SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0

The runs of ``mc_top_duplex_reduced`` are listed in the table below. Both
were taken at the earlier reduced size, with 128 staging cells and 256
receive cells, and the top has not been synthesized at the current size.

================================ ======== ====== ====== ======== ========= =======
Top                              Cells    Flops  Macros Slack ps Wall time Peak GB
================================ ======== ====== ====== ======== ========= =======
mc_top_duplex at ``CFG_REDUCED`` 629,736  86,464 14     280.4    1 h 25    3.5
mc_top_duplex at ``CFG_REDUCED`` 628,894  86,550 14     506.5    31 min    3.5
================================ ======== ====== ====== ======== ========= =======

The first row used the RTL at the start of the previous release. At 16
channels the credit state of ``mc_credgen_state`` was built from banks of 32
channels, which gave no bank at all, so none of its registers was driven.
The bank size is now the smaller of the channel count and 32, and the run
used that change. The worst path, 52 cells, runs from the update stage of
``mc_credgen_state`` into the ``avail_ge1`` registers of a bank. Of the
flip-flops, 76,371 have no reset.

The second row is the same make target on the RTL of this release, with the
reworked ``mc_credgen``, ``mc_rxbuf`` and ``mc_txbuf``. Its worst setup path,
+506.5 ps over 29 cells, runs from the ``phy_tx_ready`` input into the latency
queue of ``mc_pack``, and the worst register-to-register path, +594.1 ps over
50 cells, from the held forward flag of the ``mc_txbuf`` channel register
file into the ingress state. The hold check before placement, with ideal
clocks, fails by 11.6 ps from a packer register straight into the write data
of a replay RAM macro, whose library hold time is 50 ps, which is left to
hold repair in layout.

The build B reduced tops were synthesized with the same make target, one
after the other, first on the merged gate-level branch at this release's
start (RTL of 9ec3f19) and again on the RTL of ae501ae. The results are
listed in the table below.

================== ======= ======= ====== ====== ======== =========== ========= =======
Top                RTL     Cells   Flops  Macros Slack ps Internal ps Wall time Peak GB
================== ======= ======= ====== ====== ======== =========== ========= =======
mc_top_tx_reduced  9ec3f19 356,718 48,426 20     466.4    619.3       15 min    2.2
mc_top_rx_reduced  9ec3f19 339,711 40,668 40     373.9    647.2       23 min    2.0
mc_top_tx_reduced  ae501ae 176,619 21,304 45     515.8    515.8       8 min     1.3
mc_top_rx_reduced  ae501ae 259,195 26,319 56     340.2    340.2       18 min    1.7
================== ======= ======= ====== ====== ======== =========== ========= =======

On 9ec3f19 the worst path of ``mc_top_tx_reduced`` runs from
``phy_tx_ready`` into the latency queue of ``mc_pack`` (29 cells), and its
hold check before placement fails by 8.3 ps into the replay RAM macro, as in
the duplex top. The worst path of ``mc_top_rx_reduced`` is the sideband
output, and its worst register-to-register path, 49 cells, runs from the
read data of a link register file of ``mc_rxbuf_link`` into the record FIFO.

Between the two revisions the staging buffer's link and cell header files,
banks and channel word file were placed in macros and the packer queues were
reworked, and the transmit top has half the cells of the earlier run. On
ae501ae the worst path of ``mc_top_tx_reduced``, 49 cells, runs from the
read data of the channel word register file of ``mc_txbuf`` into the ingress
state, and the ``phy_tx_ready`` path into the bulk queue of ``mc_pack``
follows at +571.6 ps. The worst path of ``mc_top_rx_reduced``, 51 cells,
runs from the record register of ``mc_rxbuf_parse`` into the record FIFO of
``mc_rxbuf``, and the sideband outputs follow at +373.9 ps. Neither top has
a failing endpoint at the slow corner. The hold check before placement fails
by 11.7 ps in both, into the write data of a 32x46 register file macro (the
channel word file of ``mc_txbuf`` and a deskew file of ``mc_lane_rx``),
which is left to hold repair in layout.

``make gatex SYN_TOP=mc_top_duplex_reduced GATE_NETLIST=<netlist>`` passes on
the first netlist (section 4.4). Every one of the 7 control outputs (22 bits)
is known in all 48 samples after reset. The compile took 74 seconds at a
peak of 6.29 GiB and the run 79 seconds at 2.24 GiB. The AXI4-Stream output
data, keep, last, destination and user bits were still unknown at the end,
which the check allows because ``m_axis_tvalid`` was low.

``make gatex`` passes on both build B netlists of ae501ae. All 6 control
outputs of ``mc_top_tx_reduced`` (21 bits) and of ``mc_top_rx_reduced``
(6 bits) are known in all 48 samples after reset. The transmit top compiled
in 21 seconds at 1.95 GiB and ran in 22 seconds at 0.71 GiB, and the receive
top compiled in 50 seconds at 2.77 GiB and ran in 71 seconds at 1.01 GiB.
Every data output of the transmit top was known at the end. The
AXI4-Stream output data, keep, last, destination and user bits of the
receive top were unknown, as in the duplex top, with ``m_axis_tvalid`` low.

4.6 Top-level test on the netlist
---------------------------------

``make gatesim`` runs the build A top-level testbench, with its scoreboard,
on two instances of the synthesized netlist of ``mc_top_duplex`` at
``CFG_REDUCED``. With ``GSIM_BUILD=b`` it runs the build B testbench on the
netlists of ``mc_top_tx_reduced`` and ``mc_top_rx_reduced``, joined through
the lane model and the sideband model. ``GSIM_NET`` names the tops that are
taken as netlists, and any other top of the build is built from its RTL
(``GSIM_NET=mc_top_tx_reduced`` runs the transmit netlist against the
receive RTL). ``GSIM_RTL=1`` builds the same testbench on RTL alone. The
testbenches take the reduced tops under the define ``MC_REDUCED``, and a test
that sends to channel 16 or above fails at this size. The simulator is Verilator,
because Icarus cannot run the class-based testbench.

Verilator does not take the sequential primitives of the ASAP7 cell models,
so ``dv/gate/cell_models.py`` writes two-state models of the netlist's cells
from the ``function``, ``ff`` and ``latch`` attributes of the ASAP7 Liberty
files at build time. ``make gatecells`` compares them in Icarus with the
PDK's own models over every input combination of each gate and random
clocked sequences of each flip-flop. The comparison passes on the 74 cell
types of the duplex netlist and on all 192 RVT cells, and a copy with a
broken AND gate and flip-flop model fails it with 2,993 mismatches.

Verilator copies a module into every instance, so two netlists in one build
need twice the memory of one, about 14 KB per cell instance, or 17 GB for
two duplex netlists. Two earlier builds in that form did not finish (38
minutes at 6.6 GB, and more than 51 minutes, both still in Verilator). Each
netlist is therefore verilated once into a library (``--lib-create``) in a
run of its own, kept in ``<BUILD>/gatesim/lib/<top>``, and the testbench is
built on the libraries. ``dv/gate/netlist_rtl.py`` first writes every cell of
the netlist as its model, a continuous assignment or a clocked block, which
removes the inlining of 630,000 cell instances. ``make gatertl
SYN_TOP=mc_pack_framer`` compares that rewrite with the same netlist on the
cell models, cycle by cycle for 3,000 cycles. It passes, and a copy with
every tenth AND gate turned into an OR fails from cycle 4. The check runs on
unit netlists without RAM macros, because the macro models scramble their
read data with ``$urandom``.

The results on the netlist of the second row of the first table in section
4.5 (628,880 standard cells and 14 macros, earlier reduced size) are listed
in the table below, all on seed 1.

================= ====== =============== ======================
Test              Cycles Run time        Result
================= ====== =============== ======================
crc_first         3,560  1 min 08        Pass
latency_idle      5,032  1 min 33        Pass
bringup           5,586  1 min 44        Pass
reg_after_reset   10,623 3 min 13        Pass
crc_wrap          6,775  2 min 14        Pass
wrap              13,346 3 min 53        Pass
================= ====== =============== ======================

The library took 17 minutes at a peak of 4.39 GB (7 minutes in Verilator and
9.5 minutes in gcc over 466 files), and the testbench 75 seconds at 325 MB.
The flip-flops inside the library may start at zero rather than at the
random values of ``+verilator+rand+reset+2``, which has not been checked, so
this test does not replace the check from X of section 4.4.

At the current reduced size the duplex testbench was built on RTL
(``GSIM_RTL=1``) to show that the top still works with the full-size
buffers. The results are listed in the table below, all on seed 1.

================= ====== ======== ======
Test              Cycles Run time Result
================= ====== ======== ======
crc_first         3,560  0.8 s    Pass
latency_idle      5,032  1.2 s    Pass
bringup           5,586  1.3 s    Pass
reg_after_reset   10,431 2.4 s    Pass
crc_wrap          5,180  1.2 s    Pass
wrap              6,562  1.6 s    Pass
reset_mid_a       8,586  2.1 s    Pass
reset_mid_b       8,650  2.2 s    Pass
================= ====== ======== ======

The first build of this testbench at the current size was stopped after 17
minutes, because two gcc calls on single combinational functions of
``tb_top`` had reached 8 GB each and the machine's memory was full. Every
testbench build of ``make gatesim`` now splits long functions
(``--output-split-cfuncs 2000``), and the build then took 6 minutes at a
peak of 0.46 GB.

The build B testbench was built on the RTL of both reduced tops
(``make gatesim GSIM_BUILD=b GSIM_RTL=1``) in 4 minutes 37 seconds at a peak
of 1.86 GB. The results on seed 1 are listed in the table below.

============ ====== ==================================================
Test         Cycles Result
============ ====== ==================================================
latency_idle 4,965  Pass, 8 cycles to the last lane word, 12 to TLAST
bringup      5,281  Fail, last packet queued for channel 250
============ ====== ==================================================

The bring-up test ends with a latency-class packet on channel 250, which the
reduced tops do not have, so it cannot run at this size.

The build B mode was then run on the netlists of ae501ae from section 4.5,
seed 1, with ``make gatesim GSIM_BUILD=b GSIM_TESTS=<test>``. The transmit
netlist was first run against the receive RTL
(``GSIM_NET=mc_top_tx_reduced``) while the receive top was still in
synthesis, and then both netlists were joined through the lane model and
the sideband model. The results are listed in the table below.

================== ================= ====== ======== ==================================================
Netlists           Test              Cycles Run time Result
================== ================= ====== ======== ==================================================
mc_top_tx_reduced  latency_idle      4,965  14 s     Pass, 8 cycles to the last lane word, 12 to TLAST
Both               latency_idle      4,965  20 s     Pass, 8 cycles to the last lane word, 12 to TLAST
Both               reg_after_reset   10,034 42 s     Pass
Both               reset_tx_core     2,260  n/a      Fail, packet queued for channel 43
Both               reset_rx_core     2,260  n/a      Fail, packet queued for channel 43
Both               reset_tx_sideband 2,260  n/a      Fail, packet queued for channel 43
Both               reset_rx_sideband 2,260  n/a      Fail, packet queued for channel 43
================== ================= ====== ======== ==================================================

The cycle counts and both latencies of ``latency_idle`` equal those of the
RTL run. The four reset tests of build B send traffic to channel 43, which
the reduced tops do not have, so they cannot run at this size, and they
have not been run on the RTL at this size either. The receive netlist has
not been run against the transmit RTL on its own, because the run on both
netlists passed.

The builds are listed in the table below, each with its wall time and peak
resident size.

================================================= ========= =======
Build                                             Wall time Peak GB
================================================= ========= =======
Library of ``mc_top_tx_reduced`` (176,574 cells)  3 min 12  1.37
Library of ``mc_top_rx_reduced`` (259,139 cells)  4 min 51  1.97
Testbench, transmit netlist and receive RTL       2 min 56  0.93
Testbench, both netlists                          47 s      0.91
================================================= ========= =======

Earlier, the two reset tests failed at the reduced size until the packet sent
in the first cycle after a reset was moved from channel 77 to channel 77
modulo the channel count. The source had sent the first beat of that packet,
which is allowed in that cycle regardless of ``tx_chan_ready``, and then
waited forever on a ready bit the reduced top does not have. The testbench
now fails a test at once when it queues a packet for a channel the DUT does
not have, so tests that use higher channels (single_packet uses channel 250,
credit_return channels up to 57) fail at the reduced size with that message
instead of running into the watchdog.

5. Not Run
==========

The following steps were not run:

- Layout of the units listed without routed figures in section 4.3, and of
  any top.
- The gate-level check from X on a whole top at full size (section 4.4),
  because the Icarus compile of a full top netlist needs more memory than the
  machine had free. The three reduced tops pass it.
- Synthesis of ``mc_tx_path`` and ``mc_rx_path`` on their own. Their units
  are in the results table above, and the path modules add only wiring and
  the statistics taps.
