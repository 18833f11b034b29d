====================================
mc_credgen Receive Credit Generation
====================================

1. Design
=========

``mc_credgen`` keeps the receive credit state of every channel, applies the
credit rules to the events of the receive buffer, and offers two credit updates
for every outgoing header. The rules themselves are given in the credit rules
chapter. The unit is made of seven modules:

- ``mc_credgen_state`` holds the event register, the slot owners, the
  read-ahead stage, the update stage, the pool count and the reservation
  change.
- ``mc_credgen_bank`` holds the registers and table entries of 32 channels
  with their write selects. The state module has eight of them.
- ``mc_credgen_read`` reads one entry of a table by index through two levels
  of one-hot AND-OR gates, 16 groups of 16 entries. Each half of the index is
  decoded by compare. The read-ahead stage, the table read, the limit read of
  the offered pair and the head reads of both queues use it.
- ``mc_credgen_rule`` applies the credit rules to the events of one channel.
  The update stage has six of them.
- ``mc_credgen_queue`` holds the changed queue and its pending bits, and in
  build B the order of its head entries.
- ``mc_credgen_slot`` holds the repeat queue, the calendar and the choice of
  the next header pair.
- ``mc_credgen`` joins them and reads the limits of the two offered channels.

Each channel has five 12-bit registers that the events change, listed below,
and its two table entries. R and F are not kept, because the rules, the
initialization and the credit check of the receive buffer need only their
differences.

======== ================================================================
Register Content
======== ================================================================
L        Advertised limit
U        Unused credit, L - R
D        Room, T less the occupied cells R - F, so L - F = U + T - D
T        Window
B        Borrowed cells
======== ================================================================

The registers are flops. Each slot reads all five registers of its channel a
cycle ahead. Growth and return leave five outcomes for a channel, a net change
of T from -2 to +2. The rule works out the release fall, the reservation step
and the move of the registers for each outcome from the read-ahead register
alone, while the share compare settles, and the compare then selects one
outcome. Each register takes one adder after that selection. A channel only
selects the values of the slot that owns it, through one-hot decodes of the
slot channels, so it holds no adder or compare of its own.
U, D, T and B never exceed 2,047, so their registers hold 11 bits. All
state is in flops, about 29,000 of them, including the changed queue and the
repeat queue of 256 entries each.

2. Ports
========

The ports are listed below. All are synchronous to ``clk``.

=============== ===== ==================== ==========================================
Port            Dir   Type                 Description
=============== ===== ==================== ==========================================
clk             in    logic                Core clock
rst_n           in    logic                Active-low asynchronous reset
link            in    mc_link_ctl_t        ``active``, ``init`` and ``resume`` used
ctrl            in    mc_ctrl_t            ``share_shift`` used
evt             in    mc_rx_evt_t          Receives, discards, frees and release of
                                           the cycle
unused          out   logic [255:0][10:0]  U of each channel, from its register
peer_nak        in    logic                A good header with the NAK bit arrived
hdr_cred        out   mc_cred_upd_t [1:0]  Updates offered for the next header
hdr_cred_take   in    logic                The framer commits ``hdr_cred``
tbl_req         in    mc_tbl_req_t         TBL_RESV and TBL_CAP accesses
tbl_rdata       out   logic [15:0]         Read data of the last ``rd``
=============== ===== ==================== ==========================================

A pair is offered in every cycle. ``hdr_cred_take`` is honoured only while
``link.active`` is high and the unit is not applying an initialization.
``hdr_cred[k].chan`` comes from a register, and ``hdr_cred[k].limit`` is read
from that channel's L register in the same cycle through a 256-to-1
multiplexer, so a header carries the limit as of the last update stage. In the
cycle after ``link.init`` the limits are being initialized, so both updates
carry limit 0, which the peer's freshly zeroed counters ignore as a repeat, and
a take in that cycle is ignored.

3. Pipeline and Latency
=======================

