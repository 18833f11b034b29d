=====================
Credit Pipeline Model
=====================

1. Design
=========

The credit loop of one link direction is checked by two rumur models. The
receive check model (``dv/model/mc_credit.m``) holds the exact credit check,
the release and discarded records and the initialization at any cycle. The
delivery model
(``dv/model/mc_credit_queue.m``) holds the changed queue, the repeat queue and
the calendar that carry the limits to the peer, and the liveness of the loop.
Each model abstracts what the other holds, so that both finish within the time
limit of ``make model``.

1.1 Receive Check Model
-----------------------

``dv/model/mc_credit.m`` is a rumur model of the credit loop of one link
direction, with the receive side cycle by cycle. The transmit side is the pick
of ``mc_sched`` and the counters of ``mc_txcred``. The receive side is the
credit check and record FIFO of ``mc_rxbuf`` and the event register and update
stage of ``mc_credgen``, with the exact check of the receive buffer chapter
(section 4.2). Between the two sides run the data stream, which carries data
and release records, and the header wire, which carries credit updates and may
lose or reorder them. Initialization can pulse in any receive cycle. Every
credit event of a record is raised in the cycle of its check.

A receive cycle does the following, with every result written at the clock
edge:

- a header may take the L register of one channel, before this cycle's write;
- the head of the record FIFO may be placed, and it takes its cell;
- up to two records arrive and are checked in order. The credit left on a
  channel is the registered U less the receives and releases that U does not
  show yet, and less the first record of the same flit when it is kept. A
  discard counts only within its own flit, because U does not move for it. A
  record that takes more is dropped. A kept data record joins the FIFO and
  raises a receive event, a kept discarded record raises a discard event, and a
  kept release record raises its release event;
- a cell may be read, which raises a free event;
- the update stage applies the events of the previous cycle in the order of the
  credit rules (receives in slot order, discards, frees, release), with the
  share and pool_free taken from the start of the cycle. A discard raises L by
  one and leaves U, D and T unchanged. An initialization registered in the
  previous cycle is then applied, which sets L and U to D;
- a ``link.init`` pulse in this cycle zeroes the transmitter, empties the link
  and the wire and flushes the records not yet checked.

Both kinds of receive cycle run one procedure. A cycle with a ``link.init``
pulse takes no arrival and no header, so it is a rule of its own over the
placement, the cell read and the open packets, and the rule for the other
cycles has no pulse parameters. rumur evaluates the guard of every parameter
tuple of a ruleset in every state, and the split leaves 504 tuples a state
where one rule over both kinds of cycle had 8,100. The two forms have the
same transitions and give the same counts of states and rules fired.

A data record arrives either as a record kept as a cell or as a discarded
record, the kind that a channel with no open packet receives without SOP
after an initialization. The kind is chosen freely at the arrival, which only
adds behaviours. A discarded record needs one credit at its check and takes no
FIFO entry and no cell. A flit carries at most one release record (Link
Formats chapter, section 3.1), so two releases never arrive in one cycle.

The transmit side grants a data record or a release record of any count within
A, and accepts updates from the wire with the modular step of the credit rules.
A faulty peer may also send one record beyond its credit in each epoch, and
from then on only drains what it has sent. The two sides are separate rules
that interleave freely. An update taken in a receive cycle can be used at the
earliest by a record checked in the next one, which is the shortest round trip
for which the check needs to be exact.

Limits are held as distances below the advertised limit, on the wire and in
the transmitter, so every compare is on a difference below half the range and
the 12-bit wrap needs no state of its own. A ghost value per channel, L less
the credit of every record kept in the epoch, gives the credit that the peer
was sent and has not used.

The model also holds the close of aborted packets. A ``link.init`` pulse
chooses for each channel whether a packet is open, and whether its first cell
is waiting: an open packet with a waiting first cell needs one cell of the
channel held in the FIFO or the banks, and one without needs two, because
its cells then form at least one beat. The pulse sets a barrier at the
records in the FIFO, and the sweep closes the aborted packets once they are
placed. No pulse is allowed while aborts are pending. The constant
``MARKER_CELL`` selects the rule. At 1 the model follows the earlier design,
in which a close without a waiting first cell takes a marker cell that no
credit covers until the marker beat is read. At 0 it follows the design, in
which no close takes a cell (mc_rxbuf chapter, section 5.2).

1.2 Delivery Model
------------------

