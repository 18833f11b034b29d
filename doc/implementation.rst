================================
Maratea-C2C Implementation Notes
================================

1. Flow
=======

Build A is synthesized with the stock OpenROAD flow on the ASAP7 PDK at the
core clock of 333 MHz (3,000 ps). Units are synthesized on their own as their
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
Macros                ``fakeram7_256x256``, ``fakeram7_64x256``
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

Every other array is built from flip-flops. The slang frontend runs with
``--no-implicit-memories`` because per-channel and per-cell tables are written
from unrolled loops, and Yosys turns each such array into a memory with one
write port per loop iteration. Its write priority pass then did not finish
within ten minutes on ``mc_txbuf``. The register file wrapper ``mc_rf_1r1w``
is not mapped to the fakeregfile macros, so its arrays are flip-flops and are
counted in the cell figures below.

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
released through ``mc_sync_reset``. No other timing exception is used, and the
clock is never relaxed to make a unit pass.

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
================ ========================================================= ======== ====== ======== ===========

Every unit in the table meets 3,000 ps at the slow corner. Synthesis of
``mc_txbuf`` and ``mc_sched`` was started with the same target, but ABC
technology mapping had not finished after about an hour and after more than
20 minutes, and both runs were stopped, so these units have no figure yet.
A run of ``mc_credgen`` was stopped during coarse synthesis, and ``mc_rxbuf``
has not been synthesized.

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

- Layout (``make pnr``), and with it setup after routing, hold at the fast
  corner after clock tree synthesis and routing, and the router checks. At
  about 30,000 cells routed per hour, the larger units alone take hours, and
  no layout was started.
- The whole top (``mc_top_duplex``), because the integrated top was not yet
  complete when the units were synthesized.
- Gate-level simulation of the synthesized netlist.