The events on ``evt`` are registered, and in the next cycle the update stage
applies all of them, together with one step of a reservation change, a
registered TBL_CAP write and a registered initialization. The update stage has
six slots, one per event in the order two receives, two frees, the release and
the reservation step. The first slot that names a channel owns it, applies
every event of that channel through its ``mc_credgen_rule`` in the order of
the credit rules, and the channel takes the results at the clock edge.

A receive slot carries either a record kept as a cell or, with its
``recv_disc`` bit set, a discarded record. The owner of a channel passes its
kept receives and the count of its discards (0 to 2) to the rule separately.
A discard raises L and the rise reported to the changed queue by one and
leaves U, D, T, B and pool_free unchanged, so it never grows or returns a
cell. Its count is added to the frees in the rule before the outcome
selection, so the path from the share compare to the registers is unchanged.

The registers of a slot's channel are read in the event cycle, by the channel
numbers on ``evt`` and by the channel of the reservation change of the next
cycle, and held in a read-ahead register. The two receive slots also read
TBL_CAP there. When the update stage owns the same channel in that cycle, the
read takes the update stage's results instead, and an initialization being
applied sets L and U to D. The read-ahead register therefore always equals
what the channel holds when the update stage uses it, and the 256-to-1 reads
are off the path from the rules to the registers. The reservation step takes
TBL_RESV from a register that follows the entry of the channel being changed.

The growth of the two receives is granted in slot order against
the registered pool_free, and pool_free is updated once by the sum of all
grants and returns. The second receive slot grows only when pool_free is at
least 2 if the first slot holds a kept receive, whether or not that one grew,
because the rule slots do not see each other's results. A discard in the
first slot leaves the second the whole of pool_free, and the pool term of the
reservation step counts kept receives only.

``unused`` is driven straight from the U registers, with no logic between
them and the port. The receive buffer takes off the receives and releases
that U does not show yet (chapter Receive buffer, section 4.2), so this unit
needs no early update of its own and no lookup lies between ``evt`` and
``unused``.

The timing of the unit is listed below, counted from the cycle t in which an
event is on ``evt``.

=============================================================== ==========
Result                                                          Cycle
=============================================================== ==========
L, U, D, T, B, pool_free and the pending bit updated             edge of t+1
``unused`` reflects every event of cycle t                       t+2
New limit visible on ``hdr_cred``                                t+2
Changed channel written into the changed queue                   edge of t+2
Channel offered on ``hdr_cred`` (empty queue, earliest take)     t+4
Pair follows the boosted rule after ``peer_nak`` or ``resume``  t+1
Initialization of ``link.init`` in t applied                     edge of t+1
``tbl_rdata`` holds the value read by ``rd`` in cycle t          t+1
TBL_CAP write of cycle t applies to events of cycle              t+1
First step of a TBL_RESV change of cycle t applied               edge of t+2
=============================================================== ==========

A read of TBL_CAP or TBL_RESV returns every write and reservation step of the
cycles before it, because the read takes a write or step still in the update
stage ahead of the register. A freed cell therefore reaches a committed header
after 4 cycles when the queue is empty. With 7 channels ahead of it at x8, the
slot rules of section 4 place it in the 5th header in normal operation and in
the 6th header during a boosted sweep, which is 9 cycles after the free and
within the 12-cycle credit bound.

A channel whose consumer is stalled gains window only as its cells arrive, and
each arrival that grows B raises L by one. Its unused credit therefore stays at
its reservation, and the transmitter can send only that many cells per credit
round trip. With a reservation of 4 and a round trip of about 220 cycles (96
cycles of lane delay each way, as in the top-level testbench), a stalled
channel alone takes about 28,000 cycles to hold 500 cells. It stops growing
when B reaches half of the pool that was free when it started (one cell more
when two cells arrive in the last growing cycle), or its cap. In build B the
occupancy hold (Credit Rules chapter, section 3.5) stops it at 16 borrowed
cells. The hold reads the occupied cells as T - D, so it needs no register of
its own, and its compares run from the read-ahead registers in parallel with
the share compare.