``dv/model/mc_credit_queue.m`` holds the slot logic of ``mc_credgen`` cycle by
cycle with the build A rules (chapter mc_credgen, sections 4 and 5). Around it
runs a plain credit loop. Every channel has a fixed window, so L rises by one
for each freed cell. The transmitter always has a cell staged on every
channel, and its pick grants a record on any channel whose eligibility bit is
set. A record reaches the receive buffer and holds a cell until it is read.

A receive cycle does the following in one rule:

- the offered pair may be taken. Each slot takes the head of the changed
  queue, the head of the repeat queue or the calendar channel, as the pair
  register names it, and puts the limit of that channel on the wire before this
  cycle's write. A queue take joins the repeat queue unless a repeat of its
  channel was waiting at the start of the cycle and is not sent in the same
  header;
- the gap count and the count of the boosted sweep follow the calendar slots of
  the header;
- the update stage applies the frees registered in the previous cycle. Each
  raises L by one;
- the next pair is chosen from the queues as left by the take, before the
  append stage writes, in the slot order of the mc_credgen chapter;
- the append stage writes the marks of the previous cycle at the tail of the
  changed queue;
- a channel whose L changed is marked for appending when it was not pending at
  the start of the cycle or when its entry was taken in this cycle, and it is
  set pending;
- the cells read in this cycle are registered as free events.

A repeat becomes due by a rule of its own, at any time after it is queued and
in queue order. The model starts in the state that an initialization leaves,
and one further ``link.init`` may pulse at any cycle. It zeroes the
transmitter, empties the link and the wire, sets L to T less the held cells,
refills the changed queue with every channel in order, empties the repeat
queue and starts a boosted sweep. A second initialization is not allowed,
because its refill would let every state reach a good one and hide a liveness
failure.

An update on the wire that is not ahead of the transmitter's limit can never
be accepted later, because a change of L moves both by the same step. It is
removed at once, and the two wire entries are kept sorted. This merges states
and removes no behaviour.

2. Sizes and Run
================

The receive check model runs at the sizes below, the smallest at which two
receives meet on the pool in one cycle, two records wait in the FIFO, and a
release and a discard are still on their way to the update stage when
``link.init`` pulses.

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
REL_MAX            2       largest release record
DEPTH              2       record FIFO entries
SLOTS              2       updates on the wire at once
================== ======= ================================================

The delivery model runs at the sizes below, the smallest at which two
channels meet in both queues, a change lands in the cycle its entry is taken,
and an update on the wire falls behind a second change of its channel. The
calendar gap is cut from 7 headers to 3.

================== ======= ================================================
Constant           Value   Meaning
================== ======= ================================================
CHANNELS           2       channels, and calendar slots in a boosted sweep
WINDOW             2       T of every channel
SLOTS              2       updates on the wire at once
GAP_NORMAL         3       headers without a calendar slot before it is due
GAP_BOOST          1       the same during a boosted sweep
================== ======= ================================================

The results of the credit models are given below. The machine has eight
cores and was shared with simulations and syntheses. Each checker runs eight
threads, the number of hardware threads where rumur generated it, and the run
time is the one the checker reports. The receive check model ran in ``make
model`` at a load average of 7 to 15, and the delivery model at 14 to 18.

=============== ========== ============= ========== ================
Model           States     Rules fired   Run time   Result
=============== ========== ============= ========== ================
mc_credit       893,662    28,048,179    284 s      No error found
mc_credit_queue 849,373    5,554,720     46 s       No error found
=============== ========== ============= ========== ================

The receive check model is run whole, and it passes inside the 300 s that
``make model`` allows with little margin. Its run time grows with the load of
the machine, because the checker gets only the cores that are free. At a load
average of 9 to 23 the same checker took 537 s, and the checker of the model
before discarded records were added (744,644 states and 18,023,144 rules
fired) took 257 s when run next to it. A model with a discard only alone in its flit reached
838,942 states and 23,605,354 rules fired, and one with at most one discard
per flit 881,572 states and 26,875,866 rules fired, so neither cut is used.
The smallest cut of the sizes tried, a counter range of 6 (``HALF`` of 3),
removed only 16% of the states.

The cover points of the delivery model, which show that the cases of interest
are reached, are hit as below.

================================================ ============
Cover point                                      Hits
================================================ ============
due repeat goes ahead of a queued channel        687,516
due calendar goes ahead of a queued channel      249,314
queue take meets the repeat of its channel       142,277
change lands in the cycle its entry is taken     133,520
================================================ ============

3. Properties
=============

