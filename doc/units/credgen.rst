====================================
mc_credgen Receive Credit Generation
====================================

1. Design
=========

``mc_credgen`` keeps the receive credit state of every channel, applies the
credit rules to the events of the receive buffer, and offers two credit updates
for every outgoing header. The rules themselves are given in the credit rules
chapter. The unit is made of four modules:

- ``mc_credgen_state`` holds the per-channel registers, the update stage, the
  pool count and the two tables.
- ``mc_credgen_queue`` holds the changed queue and its pending bits.
- ``mc_credgen_slot`` holds the repeat queue, the calendar and the choice of
  the next header pair.
- ``mc_credgen`` joins them and reads the limits of the two offered channels.

All state is in flops, about 29,000 of them. Each channel has seven 12-bit
registers (L, R, F, T, B and its two table entries), and the changed queue and
the repeat queue have 256 entries each.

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
evt             in    mc_rx_evt_t          Receives, frees and release of the cycle
avail_ge1       out   logic [255:0]        Unused credit of channel c is at least 1
avail_ge2       out   logic [255:0]        Unused credit of channel c is at least 2
peer_nak        in    logic                A good header with the NAK bit arrived
hdr_cred        out   mc_cred_upd_t [1:0]  Updates offered for the next header
hdr_cred_take   in    logic                The framer commits ``hdr_cred``
tbl_req         in    mc_tbl_req_t         TBL_RESV and TBL_CAP accesses
tbl_rdata       out   logic [15:0]         Read data of the last ``rd``
=============== ===== ==================== ==========================================

A pair is offered in every cycle. ``hdr_cred_take`` is honoured only while
``link.active`` is high and ``link.init`` is low. ``hdr_cred[k].chan`` comes
from a register, and ``hdr_cred[k].limit`` is read from that channel's L
register in the same cycle through a 256-to-1 multiplexer, so a header always
carries the limit current at its commit.

3. Pipeline and Latency
=======================

All events of a cycle, up to two receives, two frees, a release and one step of
a reservation change, are combined in one update stage. Every channel computes
its own next L, R, F, T and B in parallel from the decoded events. The only
terms shared between channels are the one-bit grants and returns and the count
returned by a release, which are ORed into the pool update, and the share,
which comes from the registered pool_free.
No channel reads another channel's counters. For the same reason the second
receive of a cycle grows only when pool_free is at least 2, whether or not the
first one grew. The credit pipeline model grants a cell to the second receive
whenever one is left, so the unit grants a subset of what the model allows, and
it never grants more than pool_free. The timing of the unit is listed below,
counted from the cycle t in which an event is on ``evt``.

=============================================================== ==========
Result                                                          Cycle
=============================================================== ==========
L, R, F, T, B, pool_free and the pending bit updated             edge of t
``avail_ge1``/``avail_ge2`` reflect every event of cycle t       t+1
Changed channel written into the changed queue                   edge of t+1
Channel offered on ``hdr_cred`` (empty queue, earliest take)     t+3
Offered pair follows the boosted rule after a trigger in t       t+1
``tbl_rdata`` holds the value read by ``rd`` in cycle t          t+1
TBL_CAP write in effect                                          t+1
First step of a TBL_RESV change                                  t+1
=============================================================== ==========

A freed cell therefore reaches a committed header after 3 cycles when the queue
is empty. With 7 channels ahead of it at x8, the slot rules of section 4 place
it in the 5th header in normal operation and in the 6th header during a boosted
sweep, which is 8 cycles after the free and within the 12-cycle credit bound.

A channel whose consumer is stalled gains window only as its cells arrive, and
each arrival that grows B raises L by one. Its unused credit therefore stays at
its reservation, and the transmitter can send only that many cells per credit
round trip. With a reservation of 4 and a round trip of about 220 cycles (96
cycles of lane delay each way, as in the top-level testbench), a stalled
channel alone takes about 28,000 cycles to hold 500 cells. It stops growing
when B reaches half of the pool that was free when it started (one cell more
when two cells arrive in the last growing cycle), or its cap.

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
starts on ``peer_nak``, ``link.init`` or ``link.resume`` and lasts for 256
calendar slots. A further trigger restarts the count. The calendar pointer
advances by one for each calendar slot taken, and two calendar slots in one
header carry consecutive channels.

A queue entry taken into a header is appended to the repeat queue, unless a
repeat of that channel is already waiting. The repeat queue is a 256-entry FIFO
of channel numbers in flops with a 10-bit stamp of active cycles and one
pending bit per channel, so it cannot overflow. A repeat becomes due 96 active cycles after its
stamp. Initialization empties it and refills the changed queue with channels 0
to 255 in order. The pair offered in the cycle after ``link.init`` comes from
the calendar.

5. Changed Queue
================

The changed queue is a 256-entry FIFO of channel numbers in flops with one
pending bit per channel. The update stage sets the pending bit of every channel
whose L changes and marks it for appending when it was not pending or when its
entry is being taken in the same cycle. In the next cycle the append stage
writes the marked channels of the registered events, in event order and once
each, at up to five write positions. A take pops up to two entries from the
head. The four head entries are read before the take arrives, and the take only
selects among them.