4. Slot Allocation
==================

Each header has two slots. The pair for the next cycle is chosen every cycle
from the state left after the current cycle's take, so an offered pair that is
not taken is chosen again with newer entries. The sources are the changed
queue, the repeat queue and the calendar, in the order of the table below.

====== =============================================================
Slot   Source, first that applies
====== =============================================================
0      Due repeat, changed queue, any repeat, calendar
1      Calendar when due, due repeat, changed queue, any repeat,
       calendar
====== =============================================================

The calendar is due when the last 7 committed headers carried no calendar slot,
or during a boosted sweep when the last header carried none. A boosted sweep
starts on ``peer_nak``, ``link.resume`` or the cycle in which an
initialization is applied, and lasts for 256
calendar slots. A further trigger restarts the count. The calendar pointer
advances by one for each calendar slot taken, and two calendar slots in one
header carry consecutive channels.

A queue entry taken into a header is appended to the repeat queue, unless a
repeat of that channel is already waiting. The repeat queue is a 256-entry FIFO
of channel numbers in flops with a 10-bit stamp of active cycles and one
pending bit per channel, so it cannot overflow. A repeat becomes due 96 active cycles after its
stamp. The two entries appended by one take are placed at consecutive positions,
so the even and the odd entries each take at most one of them. Initialization
empties it and refills the changed queue with channels 0 to 255 in order, in the same cycle as the limits are initialized. The pair
offered two cycles after ``link.init`` comes from the calendar.

4.1 Build B
-----------

In build B the sideband framer takes one pair per frame of 64 ns, about 21.3
cycles, so the unit sends 0.094 updates per cycle instead of two. Because the
limits are cumulative, one update covers every cell freed on its channel since
the last one, and the number of updates does not have to follow the cell rate.
What matters is the interval between two updates of the same channel. A
channel that receives r cells per cycle keeps sending when its window T is at
least r times the sum of the wire and PHY round trip, that interval, and the
path from the take to ``mc_txcred`` (the wait for the frame, the frame and the
clock crossings). The pipelines of both tops add a few tens of cycles more.

The figures for the payload target (256-byte packets on 32 bulk channels) are
listed below.

=================================================== =====================
Quantity                                            Value
=================================================== =====================
Records per cycle at 92% of payload                 1.50
Rate r of one of 32 bulk channels                   0.047 cells per cycle
Wire and PHY round trip                             192 cycles
Interval, every slot to the 32 channels             16 frames, 341 cycles
Interval, calendar in one slot of 16                17 frames, 364 cycles
Interval, calendar in one slot of 4 (boosted)       21 frames, 455 cycles
Take to ``mc_txcred``, worst case                   70 cycles
Window needed, calendar in one slot of 16           29 cells
Window needed, calendar in one slot of 4            34 cells
Window of each of 32 busy channels (share rule)     35 cells
=================================================== =====================

The last row follows from the share rule with ``share_shift`` at 0. Each busy
channel borrows while B is below pool_free, and pool_free is 1,024 less the
sum of B, so 32 equal channels stop at B = 31.

The build A rules do not fit this rate. A refill of all 256 channels at
initialization holds a changed channel behind the entries of idle channels for
up to 128 frames. A repeat becomes due 96 cycles after its take, which is
before the next take, so due repeats would fill every other slot. Build B
therefore differs from build A in three rules:

- Initialization leaves the changed queue empty and every pending bit clear.
  The boosted calendar sweep that the initialization starts sends the
  initialized limit of every channel, starting at channel 0.
- A repeat is never due, so it only fills slots that the changed queue leaves
  empty.
- A channel that changes before the sweep reaches it is queued like any other
  changed channel.

