=====================
Credit Pipeline Model
=====================

1. Design
=========

``dv/model/mc_credit.m`` is a rumur model of the credit loop of one link
direction, cycle by cycle on each side. The transmit side is the pick of
``mc_sched`` and the counters of ``mc_txcred``. The receive side is
``mc_credgen`` with its registered event stage, its update stage, the avail
bitmaps read by ``mc_rxbuf``, the changed queue with its append stage and the
register of the offered pair, as the chapter on ``mc_credgen`` (sections 3 to
5) describes them. Between the two sides run the data stream, which carries
records and release records, and the header wire, which carries credit
updates and may lose or reorder them.

A transmit cycle does the following in one rule:

- the pick reads the A registers and grants one or two records, a release
  record, or nothing, to any eligible channel;
- the grant reduces A at once, and the increase accepted in the previous
  cycle is added;
- up to two updates are taken from the wire in either order, each compared
  with the limit left by the one before it.

A receive cycle does the following in one rule, with every result written at
the clock edge:

- if the framer takes the offered pair, each slot reads the L register of its
  channel before this cycle's write, and the source of the slot (changed queue
  or calendar) gives up its entry;
- the update stage applies the events registered in the previous cycle. The
  n-th receive grows only while the registered pool_free is at least n, frees
  shrink T while B is above the share, and a release lowers T down to the
  reservation;
- new records arrive and are checked against the avail bitmaps, and the
  bitmaps of every channel with a new receive or release are written from U
  less all staged and new decrements. A channel that had events in the update
  stage and no new ones gets its bitmaps from the updated U;
- the append stage writes the channels marked in the previous cycle into the
  changed queue, after the next pair has been chosen from the queue as left by
  the take;
- a channel whose L changed is marked for appending when it was not pending at
  the start of the cycle, or when its entry was taken in this cycle;
- the new events (up to two receives in slot order, up to two frees and one
  release) are registered.

The two sides are separate rules that interleave freely, because the wire
between them has no fixed delay. A record that reaches ``mc_rxbuf`` in the
receive cycle after its grant therefore meets the tightest timing that the
header path allows.

2. Sizes and Run
================

The model runs at the sizes below, the smallest at which two receives meet on
the pool in one cycle and two updates meet on the wire.

================== ======= ================================================
Constant           Value   Meaning
================== ======= ================================================
CHANNELS           2       channels
MODULUS            8       2^cred_bits (3-bit counters)
HALF               4       accepted steps are 1 to 3
BUF_CELLS          3       receive buffer cells
RESV               1       reservation per channel
CAP                1       borrow cap per channel
WIN_MAX            2       largest window T
SHARE_DIV          1       share shift of zero
FLOOR              1       credit kept by an idle channel
REL_MAX            1       largest release record
SLOTS              2       updates on the wire at once
FREE_MAX           2       frees per cycle
REPEATS            false   repeat queue and due calendar slots left out
================== ======= ================================================

The result of ``make model`` is given below.

=============== ========== ============= ========== ================
Model           States     Rules fired   Run time   Result
=============== ========== ============= ========== ================
mc_credit       97,873     949,099       106 s      No error found
=============== ========== ============= ========== ================

Most of the run time is spent in the liveness pass, which rumur runs on one
thread after the search. On a machine shared with other jobs the same model
took 170 s, and 284 s while eight other rumur runs shared it.

3. Properties
=============

The properties checked are listed below. A record that finds too little
credit in the bitmaps, or too little unused credit, is an error in the
receive rule, and so is any counter leaving its range.

==================================== =========================================
Property                             Statement
==================================== =========================================
legal record refused                 every record the transmitter granted
                                     finds its credit in the avail bitmaps
receive overflow                     records and release credits arriving on a
                                     channel in one cycle never exceed the
                                     unused credit after the update stage
credit conserved per channel         (L_rx - L_tx) + A + pending + in flight
                                     + staged events = U
window covers held and advertised    U + held cells = T
buffer never overcommitted           sum of T at most BUF_CELLS
limits only move forward             an accepted limit lies between the old
                                     one and the advertised one
