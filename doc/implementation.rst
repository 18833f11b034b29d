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

Two corners are defined. Setup is checked at the slow corner and hold at the
fast corner. The macros use the same library file in both corners.

====== =================================== =================
Corner Libraries                           Check
====== =================================== =================
WC     ASAP7 RVT SS, fakeram               Setup
BC     ASAP7 RVT FF, fakeram               Hold
====== =================================== =================

1.2 Memories
------------

The single-port RAM wrapper ``mc_ram_sp`` maps to ASAP7 fakeram macros when
``MC_FAKERAM`` is defined. A depth that is a multiple of 256 uses
``fakeram7_256x256``, any other depth ``fakeram7_64x256``, tiled in rows and
columns. The macros are black boxes in synthesis and are timed from their
liberty views.

The register file wrapper ``mc_rf_1r1w`` maps every file over 4,096 bits to
the fakeregfile macros under the same define, tiled from
``fakeregfile_128x64`` (depth of 128 or more), ``fakeregfile_64x64`` or
``fakeregfile_32x46``. The macro views give no order between a read and a
write of one entry at the same edge, so the wrapper holds each write for one
cycle and forwards it to a read of the same entry. The descriptor links of
``mc_rxbuf`` take 32 ``fakeregfile_128x64`` macros and its cells 8
``fakeram7_256x256`` macros.

Every other array is built from flip-flops. The slang frontend runs with
``--no-implicit-memories`` because per-channel and per-cell tables written
from unrolled loops become Yosys memories with one write port per loop
iteration, whose write priority pass does not finish. Indexed updates are
therefore written as an AND of two predecoded halves of the index, in
generate loops.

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
Clock uncertainty        50      ``clk``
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

The results of every unit synthesized so far are listed in the table below.
Slack is the worst setup slack at the slow corner, over all endpoints
including ports. Internal slack is the worst register-to-register slack.
Cells include flip-flops and macros.

================ ========================================================= ======== ====== ======== ===========
Module           Make target                                               Cells    Flops  Slack ps Internal ps
================ ========================================================= ======== ====== ======== ===========
mc_crc32         ``make synth SYN_TOP=mc_crc32 SYN_UNIT=pack``             4,281    160    1,327.3  2,698.5
mc_pack_framer   ``make synth SYN_TOP=mc_pack_framer SYN_UNIT=pack``       7,616    1,120  277.4    2,542.6
mc_pack          ``make synth SYN_TOP=mc_pack SYN_UNIT=pack``              55,521   4,893  134.9    1,644.9
mc_lane_tx       ``make synth SYN_TOP=mc_lane_tx SYN_UNIT=lane``           14,024   1,041  266.0    2,343.4
mc_lane_rx       ``make synth SYN_TOP=mc_lane_rx SYN_UNIT=lane``           108,198  18,188 107.1    1,753.8
mc_sbfc_tx       ``make synth SYN_TOP=mc_sbfc_tx SYN_UNIT=sbfc``           1,550    396    243.6    2,361.4
mc_sbfc_rx       ``make synth SYN_TOP=mc_sbfc_rx SYN_UNIT=sbfc``           2,228    511    1,361.8  2,394.3
mc_sched_rr      ``make synth SYN_TOP=mc_sched_rr SYN_UNIT=sched``         5,554    255    -93.3    2,081.9
mc_txcred        ``make synth SYN_TOP=mc_txcred SYN_UNIT=sched``           94,109   7,004  62.2     1,496.5
mc_credgen       ``make synth SYN_TOP=mc_credgen SYN_UNIT=credgen``        443,075  29,465 30.3     30.3
mc_sched         ``make synth SYN_TOP=mc_sched SYN_UNIT=sched``            221,589  19,369 -775.1   655.8
mc_txbuf         ``make synth SYN_TOP=mc_txbuf SYN_UNIT=txbuf``            363,217  51,675 -364.2   458.6
mc_rxbuf         ``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf``            289,909  28,285 -1,691.2 -685.4
mc_stats         ``make synth SYN_TOP=mc_stats SYN_UNIT=stats``            131,794  18,215 649.7    971.4
mc_csr           ``make synth SYN_TOP=mc_csr SYN_UNIT=csr``                139,794  19,249 937.8    937.8
================ ========================================================= ======== ====== ======== ===========

The seven large units in the table were run with ``SYNTH_HIERARCHICAL=1
SYNTH_MINIMUM_KEEP_SIZE=0`` added to the make target, so that ABC maps each
module on its own. Flat ABC mapping of these units did not finish within 40
minutes. ``mc_csr`` includes ``mc_stats``, and both carry the statistics RAM
macro (2,751.9 um2 of their areas of 21,467 and 20,476 um2). ``mc_txbuf`` holds
16 register file macros in 69,585 um2.

