==================================
mc_sched Transmit Record Scheduler
==================================

1. Design
=========

``mc_sched`` picks one channel per cycle out of ``CFG.channels`` and grants
it a burst of one or two staged records, a release record, or nothing. It also
answers the bypass request of ``mc_txbuf`` in the same cycle. The unit is made
of five modules:

- ``mc_sched`` forms the request bitmaps, answers the bypass, and holds the
  order history, the pack queue credits and the grant register.
- ``mc_sched_bank`` holds the staged counts, the DRR deficits and the quanta
  of 32 channels. ``mc_sched`` instantiates eight of them at 256 channels.
- ``mc_sched_rr`` holds a round-robin pointer and picks from one or two
  request pools. It is used once for the latency class and once for the bulk
  class.
- ``mc_sched_tree`` is the log-depth priority tree inside ``mc_sched_rr``.
- ``mc_txcred`` holds the credit counters and offers release candidates. It is
  described in its own chapter. Its two-credit flags ``ge2`` leave the unit
  as ``credit_two`` for the staging buffer.

Every count that gates a pick (staged count, available credit, deficit) is a
register per channel, updated in parallel from the one-hot pick. No
channel-indexed multiplexer sits in the loop from pick to grant to counts, so
the loop closes in one cycle at 333 MHz. State that the pick does not read in
every cycle is written back by channel from one computed value, as section 7
describes.

2. Ports
========

The ports are listed below. All are synchronous to ``clk``.

=============== ===== ================== ================================================
Port            Dir   Type               Description
=============== ===== ================== ================================================
clk             in    logic              Core clock
rst_n           in    logic              Active-low asynchronous reset
link            in    mc_link_ctl_t      ``active`` and ``init`` used
ctrl            in    mc_ctrl_t          ``release_idle`` and ``release_floor`` used
stage_valid     in    logic              One or two records of ``stage_chan`` staged
stage_chan      in    mc_chan_t          Channel of the stage event
stage_two       in    logic              Two records staged
head_lat        in    logic [N-1:0]      Class of the head staged record
head_two_ok     in    logic [N-1:0]      First two staged records readable together
byp_valid       in    logic              Bypass request
byp_req         in    mc_bypass_req_t    Channel, record count and queue of the beat
byp_gnt         out   logic              Bypass granted (combinational)
grant_valid     out   logic              Grant (registered)
grant           out   mc_grant_t         Channel, burst, queue, release and count
lat_pop         in    logic [1:0]        Records removed from the latency queue
bulk_pop        in    logic [1:0]        Records removed from the bulk queue
bulk_busy       in    logic [N-1:0]      Channel has records in the bulk queue
ret             in    mc_ret_t           Credit updates from the peer
credit_two      out   logic [N-1:0]      Channel has two credits or more (``ge2`` of mc_txcred)
tbl_req         in    mc_tbl_req_t       TBL_QUANTUM accesses
tbl_rdata       out   logic [15:0]       Read data of the last ``rd``
=============== ===== ================== ================================================

3. Pick Rules
=============

3.1 Requests
------------

A channel requests when it has at least one staged record, at least one
credit, room in its pack queue, and the link is active. The bitmaps that form
the request are listed below.

==================== =========================================================
Bitmap               Set for channel c when
==================== =========================================================
has-cells            staged count of c is nonzero (two for a burst)
has-credit           available credit of c is nonzero (two for a burst)
latency              ``head_lat[c]`` is set and c has no bulk record in flight
in flight            c had a bulk grant, a bulk bypass grant or a release
                     grant in the last four cycles, or ``bulk_busy[c]`` is set
==================== =========================================================

A channel with a latency head and bulk records in flight is treated as bulk
and its records go to the bulk queue, so they stay behind the earlier ones.
A latency bypass grant does not put its channel in flight, because its
record goes to the latency queue, which the packer serves ahead of the bulk
queue.

3.2 Latency class
-----------------

Latency requests have strict priority over bulk requests. Among them the pick
is round robin, and the channel after the last latency grant comes first.

3.3 Bulk class
--------------

Bulk channels are served by deficit round robin. Every granted record is
charged 34 bytes (one full cell of 32 bytes plus the 2-byte record header),
whatever its real length. A channel may be picked while its deficit is
positive. When no requesting bulk channel has a positive deficit, a new round
starts in the same cycle: every requesting bulk channel gains its quantum, and
the pick is made among all of them. The last granted bulk channel keeps
priority while its deficit lasts. A channel with no staged records has its
deficit cleared. Over a long run every backlogged bulk channel therefore gets
a share of records equal to its quantum divided by the sum of the quanta.