The slot order of build B is listed below. The calendar is due as in build A.

====== =============================================================
Slot   Source in build B, first that applies
====== =============================================================
0      Changed queue, any repeat, calendar
1      Calendar when due, changed queue, any repeat, calendar
====== =============================================================

Slot 0 serves the changed queue whenever it holds an entry, so a changed
channel leaves after at most as many takes as there are entries ahead of it.
The head order of section 5 may move an entry to the tail once, while more
than 8 channels are pending, so a change leaves within 514 takes in any case.
With 8 or fewer channels pending the queue keeps its arrival order, and the
bounds of the Build B chapter (section 6) hold as before. An update lost with
a bad frame is repaired by the next change of its channel, by a repeat in a
spare slot, or by the calendar within 2,048 takes.

The payload test ``top_b.throughput`` (``make JOBS=2 top_b``, then
``build/top_b/Vtb +TEST=throughput +seed=1``) measures 94.1% with these rules
and meets the 92% target. An earlier design measured 13.8% with the build A
rules.

5. Changed Queue
================

The changed queue is a 256-entry FIFO of channel numbers in flops with one
pending bit per channel. The update stage reports, for each of its six slots,
the owned channel and whether its L changes. It sets the pending bit of every
such channel and marks it for appending when it was not pending or when its
entry is being taken in the same cycle, so a change that lands on the pop cycle
queues the channel again. In the next cycle the append stage writes the marked
channels in slot order at up to six consecutive positions. No merging is
needed there, because a channel owns at most one slot. The entries are
arranged in eight columns by position modulo 8, and each column takes at most
one of the appends of a cycle, so every entry has a single write port. A take pops up to two entries from the
head. The four head entries are read before the take arrives, and the take only
selects among them.

In build B the queue also keeps, for every channel, the rise of L since its
last take from the queue (gain), saturating at 15, and a moved bit. The rule
of each update slot reports the rise of L, and a take from the queue clears
both values of its channels. In a cycle without a take from the queue, the head entry is
moved to the tail when the queue holds more than 8 entries, its gain is below
8 and its moved bit is clear. The head pointer then advances by one, the
channel is written back through the append stage as a seventh source in the
next cycle, and its moved bit is set. The offered pair is chosen from the new
head. The gain and moved bits are read at the head through one 256-to-1 read
of 2 bits. Build A has neither.

6. Tables and Reset
===================

TBL_RESV and TBL_CAP are per-channel 12-bit registers. The table below gives
their behaviour.

=========== ======== ===============================================================
Table       Reset    Write
=========== ======== ===============================================================
TBL_RESV    4        Ignored while ``link.active`` is high. Otherwise the
                     reservation moves to min(wdata, 2047) by one cell per cycle
                     as the credit rules state, and a write for any channel
                     ends a change in progress.
TBL_CAP     512      wdata[11:0] applies to the events of the next cycle.
=========== ======== ===============================================================

A read of any other table returns zero. A read in the same cycle as a write
returns the value before the write, and a read in the next cycle returns the
written value.

After reset every channel has T = L = U = D = 4, B = 0, pool_free is 1,024,
every channel is pending in channel order, and the repeat queue is empty. In
build B the changed queue is empty instead and no channel is pending. This is
also the state that the first initialization produces.

7. Assertions
=============

The modules carry the concurrent assertions listed below.

=========================================== =================================================
Assertion                                   Condition
=========================================== =================================================
a_windows_fit_buffer                        Sum of T over all channels is at most 2,048
a_pool_matches_windows                      pool_free equals 2,048 less the sum of T
a_limit_within_window                       U is at most D (L - F is at most T), per channel
a_room_within_window                        D is at most T (occupied cells are not negative)
a_borrow_within_window                      B is at most T, per channel
a_window_below_half                         T is at most 2,047, per channel
a_unused_not_negative                       L - R, with R counted from the receive,
                                            discard and release events, is never
                                            below zero