Every register-to-register path in the table meets 3,000 ps at the slow
corner. Three figures are port paths of units measured on their own. In
``mc_sched_rr`` the path from ``req_second`` to ``idx`` has 13 cells, about
640 ps of logic, between the two 1,200 ps port budgets, and inside ``mc_sched``
it is not a port path. In ``mc_txcred`` the worst path runs from ``busy`` to
``rel_valid`` between the two port budgets. In ``mc_txbuf`` the worst path,
-187.8 ps, runs from ``s_tdest`` through the 256-way read of the incoming
beat's channel state and the quota charge of held beats into every
``tx_chan_ready`` flip-flop. ``s_tdest`` comes from the user side, so no
register of another unit shortens it. The next paths, -144.2 ps from
``grant_onehot`` and -121.7 ps from the grant fields, run through the bank mask
and the cell allocator into a write enable of the cell header file. Both are
listed as known issues. The one-hot grant register that ``mc_sched`` now
drives removed the buffer chain on the grant channel, which gave -557.2 ps
before.

The ``mc_credgen`` figure is for its banked credit state: eight
``mc_credgen_bank`` modules of 32 channels each hold the registers and tables,
the update rules return steps that each channel adds to its own registers, and
every 256-way read sits in its own ``mc_credgen_read`` module. The run took 44
minutes at a 1.1 GB peak. The worst path, 60 cells deep, runs from a
registered update channel through the window read, the rule and the channel's
12-bit adder to the unused-credit compare. Its 30.3 ps of slack before
placement is thin.

The ``mc_txbuf`` figures are for the split unit (ingress, list, allocator,
bank and output modules), in which the bank choice for a write is prepared
from registers before the grant read and ``tx_chan_ready`` no longer depends
on the read indexed by ``s_tdest``. The ``s_tdest`` path is gone from the
worst paths, and every register-to-register path meets 3,000 ps with 458.6 ps
to spare. The worst path, -364.2 ps and 48 cells, now runs from the
``grant_onehot`` port through the list update into the link files of
``mc_txbuf_link``. At the top ``grant_onehot`` comes straight from a register
of ``mc_sched``, so the 1,200 ps input budget of the unit run overstates the
path, but it is not shown to meet timing there. The unsplit unit gave
-187.8 ps from ``s_tdest`` and -144.2 ps from ``grant_onehot``.

``mc_sched`` now keeps the per-channel counts, deficits and quanta in eight
``mc_sched_bank`` modules and builds its pick trees in one module each, and it
maps in 34 minutes (it includes ``mc_txcred``). Its register-to-register paths
meet 3,000 ps with 655.8 ps to spare. The failing paths start at the ``link``
port: -775.1 ps from ``link`` to ``byp_gnt``, a path that is combinational at
both ends and carries both port budgets, and -574.5 ps from ``link`` into the
deficit registers of every bank. At the top ``link`` comes from a register of
the training unit.

``mc_rxbuf`` with its reworked parser and output arbiter maps in 31 minutes
and fails by far. Its worst register-to-register path, -685.4 ps and 78 cells,
runs from the record register of ``mc_rxbuf_parse`` to the forward hit
register of ``mc_rxbuf_out``, and the worst path overall, -1,691.2 ps, runs from
the ``avail_ge1`` port through the output arbiter to the same register. Both
need a pipeline stage between placement and the output arbiter, which the
receive latency target of 12 cycles leaves no room for as the unit stands.
The three runs used ``SYN_CORES=1`` on a machine that was running the
regression at the same time.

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

5. Not Run
==========

The following steps were not run:

- The whole top. Three runs of ``make synth SYN_TOP=mc_top_duplex`` did not
  finish. The first, on the unreworked RTL, was stopped after 14 minutes to
  free memory for the unit runs. The second was still in coarse optimization
  after about an hour and was stopped. The third, with per-module ABC on the
  RTL with the reworked scheduler, credit and receive units but the earlier
  staging buffer, had mapped the transmit, lane and credit queue modules when
  the machine ran out of memory after 74 minutes in ABC of
  ``mc_credgen_state`` (5.5 GB peak, with other jobs running). A run of
  ``make synth SYN_TOP=mc_top_tx`` with per-module ABC was stopped after 100
  minutes, with ABC still mapping the scheduler's pick trees, and
  ``mc_top_rx`` was not run. A fourth run of ``make synth
  SYN_TOP=mc_top_duplex`` with per-module ABC, on the RTL before the split
  scheduler, credit, receive and staging buffer units, was stopped after 16
  minutes, still in coarse synthesis at 4.2 GB, to free memory for the unit
  runs and test builds.
- Layout (``make pnr``), and with it setup after routing, hold at the fast
  corner after clock tree synthesis and routing, and the router checks.
- Gate-level simulation of the synthesized netlist.