The properties of the receive check model are listed below. Any counter
leaving its range is an error as well.

======================================= =========================================
Property                                Statement
======================================= =========================================
legal record dropped                    every record that a correct peer sends
                                        within its accepted limit is kept
received within the advertised limit    the credit of the kept records of an
                                        epoch never exceeds L, whatever the peer
                                        sends
held and advertised cells within the    cells held in the FIFO and the banks
window                                  plus the unused advertised credit are at
                                        most T, per channel
held and advertised cells within the    the same sum over all channels, marker
buffer                                  cells included, is at most BUF_CELLS
sum of windows exceeds buffer           sum of T at most BUF_CELLS
credit conserved per channel            for a correct peer, the unused advertised
                                        credit equals (L_rx - L_tx) + A + records
                                        and release on the link
accepted limit moves backward           an accepted limit lies between the old
                                        one and the advertised one, within the
                                        epoch
receive or release beyond unused        U never falls below zero in the update
credit                                  stage
======================================= =========================================

The properties of the delivery model are listed below. A queue or a wire
entry beyond its range is an error as well.

========================================== ======================================
Property                                   Statement
========================================== ======================================
credit conserved per channel               L_rx - L_tx, A, records on the link,
                                           held cells and a registered free add
                                           up to T
pending bit set exactly for queued         a channel is pending exactly when it
channels                                   is in the changed queue or its append
                                           stage
no channel queued twice                    across the queue and the append stage
unsent limit is pending                    a channel whose L differs from the
                                           last limit taken into a header is
                                           pending
repeat bit set exactly for repeated        a repeat is waiting exactly when the
channels                                   channel is in the repeat queue
queue take has its repeat                  after a take from the changed queue a
                                           repeat of the channel waits until one
                                           is sent
header without calendar slot past the gap  a header taken after GAP_NORMAL
                                           headers without a calendar slot has
                                           one
boosted sweep missed a channel             every channel is sent between the
                                           start and the end of a boosted sweep
every limit reaches the transmitter        liveness, a state is reachable in
                                           which L_tx equals L_rx on every
                                           channel, so credit for free cells is
                                           advertised
every change leaves through the queue      liveness, a state is reachable in
                                           which every change of L has been
                                           taken from the changed queue,
                                           whatever the calendar sent
every queue take is repeated               liveness, a state is reachable in
                                           which every take from the changed
                                           queue has been followed by a repeat
a sender with credit sends                 liveness, a state is reachable in
                                           which A is zero on every channel,
                                           so a transmitter with a staged cell
                                           and credit sends
========================================== ======================================

rumur checks a liveness property by showing that from every reachable state a
state in which it holds can be reached. No fairness is stated in the model.
This amounts to the property holding infinitely often on every strongly fair
run, in which a rule that is possible infinitely often also fires infinitely
often. The wire therefore does not lose every update for ever, and headers
keep being taken. A state from which the property can never hold again fails
the check, even while rules remain enabled. The cover points of section 2
only show that their cases are reached, and rumur reports a cover point that
is never hit as an error.

4. Initialization, Releases and Discards
========================================

Every record raises its credit events in the cycle of its check, so the record
FIFO holds only records kept as cells. The initialization applies the events
up to its pulse cycle, and a record checked before the pulse raises no event
after the initialization is applied, so no release or discard of the old epoch
reaches the new one. The pulse cycle itself takes no record.

A discarded record is applied as a receive and a free of the same record at
once, so L rises by one while U, D and T stay. The check counts it only
against the records of its own flit, because U never shows it. Applied as a
receive alone, so that U falls and L stays, the same check lets a faulty peer
place a record beyond its credit in the cycles before U falls, and "received
within the advertised limit" fails (section 7).

With ``MARKER_CELL`` set to 1, the earlier close of aborted packets, "held
and advertised cells within the buffer" fails within a few seconds, after
8,086 and 12,991 states in two runs (the count depends on the thread
schedule). In the first trace channel 1 borrows a second cell and holds two
cells of a packet that is open at a ``link.init`` pulse, one placed and one
still in the record FIFO. The sweep follows the record in the FIFO and takes a
marker cell that no credit covers, so the cells held and advertised exceed the
three cells of the buffer. With ``MARKER_CELL`` at 0, the rule of the design,
the search finds no error (section 2).

5. Decisions
============

The following choices were made in writing the model, where the chapters leave
them open. They also bind the RTL.

