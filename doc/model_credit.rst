=====================
Credit Pipeline Model
=====================

1. Design
=========

``dv/model/mc_credit.m`` is a rumur model of the credit loop of one link
direction, cycle by cycle on each side. The transmit side is the pick of
``mc_sched`` and the counters of ``mc_txcred``. The receive side is the
combined update stage and the changed queue of ``mc_credgen``. Between them
run the data stream, which carries records and release records, and the
header wire, which carries credit updates and may lose, repeat or reorder
them.

A transmit cycle does the following in one rule:

- the pick reads the A registers and grants one or two records, a release
  record, or nothing, to any eligible channel;
- the grant reduces A at once, and the increase accepted in the previous
  cycle is added;
- up to two updates are taken from the wire in either order, each compared
  with the limit left by the one before it, and each may stay on the wire to
  be delivered again.

A receive cycle does the following in one rule:

- a header takes up to two entries of the changed queue and sends their
  current limits, and the calendar fills the slots the queue leaves free;
- up to two records arrive, up to two cells are freed and one release record
  may arrive, all combined in one update with growth in channel order, never
  beyond ``pool_free``;
- a channel whose L changed joins the changed queue, also when its entry was
  taken in the same cycle.

The two sides are separate rules that interleave freely, because the wire
between them has no fixed delay.

2. Sizes and Run
================

The model runs at the sizes below, the smallest at which two requests meet on
the pool and on one channel in the same cycle.

================== ======= ================================================
Constant           Value   Meaning
================== ======= ================================================
CHANNELS           2       channels
MODULUS            8       2^cred_bits (3-bit counters)
HALF               4       accepted steps are 1 to 3
BUF_CELLS          4       receive buffer cells
RESV               1       reservation per channel
CAP                2       borrow cap per channel
WIN_MAX            3       largest window T, one below HALF
SHARE_DIV          1       share shift of zero
FLOOR              1       credit kept by an idle channel
REL_MAX            2       largest release record
SLOTS              2       updates on the wire at once
================== ======= ================================================

With these sizes the model explores 54,467 states and fires 1,200,035 rules,
and prints "No error found" in about one minute on 8 threads (43 s and 61 s
in two runs, 63 s and 74 s of CPU time). It is run by ``make model``.

3. Properties
=============

The properties checked are listed below. A receive record or release that
finds no advertised credit left is an error in the receive rule, and so is
any counter leaving its range.

==================================== =========================================
Property                             Statement
==================================== =========================================
receive overflow                     records and release credits arriving on a
                                     channel in one cycle never exceed L - R
credit conserved per channel         (L_rx - L_tx) + A + pending + in flight
                                     = L_rx - R
window covers held and advertised    (L - R) + held cells = T
buffer never overcommitted           sum of T at most BUF_CELLS
limits only move forward             an accepted limit lies between the old
                                     one and the advertised one
changed limit is queued              a channel whose L changed since its last
                                     header is in the changed queue
available credit within half range   A + pending below HALF
queue matches pending bits           pending bit set exactly for queued
                                     channels
every credit returns and every       from every state a state is reachable in
channel can send (liveness)          which each L_tx equals L_rx and each A is
                                     at least 1
==================================== =========================================

4. Decisions
============

The following choices were made in writing the model. They also bind the RTL.

- Every limit of a channel is rotated after each receive cycle so that the
  advertised limit reads zero. All compares are modular, so this merges only
  states that behave alike, and it cut the state count by about 30.
- An update on the wire whose value lags the advertised limit by half the
  range or more is dropped. In the design this is the wire lifetime: a header
  lives about 200 cycles, and L cannot move 2,048 in that time.
- The window T of a channel (reservation plus borrow cap) must stay below
  half the counter range. The transmit limit then never lags the advertised
  one by a step that the acceptance rule would refuse.
- The second update of a pair is compared with the limit the first one
  leaves.
- Growth uses the share computed once per cycle from ``pool_free`` at the
  start of the cycle, and is granted per received cell in channel order while
  cells are left. Frees shrink T first while B is above the share. A release
  lowers T after growth and shrink, down to the reservation.
- The header reads L at the start of the cycle. A change of L in the same
  cycle queues the channel again.

5. What the Model Leaves Out
============================

The model leaves out the following, each for the reason given.

- Initialization, retrain and the loss of data flits are covered by the link
  message model. The data stream here is reliable, and its records may arrive
  in any order across and within channels, which only adds behaviours.
- The scheduler pick is any eligible channel, so no arbitration policy,
  queue credit or staged count is modelled. A bypass grant consumes credit
  like a RAM grant and is not modelled apart.
- The release idle timer is abstracted: any channel with A above the floor
  may release. At most one release record per channel is in flight.
- The guaranteed calendar slot, the repeat of queued updates and the sweep
  after a NAK are left out. The calendar only fills slots the queue leaves.
- Three channels were tried and did not finish within 10 minutes, so the
  model stays at two channels. A share shift above zero is not modelled.

6. Counterexamples
==================

Each fault below was put into a copy of the model and run. The table gives
the property that failed and the test that covers the fault in the RTL.

======================================== ============================ =====================================
Fault                                    Result                       Test
======================================== ============================ =====================================
Change of L in the cycle its entry is    "changed limit is queued"    ``mc_credgen`` unit test with a free
taken does not queue the channel again   fails after 92 states        landing on the pop cycle
Both updates of a pair compared with     "credit conserved per        ``tb_sched`` phase 6 pairs (5, 9)
the limit held before the pair           channel" fails after 57      and (14, 12), and random pairs in
                                         states                       phases 1 and 5
Stale updates kept on the wire however   "limits only move forward"   ``tb_sched`` phase 6 half-range step
far L has moved                          fails after 49,137 states    ignored at both ends
Growth not limited by ``pool_free``,     ``pool_free`` goes below     ``mc_credgen`` unit test with two
three channels and five cells            zero after 11,161 states     receives at ``pool_free`` 0, 1, 2
======================================== ============================ =====================================

Two further variants found no error, and they explain what the model cannot
show at its size. With two channels, growth without the ``pool_free`` limit
stays safe, because the share rule alone keeps each B below ``pool_free``.
With the window allowed to reach half the range (CAP 3, five cells), the
share rule still holds T at 3, so the edge is never reached (150,395 states).
The first model runs stopped on errors of the model itself (a read of an
undefined queue entry and a negative intermediate value), not of the
protocol.