3.4 Bursts
----------

A grant covers two records when the channel has at least two staged records,
at least two credits, ``head_two_ok[c]`` set and two free places in the
target pack queue. Otherwise it covers one record.

3.5 Pack queue credits
----------------------

One credit count is kept per pack queue, starting at ``CFG.pack_queue_depth``.
Each record granted into a queue (including bypass and release records)
takes one credit at the grant. The credits given back by ``lat_pop`` or
``bulk_pop`` can be taken by the pick of the cycle in which they are
asserted, because ``mc_pack`` registers the pop count and its queue places
are already free. A queue is never given more records than it has room for.

The loop from a pick to its credit coming back is then at least three
cycles, and eight places carry more than the packer's 1.53 records a cycle.
When the pop count was added only at the following edge, the loop was a cycle
longer and eight places carried exactly 1.5 records a cycle (in throughput,
500 pairs and 499 single records in every 1,000 cycles), so every second
grant had to be a pair. In throughput_stalled the two stalled
consumers leave each bulk channel a credit window of about 14 cells, and
about 87 of every 1,000 grants went as single records to a channel with one
credit or one staged record while the queue had room for two. Each of these
left the packer short of a record, so it padded the flit, and the test
reached 90.2% of payload. With the pops counted in their own cycle the bulk
queue stays full, the packer sets the rate, and single grants cost nothing.
throughput_stalled then reaches 94.0% of payload, and throughput and
throughput_one 94.1%, on seed 1 (``make JOBS=2 top``, then
``build/top/Vtb +TEST=<name> +seed=1``).

3.6 Bypass
----------

A bypass request is eligible in a cycle when all of the following hold:

- the link is active and no ``link.init`` is present;
- no staged record of equal or higher priority requests in this cycle, which
  means no latency request for a latency beat and no request at all for a
  bulk beat;
- the channel has no bulk record in flight;
- the channel has one credit, or two for a two-record beat;
- the target pack queue has room for the beat.

``byp_gnt`` is asserted in the same cycle when the request is eligible,
``grant_valid`` is low in this cycle, and in the previous cycle
``grant_valid`` was low or ``link.init`` was present. A bypass lands on
``rec_out`` one cycle after its grant and a RAM grant two cycles after it is
presented, so this rule keeps them apart. A grant presented in a
``link.init`` cycle is never read out by ``mc_txbuf``, so it does not hold
back a bypass in the next cycle.

An eligible request stops the pick and the release grant of its cycle. When
a latency beat is refused only because of a recent RAM grant, no new grant
is issued while it waits, so ``byp_gnt`` is asserted at the latest in the
second cycle after the first eligible request. The bound holds only when
``mc_txbuf`` presents the refused beat again in the following cycles. A beat
that is written to the RAM instead is served through the staging path.

The eligibility terms are the request bitmaps reduced by OR gates and the
credit and order bits of the requesting channel. The 256-way pick is kept out
of ``byp_gnt``, because ``mc_txbuf`` gates its RAM write with it in the same
cycle. The link enable and the one-record queue room are applied after the OR
reductions, so ``link`` and the pop ports reach ``byp_gnt`` through a few
gates.

3.7 Release grants
------------------

A release grant is issued when the pick has no request, no bypass request is
eligible, the bulk queue has room and ``mc_txcred`` offers a candidate. The
grant names the channel and carries ``rel_m1``. The record goes to the bulk
queue and counts as a bulk record in flight.

4. Timing
=========

The table below gives the cycle relations at the ports. Cycle t is the cycle
in which the first signal is valid.

======================================== ===========================================
Event in cycle t                         Effect
======================================== ===========================================
``stage_valid``                          records may be granted from cycle t+1,
                                         so ``grant_valid`` is first seen in t+2
pick in cycle t                          ``grant_valid`` and ``grant`` in t+1, credit
                                         and staged count already reduced in t+1
``byp_valid``                            ``byp_gnt`` in t, credit reduced in t+1
latency ``byp_valid`` eligible from t    ``byp_gnt`` by t+2 while the beat is held
``ret`` with an accepted update          credit usable by the pick of cycle t+2
``lat_pop``, ``bulk_pop``                queue credit usable in t
``bulk_busy[c]``                         masks channel c in cycle t
``link.init``                            no grant in t+1, credits zero in t+1
======================================== ===========================================