avail bitmap within unused credit    bitmap level + staged decrements <= U
unsent limit is pending              a channel whose L changed since it last
                                     went into a header is pending
pending bits match the queue         pending exactly for channels in the
                                     changed queue or its append stage
no channel queued twice              across the queue and the append stage
available credit within half range   A + pending below HALF
every credit returns and every       from every state a state is reachable in
channel can send (liveness)          which each L_tx equals L_rx and each A is
                                     at least 1
==================================== =========================================

4. Decisions
============

The following choices were made in writing the model, where the chapter on
``mc_credgen`` leaves them open. They also bind the RTL.

- The mark for appending uses the pending bit as it was at the start of the
  cycle. Read after the take has cleared it, the bit would re-queue every
  popped channel by itself, which hides the rule.
- The next pair is chosen from the changed queue after the take and before
  the append stage writes, which gives the offer at t+4 of the timing table.
- The early bitmap subtracts the whole count of a release, not only the
  cells that it returns to the pool.
- When a channel has a new receive and events in the update stage in the same
  cycle, the early bitmap is written and the update-stage value is dropped.
- A cell can be freed at the earliest in the second cycle after its receive
  event, as in the ``mc_rxbuf`` pipeline, so frees never take a cell whose
  receive is still in the event register.
- Every limit of a channel is rotated after each receive cycle so that the
  advertised limit reads zero. All compares are modular, so this merges only
  states that behave alike.
- An update on the wire whose value lags the advertised limit by half the
  range or more is dropped. In the design this is the wire lifetime: a header
  lives about 200 cycles, and L cannot move 2,048 in that time.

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
- The repeat queue and the due rules of the calendar are written in the model
  but switched off (``REPEATS``). With them the search passed 350,000 states
  in 220 s and was stopped. They only decide which channel a slot
  carries, and every slot reads the current L, so no checked property depends
  on them. The calendar fills the slots the queue leaves.
- The reservation step and the TBL_CAP write of the update stage are not
  modelled.
- At these sizes no channel ever holds more than one unused credit, because
  growing a window empties the pool. The avail bit for two records, two
  records of one channel in one cycle, and the staged decrements of the early
  bitmap path are therefore never exercised, and the fault that drops the
  staged decrements (section 6) is not found. With a buffer of 4 cells a
  channel can hold two credits. At that size the search finished without a
  safety error in about 660,000 states and 450 s, and the liveness pass was
  stopped at the time limit. Buffer 4 with cap 2 and releases of 2 passed
  610,000 states, and buffer 5 with reservation 2 passed 620,000 states, each
  in about 320 s with the search still running.

6. Counterexamples
==================

Each fault below was put into a copy of the committed model and run. The
table gives the property that failed and the test that covers the fault in
the RTL.

======================================== ============================ =====================================
Fault                                    Result                       Test
======================================== ============================ =====================================
Change of L in the cycle its entry is    "pending bits match the      ``unit.credgen`` re-queue phase
taken does not queue the channel again   queue" fails after 2,281
                                         states
Take clears the pending bit that the     "unsent limit is pending"    ``unit.credgen`` re-queue phase,
update stage sets in the same cycle      fails after 2,451 states     assertion a_unsent_limit_pending
Bitmaps not lowered in the event cycle   "avail bitmap within unused  ``unit.credgen`` avail check
                                         credit" fails after 44
                                         states
Second receive grows at pool_free 1      sum of windows exceeds the   ``unit.credgen`` pool phase,
                                         buffer after 294 states      assertion a_windows_fit_buffer
Stale updates kept on the wire however   "limits only move forward"   ``tb_sched`` phase 6 half-range step
far L has moved                          fails after 94,780 states    ignored at both ends
Early bitmap ignores the staged          no error at the committed    ``unit.credgen`` avail check
decrements                               sizes. With 4 buffer cells,  (back-to-back phase)
                                         "avail bitmap within unused
                                         credit" fails after 12,664
                                         states
======================================== ============================ =====================================

The earlier model, in which the events updated the registers in their own
cycle, also found the fault of comparing both updates of a pair with the
limit held before the pair. The acceptance rule of ``mc_txcred`` is
unchanged, and the transmit rule still compares the second update with the
limit the first one leaves.