6. Tables and Reset
===================

TBL_RESV and TBL_CAP are per-channel 12-bit registers. The table below gives
their behaviour.

=========== ======== ===============================================================
Table       Reset    Write
=========== ======== ===============================================================
TBL_RESV    4        Ignored while ``link.active`` is high. Otherwise the
                     reservation moves to min(wdata, 2047) by one cell per cycle
                     as the credit rules state, and a new write replaces a
                     change in progress.
TBL_CAP     512      wdata[11:0] is taken at the clock edge.
=========== ======== ===============================================================

A read of any other table returns zero. A read in the same cycle as a write
returns the value before the write.

After reset every channel has T = L = 4, R = F = B = 0, pool_free is 1,024,
every channel is pending in channel order, and the repeat queue is empty. This
is also the state that the first initialization produces.

7. Assertions
=============

The modules carry the concurrent assertions listed below.

=========================================== =================================================
Assertion                                   Condition
=========================================== =================================================
a_windows_fit_buffer                        Sum of T over all channels is at most 2,048
a_pool_matches_windows                      pool_free equals 2,048 less the sum of T
a_limit_within_window                       L - F is at most T, per channel
a_borrow_within_window                      B is at most T, per channel
a_window_below_half                         T is at most 2,047, per channel
a_unsent_limit_pending                      A channel whose L differs from the last limit
                                            taken into a header is pending
a_pop_from_head, a_second_pop_in_order      Queue takes are the head entries in order
a_no_overflow, a_no_underflow               The changed queue stays within 0 to 256 entries
a_repeat_no_overflow, a_repeat_no_underflow The repeat queue stays within 0 to 256 entries
a_calendar_gap                              A header after 7 without a calendar slot has one
=========================================== =================================================

8. Verification
===============

The unit testbench ``tb_credgen`` holds its own model of the credit rules, written
from the credit rules chapter, and drives the unit through a model framer. Every
cycle it checks ``avail_ge1`` and ``avail_ge2`` of all channels and the limit of
both offered updates against the model, and the model checks the global and
per-channel invariants. For every committed header it checks that each channel's
limits never move back, that a changed limit reaches a header within 12 cycles
where the bound applies, that every new limit is sent again within 200 active
cycles, that no channel goes more than 2,048 headers without being sent, and
that a boosted sweep covers every channel within 512 headers.

The test runs the phases below, on seeds 1, 2 and 3.

============================= ==============================================================
Phase                         Content
============================= ==============================================================
Tables                        Reset values, TBL_CAP write, TBL_RESV raise, cut and a raise
                              replaced in progress, a TBL_RESV write while active
Bring-up                      Initialization and the full queue of 256 channels
Credit bound                  Eight channels changed from a quiet link, in pairs of frees,
                              five events in one cycle, and after a peer NAK
Re-queue                      A free on a channel in the cycle its offered entry is taken,
                              in either slot, 32 times
Low load                      Random events on 8 channels with the 12-cycle bound checked
Stalled channel               Channel 250 receives two cells a cycle without frees until its
                              credit runs out. B must end where the share rule or the cap
                              stops it, computed from the pool free at the start, with L
                              raised by the same count. Release records must then return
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

In the stalled-channel phase the pool free at the start was 653, 765 and 690
cells on seeds 1, 2 and 3, because earlier phases leave cells borrowed, and
channel 250 ended with 327, 383 and 346 borrowed cells.

The results of ``make unit U=credgen`` are listed below. The worst figures are
those of the checked updates. The calendar gap is the longest run of headers
without a channel, over the whole test.

===== ======= ======= ======= ============ ============ ============ ======
Seed  Cycles  Headers Bounded Worst credit Worst repeat Calendar gap Result
===== ======= ======= ======= ============ ============ ============ ======
1     66,218  57,506  1,787   5 cycles     97 cycles    2,047        Pass
2     66,450  57,792  1,864   5 cycles     97 cycles    2,047        Pass
3     66,373  57,761  1,893   5 cycles     97 cycles    2,047        Pass
===== ======= ======= ======= ============ ============ ============ ======

To confirm that the checks can fail, five one-line faults were put into copies
of the RTL and run on seed 1. Each one stopped the test, as listed below.

=================================================== ==============================
Fault                                               Stopped by
=================================================== ==============================
No re-queue of a channel taken as it changes        Testbench, 12-cycle bound
Second receive grows at pool_free 1                 a_windows_fit_buffer
Free returns a cell when B equals the share         a_borrow_within_window
No repeats                                          Testbench, 200-cycle repeat
Calendar minimum of one slot in ten headers         Testbench, 2,048-header gap
=================================================== ==============================

9. Limitations
==============

The unit has not been synthesized, so its timing at 333 MHz is estimated only.
The longest path expected is the pool loop: the share shift, a 12-bit compare
per channel, a 256-input OR and the pool add. The testbench checks the
credit bound only under the conditions above, and it does not identify which
slot source carried an update, so the slot priorities are checked through their
bounds rather than directly.