``head_lat`` may lag the grants by up to two cycles. ``head_two_ok`` must be
valid for the head records left after every grant issued up to the previous
cycle. The order masks cover a bulk grant seen on ``grant_valid`` in cycle t
up to cycle t+3, and its record is on ``rec_out`` in t+2, so ``bulk_busy[c]``
must be set from cycle t+4 at the latest.

5. Registers
============

The per-channel table and its reset value are given below. It is accessed
through ``tbl_req`` with ``tbl`` equal to TBL_QUANTUM. A write applies at the
clock edge and a read returns the value on ``tbl_rdata`` in the next cycle.

=========== ======= ===================== =====================================
Table       Width   Reset                 Meaning
=========== ======= ===================== =====================================
TBL_QUANTUM 16      DefQuantumBytes (256) DRR quantum in bytes per round, a
                                          written value below 68 is stored as 68
=========== ======= ===================== =====================================

6. Initialization and Corner Cases
==================================

``link.init`` clears the credits, the pending credit increases, the order
masks, the deficits and the round-robin pointers, and sets both queue credit
counts to the queue depth. The staged counts are kept, because the staging
buffer keeps its cells. A grant issued in the cycle before ``link.init``
still consumes its staged records.

An update for a channel number at or above ``CFG.channels`` is ignored, and so
is a table access or bypass request for such a channel.

The quantum is kept at 68 bytes or more, the charge of a two-record grant,
because a channel granted at every refill with a smaller quantum would lose
deficit every round until its 18-bit deficit wrapped to a large positive
value. With the minimum, a deficit stays between -67 and the largest quantum,
and an assertion checks both bounds.

7. Implementation
=================

7.1 Pick
--------

Each class is picked by a priority tree of ``mc_sched_tree`` with eight
levels at 256 channels. A leaf carries the request and a high-priority bit,
which is the request masked by the round-robin pointer. At every node the
lower half wins when it has a high-priority request, or when it has any
request and the upper half has no high-priority one. The node passes its
winner's index and ``pair_ok`` bit upward, so the root gives the channel
number and the burst size without an encoder. The levels are unrolled in one
module, and a channel count that is not a power of two is padded with idle
leaves. The bulk class runs two trees
on the same pointer, one over the channels with deficit left and one over
every bulk request, and takes the second only when the first is empty.
The pointer is held decoded as a mask of flip-flops, and its next value is
formed from two half-width thermometers of the granted index.

The leaves of both trees carry the staged, credit and class terms only. The
link enable and the one-record room of each pack queue are scalars, so they
are applied at the roots: a class is picked when its tree has a request and
its queue has room, and the pick fires only while the link is enabled. The
result is the same as with the terms at every leaf, because no grant,
release or bypass is issued without them. The link and pop ports then reach
the grant register and the deficit registers through a few gates instead of
the whole tree. The two-record room stays in the leaf data bit, where it
selects the burst size of the winner.

7.2 State
---------

State that the pick reads in every cycle is held per channel and updated in
parallel. Each channel adds one small step to its staged count and to its
available credit, and its deficit takes the sum with its quantum, formed from
flops ahead of the pick, or its old value, less the charge of the grant. Every
other state is written back by channel from one value computed per event.

The staged counts, deficits and quanta sit in ``mc_sched_bank``. ``mc_sched``
decodes the stage channel, the pick, the bypass channel, the table channel and
the four order history entries into one-hot vectors with the block's shared
decoder ``mc_onehot``, and each bank takes its 32-bit slice of them and
returns its slice of the has-cells and deficit bitmaps. A table read is an AND-OR of the quanta
with the one-hot channel in every bank, and the OR of the eight bank results
is registered into ``tbl_rdata``. The placement is listed below.

=================== ================= ==================================================
State               Storage           Update
=================== ================= ==================================================
Staged count        per channel, bank one step of -2 to +2 from the stage event and the
                                      one-hot pick
Deficit             per channel, bank quantum at a refill, charge from the one-hot pick
Available credit A  per channel       pending increase selected by channel, then the
                                      take from the one-hot inputs