a_one_owner_per_channel                     No two update slots own the same channel
a_adj_one_owner                             One slot at most applies the reservation step
a_ahead_matches                             The read-ahead register of an owning slot
                                            equals the registers of its channel
a_adj_resv_tracks                           The reservation register of the change equals
                                            TBL_RESV of its channel
a_unsent_limit_pending                      A channel whose L differs from the last limit
                                            taken into a header is pending (in build B,
                                            once sent since the initialization)
a_sweep_reaches_all                         When a boosted sweep ends, every channel has
                                            been sent since the initialization
a_pop_from_head, a_second_pop_in_order      Queue takes are the head entries in order
a_no_overflow, a_no_underflow               The changed queue stays within 0 to 256 entries
a_rotate_alone                              A head entry is moved only in a cycle without a
                                            take from the queue or an initialization
a_repeat_no_overflow, a_repeat_no_underflow The repeat queue stays within 0 to 256 entries
a_calendar_gap                              A header after 7 without a calendar slot has one
=========================================== =================================================

8. Verification
===============

The unit testbench ``tb_credgen`` holds its own model of the credit rules, written
from the credit rules chapter, and drives the unit through a model framer. Every
cycle it checks ``unused`` and the L register of all channels and the limit of
both offered updates against the model, with the timing of section 3, and the
model checks the global and per-channel invariants. Each receive slot of the
random stream carries a discard with a probability of 10% and otherwise a
receive at the rate of the phase. A discard is given only on a channel with
unused credit, as the check of the receive buffer requires. For every committed header it checks that each channel's
limits never move back, that a changed limit reaches a header within 12 cycles
where the bound applies, that every new limit is sent again within 200 active
cycles, that no channel goes more than 2,048 headers without being sent, and
that a boosted sweep covers every channel within 512 headers.

A second instance, built with the build B configuration, receives the same
tables and link controls, and its framer takes one pair in cycles 0, 21 and 42
of every 64. It receives the events of the first instance that it has credit
and cells for, and a release record cut to its unused credit. A second model,
the first one with the occupancy hold, checks its unused credit, table reads and
offered limits with the same timing. The two models may part only in a cycle in
which the hold refuses a receive, and wherever they agree on a channel the two
instances must show the same unused credit. For each of its takes the testbench checks that limits never move
back, that a change reaches a take within 514 takes, that a boosted sweep
covers every channel within 512 takes and that no channel goes more than 2,048
takes without being sent. At the end every final limit must have been sent,
the head order of section 5 must have moved at least one entry, and the hold
must have refused at least one receive.

The test runs the phases below, on seeds 1, 2 and 3. The discard phase also
runs alone after the bring-up as ``unit.credgen.discard`` (``+TEST=discard``,
seed 1), and passes in 3,141 cycles.

============================= ==============================================================
Phase                         Content
============================= ==============================================================
Tables                        Reset values, TBL_CAP write, TBL_RESV raise, cut and a raise
                              replaced in progress, a TBL_RESV write while active
Bring-up                      Initialization and the full queue of 256 channels
Credit bound                  Eight channels changed from a quiet link, in pairs of frees,
                              five events in one cycle, and after a peer NAK
Re-queue                      A free on a channel whose offered entry is taken, 32 times in
                              either slot. In 16 of them the free comes one cycle before the
                              take, so that its update lands on the pop cycle
Back-to-back                  Two receives, two frees and a release per cycle on one channel,
                              then on two channels, for 1,500 cycles each
Discards                      Two discards, two frees and a release in every cycle for 20
                              cycles, all on one channel and then each on a channel of its
                              own, with the 12-cycle bound checked. Then a discard in the
                              first slot and a growing receive in the second at pool_free 1,
                              where the receive must grow. Release records then return every
                              borrowed cell of the phase