- The records checked in the pulse cycle are flushed with the parse stage. No
  header is taken in the pulse cycle, because ``link.active`` is still low
  then (chapter Link Training, section 6.3), nor in the cycle after it, when
  the limits are being initialized.
- A record can wait in the FIFO through the whole training, because records
  ahead of it wait for a free cell while a consumer is stalled. The model
  therefore lets the FIFO head wait for any number of cycles.
- The FIFO head is placed before the records of the same cycle join the FIFO,
  so a record is placed at the earliest in the cycle after its check. This
  only lengthens the time a cell is held.
- The record FIFO never overflows. A flit follows only when ``room`` is high,
  so arrivals are allowed only where the FIFO has space for them.
- The check's copy of U is held as U less the takes that the next U will show.
  The check uses only that difference, so the merge loses no behaviour.
- An update on the wire that lags the advertised limit by half the range or
  more is dropped. In the design this is the wire lifetime.

6. What the Models Leave Out
============================

6.1 Receive Check Model
-----------------------

The receive check model leaves out the following, each for the reason given.

- The link stream is reliable and delivers records of different channels, and
  of one channel, in any order. Credits are interchangeable within a channel,
  so this only adds behaviours. Replay, retrain and the loss of data flits are
  covered by the link message model.
- Initialization is one step on both sides. The link carries no record or
  update across it, and the training exchange that separates the two epochs is
  covered by the link message model.
- The changed queue, the repeat queue and the calendar are replaced by a take
  of any channel in any cycle. Every slot reads the current L, so no property
  of this model depends on which channel a slot carries. The delivery model
  holds them, and the credit bound is measured by the ``mc_credgen`` unit
  test.
- The scheduler pick, the bypass, the release idle timer and the floor are
  abstracted. Any channel with A of 1 or more may send, and a release takes any
  count within A.
- One free per cycle. The share and the cap are kept, with a share shift of
  zero. The reservation step and TBL_CAP writes are not modelled. U never
  reaches its saturation at these sizes.
- Packet rules (SOP, EOP, open packets) are left out. Whether a data record
  fills one cell or is discarded is chosen freely at its arrival, in any
  epoch, and which packets are open at a pulse is chosen freely within the
  cells each channel holds. Both only add behaviours. Beats are not
  held, so a cell may be read as soon as it is placed. The abort flag, the
  aborted last beat, the abort entry of a lost record and the order of flag
  beats behind the beats of their channel hold no cell and no credit, and are
  left out. The assertions of ``mc_rxbuf_abort`` and ``mc_rxbuf_out`` and the
  ``mc_rxbuf`` unit test check them.
- The sweep closes every aborted packet in the cycle in which the last entry
  ahead of its barrier is placed, instead of one per cycle. The records behind
  it only wait, and the FIFO head may wait any number of cycles in the model
  anyway, so this removes no behaviour of the credit loop.
- A faulty peer overruns once per epoch and then stops accepting updates, which
  keeps the search within the time limit. With a peer that keeps going, the
  search passed 2,000,000 states in 250 s and was stopped.
- Liveness is left out. With the faulty peer the pass of a liveness property
  ran past 300 s. Without the faulty peer the model with liveness passed in
  39 s over 48,397 states. The delivery model checks the liveness of the loop.
- At these sizes a channel holds at most two credits, so a release of 31 and
  the full 12-bit wrap are not reached. The acceptance rule itself is proved
  on ``mc_txcred`` with SymbiYosys.

6.2 Delivery Model
------------------

The delivery model leaves out the following, each for the reason given.

- Build B rules are not modelled: the head order of the changed queue, the
  repeat that is never due and the empty queue after initialization. They are
  checked by the build B instance of the ``mc_credgen`` unit test.
- Time is not modelled. A repeat becomes due at any time, not after 96 active
  cycles, and the credit bound, the repeat bound and the sweep bounds in
  headers are measured by the ``mc_credgen`` unit test. The calendar gap is 3
  headers instead of 7.
- The window is fixed, so growth, return to the pool, the share, release
  records and the exact receive check are left out. The receive check model
  holds them, and every slot reads the current L whatever changed it.
- Only ``link.init`` starts a boosted sweep. A peer NAK and ``link.resume``
  start the same sweep without touching the queues. One initialization is
  allowed in a run, and its effect on the queues and limits is taken in the
  pulse cycle. A take in the cycle after the pulse is therefore not ignored as
  in the design.
- Two channels that change in one cycle are appended in channel order. The
  design appends them in update slot order, which differs only in which of the
  two leaves first.