Release age         per channel       cleared by activity, raised by the epoch tick
Limit L             per channel       accepted value written by channel
Consumed count S    per channel       registered amount added by channel a cycle later
Quantum table       per channel, bank register write from the one-hot channel
Order history       four channel      one entry per cycle, decoded into the mask
                    numbers
Round-robin pointer two masks         next mask from the granted index
=================== ================= ==================================================

7.3 Synthesis
-------------

The unit was synthesized with the OpenROAD flow on ASAP7 at the slow corner
and 3,000 ps, as the implementation chapter describes, and timed before
placement with ``syn/timing.tcl``. The results are listed below. Slack is the
worst setup slack over all endpoints including ports, and internal slack is
the worst register-to-register slack. Area is the cell area that synthesis
reports.

=========== ============================================================= ====== ===== ======== ======== ===========
Module      Make target                                                   Cells  Flops Area um2 Slack ps Internal ps
=========== ============================================================= ====== ===== ======== ======== ===========
mc_sched_rr ``make synth SYN_TOP=mc_sched_rr SYN_UNIT=sched SYN_CORES=1`` 5,554  255   637.4    -93.3    2,081.9
mc_txcred   ``make synth SYN_TOP=mc_txcred SYN_UNIT=sched SYN_CORES=1``   94,109 7,004 10,761.7 62.2     1,496.5
            ``SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0``
=========== ============================================================= ====== ===== ======== ======== ===========

``mc_sched_rr`` was built in its bulk form (two pools, 256 channels). Its
worst path runs from ``req_second[192]`` to ``idx[2]`` through 13 cells in
about 640 ps, which is the depth of the tree. The negative slack comes from
the two 1,200 ps port budgets of a path that is combinational at both ends.
Inside ``mc_sched`` the requests come from the request bitmaps and the index
goes to the decoder of the per-channel updates, so this path is timed only
as part of the whole unit. Hold at the fast corner showed -12.8 ps on the
mask flip-flop that feeds itself, before clock tree synthesis and hold repair.

The ``mc_txcred`` run is described in its own chapter. Its worst path runs
from ``busy[161]`` to ``rel_valid`` through 10 cells, between two port
budgets. Both rows were measured before the tree was unrolled into one module
and have not been run again.

The first runs of the whole unit gave no figures. Two flat runs (``make synth
SYN_TOP=mc_sched SYN_UNIT=sched SYN_CORES=1``) handed 312,873 and 289,872
gates to ABC, and were stopped by their 2,400 s limit after 19 minutes of ABC
time and by hand. A hierarchical run of the earlier revision, which held
every channel's state in ``mc_sched`` itself and built the tree recursively,
handed 183,075 gates of the ``mc_sched`` module to ABC, which had not
finished after 24 minutes. The deficit alone needs two 18-bit adders per
channel, and the staged count and the available credit one adder each.

With the channel banks and the unrolled tree, Yosys keeps 15 modules of the
unit apart: ``mc_sched``, eight ``mc_sched_bank``, two ``mc_sched_rr``, three
``mc_sched_tree`` and ``mc_txcred``. Run 4 also keeps the five ``mc_onehot``
decoders apart. The runs of this revision are listed
below, both made with ``timeout 3600 make synth SYN_TOP=mc_sched
SYN_UNIT=sched SYN_CORES=1 SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0``.

===== ========================================================================
Run   Result
===== ========================================================================
1     Coarse synthesis and the ABC mapping of ``mc_sched``, the eight
      banks, both pickers and the three trees took 17 minutes together. The
      3,600 s limit then stopped the run in the ABC mapping of
      ``mc_txcred``, which had run for 42 minutes at a load average near 50.
2     Stopped by hand in coarse synthesis after 25 minutes at a load average
      near 55, because ``mc_txcred`` alone had needed longer than the time
      left for the run.
3     Finished in 34 minutes with ``timeout 4800``: 221,589 cells, 19,369
      flops, worst slack -775.1 ps from the ``link`` port to ``byp_gnt``,
      -574.5 ps from ``link`` into the deficit registers, and 655.8 ps of
      register-to-register slack.
===== ========================================================================

The failing paths of run 3 start at the ``link`` port, which the unit run
gives a 1,200 ps input budget. At the top ``link`` comes from a register of
the training unit, but the unit run does not show that. In run 3 the link
enable and the one-record queue room gated every leaf of both pick trees, so
``link`` reached ``byp_gnt`` and the deficits through the whole tree. They
are now applied at the roots (section 7.1), and run 4 below was made on that
revision with the same command and ``timeout 3600``. It took 53 minutes,
with 867 MB at its peak, at a load average near 17.