Low load                      Random events on 8 channels with the 12-cycle bound checked
Stalled channel               Channel 250 receives two cells a cycle without frees until its
                              credit runs out. B must end where the share rule or the cap
                              stops it, computed from the pool free at the start, with L
                              raised by the same count. In build B, B must end at 16 and
                              L 16 above its start. Release records must then return
                              every borrowed cell
Pool                          pool_free of 2, 0 and 1 with two growing receives in one cycle,
                              then an exhausted pool under traffic on 192 channels
Busy queue                    16 channels keep the queue full for 6,000 cycles while single
                              frees land on 32 quiet channels every 40 cycles
Random                        Two receives, two frees and a release per cycle on 32, 256 and
                              64 channels, framer take rates of 100, 60 and 25 percent,
                              peer NAKs and TBL_CAP writes
Share                         ``share_shift`` of 2, 1 and 0 under borrowing traffic
Surviving side                Initialization with held cells and frees in the init cycle
Retrain                       ``link.resume`` after idle and busy links
Window limit                  A pool emptied by cutting every reservation, then a channel
                              reservation of 2,047 that must not grow
============================= ==============================================================

The 12-cycle check applies to a change made while at most 8 channels wait and
the framer takes every cycle, which holds in the bound, re-queue and low-load
phases. The repeat check applies while the framer takes every cycle. It is held
after an initialization until every channel has been sent once, because the
calendar may carry a channel long before its entry in the refilled queue leaves,
and the rules repeat only the queue entry.

In the stalled-channel phase the pool free at the start was 762, 704 and 735
cells on seeds 1, 2 and 3, because earlier phases leave cells borrowed, and
channel 250 ended with 382, 352 and 368 borrowed cells. In build B it ended
with 16 borrowed cells on every seed.

The results of ``make unit U=credgen`` are listed below. The worst figures are
those of the checked updates. The calendar gap is the longest run of headers
without a channel, over the whole test.

===== ======= ======= ======= ============ ============ ============ ======
Seed  Cycles  Headers Bounded Worst credit Worst repeat Calendar gap Result
===== ======= ======= ======= ============ ============ ============ ======
1     75,039  66,393  1,897   6 cycles     97 cycles    2,047        Pass
2     74,823  66,051  1,941   6 cycles     97 cycles    2,047        Pass
3     74,950  66,200  1,855   6 cycles     97 cycles    2,047        Pass
===== ======= ======= ======= ============ ============ ============ ======

The build B instance of the same runs gave the figures below, in takes. The
wait is the longest from a change to its first take, over the whole test,
Moved counts the head entries moved to the tail and Held the receives that
the occupancy hold refused.

===== ======= ========= ============ ============ ====== ====== ======
Seed  Takes   Credits   Worst wait   Calendar gap Moved  Held   Result
===== ======= ========= ============ ============ ====== ====== ======
1     3,331   3,644     251          679          848    69     Pass
2     3,322   3,637     229          708          768    62     Pass
3     3,329   3,641     236          704          728    90     Pass
===== ======= ========= ============ ============ ====== ====== ======

To confirm that the checks can fail, five one-line faults were put into copies
of the RTL and run on seed 1, and the RTL that ignores ``recv_disc`` was run
on seed 1 and on the discard test. Each one stopped the test, as listed
below.

=================================================== ==============================
Fault                                               Stopped by
=================================================== ==============================
No re-queue of a channel whose change lands on the  Testbench, 12-cycle bound in
pop cycle                                           the re-queue phase
Bitmaps not lowered in the event cycle              Testbench, avail check
Every event slot owns its channel (no merging)      a_one_owner_per_channel
Second receive grows at pool_free 1                 a_windows_fit_buffer
No occupancy hold in build B                        Testbench, build B unused
                                                    credit in the back-to-back
                                                    phase, and with that check
                                                    off, the build B limit of
                                                    the stalled channel
A discard applied as a receive alone                Testbench, build B limit in
                                                    the discard phase, and in
                                                    the random traffic before
                                                    it on seed 1