- The transmitter always has a cell staged, and the pick grants any eligible
  channel. Deficit round robin and the latency class are checked by the
  ``mc_sched`` unit test. Increases of A are applied in the cycle of the
  acceptance rather than through the pending register of ``mc_txcred``.
- The limit wrap is not held. A limit is a distance below L, and an update is
  accepted when it lies ahead of the transmitter's limit. The modular
  acceptance is checked by the receive check model and by SymbiYosys on
  ``mc_txcred``.
- With three channels and a window of 1 the search passed 5.3 million states
  in 200 s and was stopped. With two channels and a transmitter that may leave
  a channel idle, the model passed in 212 s over 3.4 million states, too close
  to the limit, so every channel always has a cell staged.

7. Counterexamples
==================

Each fault below was put into a copy of the committed receive check model and
run on one thread, so that its state count repeats. The table gives the
property that failed.

======================================== ============================ =====================================
Fault                                    Result                       Covered by
======================================== ============================ =====================================
A discard is applied as a receive alone  "received within the         ``unit.credgen.discard`` and the
(U falls, L stays)                       advertised limit" fails      unused credit and limit checks of
                                         after 6,612 states           ``unit.credgen``
A discard needs no credit at its check   "held and advertised cells   Not known
                                         within the window" fails
                                         after 90 states
Check ignores the release checked in     "received within the         ``unit.rxbuf`` overrun phase
the previous cycle                       advertised limit" fails
                                         after 50,448 states
======================================== ============================ =====================================

Each fault below was put into a copy of the committed delivery model and run.
The table gives the property that failed and the check of the same rule in
the RTL. Where a liveness result is given, the fault was run again with the
safety property that found it first removed, and with the cover points
removed, because a cover point that is not hit stops the run before the
liveness pass. The fault in the eligibility bit also ran with deadlock
detection off, because the stuck transmitter is first reported as a
deadlock. Safety faults were run on one thread, so that their state counts
repeat.

========================================= ================================ ================================
Fault                                     Result                           Checked in the RTL by
========================================= ================================ ================================
A change of L in the cycle its entry is   "pending bit set exactly for     ``unit.credgen`` re-queue phase
taken does not queue the channel again    queued channels" fails after 417
                                          states. Without it and "unsent
                                          limit is pending", "every change
                                          leaves through the queue" fails
                                          after 1,297,013 states in 101 s
A take clears the pending bit that the    "pending bit set exactly for     a_unsent_limit_pending,
update stage sets in the same cycle       queued channels" fails after 417 ``unit.credgen`` re-queue phase
                                          states. Without it, "unsent
                                          limit is pending" fails after
                                          134 states
A change appends its channel even when    "no channel queued twice" fails  a_popped_was_pending
it is pending                             after 416 states
The calendar pointer steps by two and     "boosted sweep missed a channel" a_sweep_reaches_all
skips channel 1                           fails after 3 states. Without
                                          it, "every limit reaches the
                                          transmitter" fails after 440,494
                                          states in 26 s
The calendar is due one header late       "header without calendar slot    a_calendar_gap
                                          past the gap" fails after 23,546
                                          states
An accepted update does not raise the     A deadlock is reported after 324 ``unit.sched`` directed updates
eligibility bit                           states. "a sender with credit    phase
                                          sends" fails after 387 states
A queue take is repeated only when a      "queue take has its repeat"      ``unit.credgen`` repeat check
repeat of its channel is waiting          fails after 4 states. Without
                                          it, "every queue take is
                                          repeated" fails after 70,721
                                          states in 7 s
A queue take that meets the repeat of     "queue take has its repeat"      ``unit.credgen`` repeat check
its channel in one header is not          fails after 2,610 states
repeated again
A repeat leaves the queue with its        "repeat bit set exactly for      ``unit.credgen`` repeat check
repeat bit still set                      repeated channels" fails after
                                          18 states
link.init keeps the records on the link   "credit conserved per channel"   ``unit.pack``, ``unit.rxbuf``
                                          fails after 84 states
========================================= ================================ ================================

None of these faults was put into the RTL. The delivery model shows that a
lost re-queue is not repaired by the queue itself, because the channel stays
pending, so only the calendar then carries its change.

The earlier models of this loop also found that a second receive that grows
at pool_free 1 and stale updates kept on the wire however far L has moved are
faults, both covered by the ``mc_credgen`` unit test. They also found that
comparing both updates of a pair with the limit held before the pair is wrong.
The transmit rule compares the second update with the limit the first one
leaves.