===== ========================================================================
Run   Result
===== ========================================================================
4     225,830 cells, 19,369 flops, 27,889.7 um2, worst slack -369.1 ps from
      ``bulk_busy`` to ``byp_gnt``, and 646.4 ps of register-to-register
      slack
===== ========================================================================

The worst path of run 4 from each group of input ports is listed below,
separately to the output ``byp_gnt`` and to the registers. These figures
come from a timing query of the run 4 netlist, made with the flow's
``openroad`` on ``1_synth.odb`` and not part of ``syn/timing.tcl``. Ports
with no path to an output are marked with a dash.

================ ================ ================ =========================================
Input port       To ``byp_gnt``   To registers     Register end of the worst path
================ ================ ================ =========================================
``link``         134.4            223.9            deficit (was -775.1 and -574.5 in run 3)
``bulk_busy``    -369.1           -247.1           deficit
``head_lat``     -290.3           -168.4           deficit
``bulk_pop``     101.3            -103.7           deficit
``lat_pop``      150.4            -31.9            deficit
``byp_req``      -3.7             108.6            deficit
``byp_valid``    337.6            453.5            deficit
``head_two_ok``  ``-``            249.2            deficit
``stage_chan``   ``-``            576.6            available credit
``ret``          ``-``            399.8            credit limit
================ ================ ================ =========================================

The ``link`` paths now meet their budgets. The paths that still fail start
at ports that select a class at every leaf of the trees. ``head_lat`` and
``bulk_busy`` decide whether a channel requests as latency or bulk, so they
pass through the OR reduction of a whole tree to ``byp_gnt`` (a latency
request blocks every bypass) and through the full pick to the deficits. At
the top ``head_lat`` is a register of ``mc_txbuf`` and ``bulk_busy`` is a
decode of the queue registers of ``mc_pack``, so both arrive well inside the
1,200 ps that the unit run allows, but no top-level timing shows it. The pop
ports still reach the leaves through the two-record room in ``pair_ok``.
That room can be applied at the roots like the one-record room, which would
take the pops off the tree. The class ports cannot be moved off the tree in
the same cycle, so closing their unit budget needs them registered, with the
order masks one cycle deeper, and the unit and top tests run again.

8. Verification
===============

The testbench ``tb_sched`` drives the unit alone at ``CFG_A`` and holds its
own cycle model of the pick rules, written from this chapter. Every cycle the
model predicts ``byp_gnt`` and the next grant, and both are compared with the
unit. Release grants are checked against the release rules instead of being
predicted. The testbench also models the pack queues and checks their depth,
pops the latency queue first and checks the order of every channel's records,
and plays an honest peer that never lets consumption pass its limit.

A refused latency bypass request is presented again, unchanged, for up to four
cycles, as ``mc_txbuf`` may do. Independently of the predicted answer, the
testbench counts the cycles in which a latency request is eligible and
``byp_gnt`` stays low, and fails when a third such cycle follows two others.
The phases of one run are listed below.

===== ======================================================================
Phase Content and check
===== ======================================================================
1     Eight channels (0 to 3, 127, 200, 254, 255), mixed classes, bypass,
      random pops, current, stale and repeated updates, both updates for one
      channel, 12,000 cycles
2     Four backlogged bulk channels with quanta 256, 512, 1,024 and 768
      bytes, 16,000 cycles: each share within 0.02 of its quantum share,
      channel 12 wraps its counters past 4,096
3     Four backlogged latency channels, 6,000 cycles: grant counts within 2%
4     Every channel idle: release grants until no channel holds more than
      ``release_floor`` credits
5     Mixed traffic, then ``link.init`` in mid-traffic, then 4,000 cycles
6     Directed updates: a step of 2,048 is ignored, pairs (5, 9) and (14, 12)
      give 14 credits, a step of 2,047 is accepted and the next step of 2,048
      is ignored, checked by the exact number of records sent
7     Four backlogged bulk channels (30 to 33) popped at one or two records
      a cycle, so a grant is issued nearly every cycle, and a two-record
      latency bypass on channel 40 about every 27 cycles, 6,500 cycles:
      every probe is granted and at least one waits two cycles for the slot