=================================================== ==============================

The read-ahead stage and the slot arithmetic of sections 1 and 3 were also run
in lockstep against the previous design, in which each channel added its own steps
and the update stage read its registers in the same cycle. Both received the
same random events, table accesses, takes, NAKs and link controls, in build A
and build B, and every output and the channel registers were compared every
cycle. Three seeds of 100,000 cycles each, with about 1.3 receives and 1.3
frees a cycle, up to 13 initializations and about 2,000 TBL_CAP writes per
seed, showed no difference.

The mutants of the mutant table on the unit's lines (M25, M26 and M27, all in
``mc_credgen_slot``) were run with ``dv/mutants/run.sh``'s procedure and are
killed by ``unit.credgen``. With the build B rules in place, M26 (the due
repeat of slot 0) was run again and is killed on seed 1 by
``a_repeat_pop_in_order``. M25 and M27 were not run again.

9. Synthesis
============

The unit is synthesized with per-module ABC, as below.

::

   make synth SYN_TOP=mc_credgen SYN_UNIT=credgen SYN_CORES=1 \
        SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0

Three choices set the cell count. A channel holds only flops and a one-hot
select of the six slot results, with no adder or compare. Every table read is
a two-level one-hot AND-OR, which maps to about half the cells of a
multiplexer tree. The changed queue and the repeat queue place consecutive
appends in different columns, so each entry has a single write port. The
channel write selects are decoded by compare through ``mc_onehot``, because a
shift of a constant one maps to a barrel shifter.

The longest register path of the update stage runs from the ``share_shift``
register through the share shift, the borrow compare and the outcome select of
a rule, one adder and the avail compare to the one-hot select of a channel.
The rule arithmetic of the five outcomes runs from the read-ahead register in
parallel with the share compare. The 256-to-1 reads run in the cycle before,
from the ``evt`` port and the table write register to the read-ahead register,
next to the update stage rather than in series with it.

The results of the run above are listed below. Timing is taken at the slow
corner before placement, with the port budgets of the synthesis constraints.

================================ ==========================================
Result                           Value
================================ ==========================================
Cells                            347,342
Flops                            28,837
Worst register-to-register slack +625.0 ps, 40 cells, ``share_shift``
                                 register to an ``avail_ge1`` register
Worst slack                      +497.2 ps, 26 cells, ``evt`` port through
                                 the early avail to an ``avail_ge2`` register
Failing endpoints                0
================================ ==========================================

The head order of build B was added after this run and has not been
synthesized since. It adds about 1,300 flops and a 2-bit read of 256 entries
to build B only, and its head read runs from the read pointer through the
entry read and the flag read to the offered pair register.

The discard input of the rule was also added after this run and has not been
synthesized. Its count is added to the frees of the rule from the event
register, ahead of the outcome selection, and feeds only the L adder and the
rise, so it adds no level after the share compare.

The banks take 156,000 cells and the six read-ahead reads 83,000, because
each channel has six write sources of 56 bits and each update slot reads 56
bits of any of the 256 channels.

10. Limitations
===============

TBL_RESV and TBL_CAP stay in flops. The read-ahead stage reads TBL_CAP at both
receive channels and the table read reads it at a third, so a 1R1W register
file would need a copy per read port, and a 256 by 12 file is below the size
that maps to a register file macro.

The testbench checks the credit bound only under the conditions above, and it
does not identify which slot source carried an update, so the slot priorities
are checked through their bounds rather than directly. The build B instance
checks that its rules are safe and bounded, not that they leave the slots to
the changed queue, which only ``top_b.throughput`` shows. Nor does it check
which entries the head order moves, only that some are moved and that every
change still leaves within its bound. The credit model
chapter follows the exact receive check, the registered event stage, the
discarded records and initialization at two channels and three cells, and the changed queue, the
repeats and the calendar of build A at two channels without their timing.