8     Channel 60 alone, popped at two records a cycle, with current and
      stale updates, 6,300 cycles: it consumes more than 4,096 credits, is
      granted in consecutive cycles at least 1,000 times, an accepted update
      and a pending increase each meet its grant at least 100 times, and an
      accepted limit wraps past 4,095
9     Four backlogged bulk channels with quanta of 0, 10, 67 and 68 bytes
      written, 8,000 cycles: every quantum reads back as 68 and each share
      is within 0.02 of 0.25
10    Mixed traffic on the channels of phase 1 with 48 ``link.init`` pulses
      while ``link.active`` stays high, 200 to 247 cycles apart, so that the
      pulses meet grants, bypasses and pops at many offsets, then a drain:
      at least one pulse meets a grant, and no staged record is left
===== ======================================================================

The results of the runs are given below.

====== ======= ================================= ============================ ==============================
Seed   Result  Grants (latency, bulk, bypass,    Phase 7 probes granted after Phase 8 consumed, back to back,
               release)                          0, 1 and 2 refusals          update and pending with grant
====== ======= ================================= ============================ ==============================
1      pass    9,292, 56,557, 568, 259           6, 0, 219                    8,588, 5,690, 419, 404
2      pass    9,224, 56,468, 568, 250           6, 0, 219                    8,521, 5,672, 411, 401
3      pass    9,078, 56,814, 525, 259           6, 0, 216                    8,687, 5,661, 432, 415
4      pass    9,288, 56,333, 593, 252           6, 0, 218                    8,482, 5,677, 432, 426
====== ======= ================================= ============================ ==============================

These figures come from ``make unit U=sched``, and the totals include
phases 8 to 10. In phase 10, 33, 28, 36 and 35 of the 48 pulses on seeds 1
to 4 came in the cycle after a grant or bypass grant. Up to phase 9 the
totals were 8,323, 48,238, 539 and 259 on seed 1. The banked revision of section 7.2 gives the same figures
on all four seeds. It was also run against the previous revision in a
testbench that was not kept, which drove both with the same random stimulus
(honest credit updates, pops bounded by the queue contents, table accesses
and ``link.init``) and compared every output in every cycle. The outputs
matched over 600,000 cycles on three seeds, with about 176,000 grants per
200,000 cycles. The top-level tests, and with them the throughput figures of
section 3.5, were not run again on the banked revision.

The revision with the shared decoder and the enables at the tree roots
(section 7.1) gives the same figures on all four seeds. It was compared with
the banked revision in the same way, in a testbench that was not kept and
that drives random stage events, head bits, bypass requests, pops bounded by
the queue contents, credit updates with some stale and random limits, table
accesses, ``link.active`` drops and ``link.init`` pulses. It ran with the
assertions off, because the random limits break the peer rule that the
credit assertions rely on. Every output
(``byp_gnt``, ``grant_valid``, ``grant``, ``grant_onehot`` and ``tbl_rdata``)
matched in every cycle over 200,000 cycles on each of seeds 1, 2 and 3. Each
run had about 141,000 grants (53,000 to 54,000 of two records), 8,500 to
9,400 release grants and 1,240 to 1,311 bypass grants. The build A top
tests of this revision, including the throughput figures of section 3.5, are
listed in section 9.4 of the staging buffer chapter and equal the earlier
ones.

The measured DRR shares of seed 1 were 0.1003, 0.2003, 0.3991 and 0.3004
against 0.1, 0.2, 0.4 and 0.3, and the four latency channels got 1,500 grants
each. In phase 9 the four shares of seed 1 were 0.2502, 0.2499, 0.2501 and
0.2498. Three faults were put into copies of the RTL by hand, and each failed
seeds 1 and 2:

- picks not stopped while a latency bypass waits;
- a bypass allowed after a RAM grant in the previous cycle;
- a latency bypass refused while a bulk record requests.

With the first fault, the grant comparison and the unit's own bypass
assertion were also removed in one copy, and the refusal count alone failed
seed 1 at cycle 159.

Two more faults were put into copies of this revision, and each failed all
four seeds. A quantum stored as written, without the minimum, failed the
readback check of phase 9 and then the deficit bound assertion. Pops counted
at the following edge instead of in their own cycle failed the grant
comparison within the first 50 cycles.

The credit pipeline was checked with the rumur model described in the credit
model chapter before this unit was written.
