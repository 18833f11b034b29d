=====================
Credit Pipeline Model
=====================

1. Design
=========

``dv/model/mc_credit.m`` is a rumur model of the credit loop of one link
direction, with the receive side cycle by cycle. The transmit side is the pick
of ``mc_sched`` and the counters of ``mc_txcred``. The receive side is the
credit check and record FIFO of ``mc_rxbuf`` and the event register and update
stage of ``mc_credgen``, with the exact check of the receive buffer chapter
(section 4.2). Between the two sides run the data stream, which carries data
and release records, and the header wire, which carries credit updates and may
lose or reorder them. Initialization can pulse in any receive cycle.

A receive cycle does the following in one rule, with every result written at
the clock edge:

- a header may take the L register of one channel, before this cycle's write;
- the head of the record FIFO may be placed. A data record takes its cell, and
  a release record raises its release event in the next cycle;
- up to two records arrive and are checked in order. The credit left on a
  channel is the registered U less the receives and releases that U does not
  show yet, less the releases waiting in the FIFO and less the first record of
  the same flit when it is kept. A record that takes more is dropped, and any
  other is kept and joins the FIFO. A kept data record raises a receive event;
- a cell may be read, which raises a free event;
- the update stage applies the events of the previous cycle in the order of the
  credit rules (receives in slot order, frees, release), with the share and
  pool_free taken from the start of the cycle. An initialization registered in
  the previous cycle is then applied, which sets L and U to D;
- a ``link.init`` pulse in this cycle zeroes the transmitter, empties the link
  and the wire and flushes the records not yet checked.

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

2. Sizes and Run
================

The model runs at the sizes below, the smallest at which two receives meet on
the pool in one cycle, a release waits in the FIFO behind another record, and
a release is still in the FIFO or on its way to ``evt`` when ``link.init``
pulses.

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

The result of ``make model`` is given below. The run took all eight cores of
the machine.

=============== ========== ============= ========== ================
Model           States     Rules fired   Run time   Result
=============== ========== ============= ========== ================
mc_credit       457,441    10,313,597    119 s      No error found
=============== ========== ============= ========== ================

3. Properties
=============

The properties checked are listed below. Any counter leaving its range is an
error as well.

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
held and advertised cells within the    the same sum over all channels is at
buffer                                  most BUF_CELLS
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

4. Initialization and Release Records
=====================================

A release record is checked, and its credit taken, when it arrives, but its
release event is raised only in the cycle after it leaves the record FIFO. The
initialization applies the events up to its pulse cycle, and every later event
counts in the new epoch. With queued releases left alone, the model found the
two failures below. Both start from the reset state with one credit on
channel 0 and no borrowed cells.

======================================= =========================================
Case                                    Result
======================================= =========================================
The peer releases its one credit, the   "held and advertised cells within the
release is placed in the pulse cycle,   window" fails after 5,393 states. The
and its event reaches the update stage  release raises L by 1 in the new epoch,
after the initialization                so the limit sent to the peer is 2 in a
                                        window of 1, while U stays at 1
The same release waits in the FIFO      "legal record dropped" fails after
behind a record of channel 1 through    17,954 states (with the two cell
the pulse. The peer accepts the new     properties removed). The check takes the
limit of 1 and sends one record         stale release off the new U and finds no
                                        credit left
======================================= =========================================

The rule added to ``mc_rxbuf`` is that a ``link.init`` pulse voids every
release waiting in the record FIFO, and a release placed in the pulse cycle is
voided too. A voided entry still passes through the FIFO in order but takes no
credit in the check and raises no event. Its borrowed cells stay in T and are
advertised in the new epoch, because the initialization sets L from T. A
release whose event is on ``evt`` in the pulse cycle is applied before the
initialization and is kept. Voiding only the queued releases, or only the one
placed in the pulse cycle, still fails the window property (after 10,695 and
14,657 states). With both, the search above finds no error.

5. Decisions
============

The following choices were made in writing the model, where the chapters leave
them open. They also bind the RTL.

- A release record in the FIFO at a ``link.init`` pulse belongs to the old
  epoch, because its peer credit was given up before the transmitter was
  zeroed. It is voided rather than applied, as section 4 gives.
- The records checked in the pulse cycle are flushed with the parse stage. No
  header is taken in the pulse cycle, because ``link.active`` is still low
  then (chapter Link Training, section 6.3), nor in the cycle after it, when
  the limits are being initialized.
- A release can wait in the FIFO through the whole training, because records
  ahead of it wait for a free cell while a consumer is stalled. The model
  therefore lets the FIFO head wait for any number of cycles.
- The FIFO head is placed before the records of the same cycle join the FIFO,
  so a record is placed at the earliest in the cycle after its check. This
  only lengthens the time a release waits.
- The record FIFO never overflows. A flit follows only when ``room`` is high,
  so arrivals are allowed only where the FIFO has space for them.
- The check's copy of U is held as U less the takes that the next U will show.
  The check uses only that difference, so the merge loses no behaviour.
- An update on the wire that lags the advertised limit by half the range or
  more is dropped. In the design this is the wire lifetime.

6. What the Model Leaves Out
============================

The model leaves out the following, each for the reason given.

- The link stream is reliable and delivers records of different channels, and
  of one channel, in any order. Credits are interchangeable within a channel,
  so this only adds behaviours. Replay, retrain and the loss of data flits are
  covered by the link message model.
- Initialization is one step on both sides. The link carries no record or
  update across it, and the training exchange that separates the two epochs is
  covered by the link message model.
- The changed queue, the repeat queue and the calendar are replaced by a take
  of any channel in any cycle. Every slot reads the current L, so no checked
  property depends on which channel a slot carries. The credit bound is
  measured by the ``mc_credgen`` unit test.
- The scheduler pick, the bypass, the release idle timer and the floor are
  abstracted. Any channel with A of 1 or more may send, and a release takes any
  count within A.
- One free per cycle. The share and the cap are kept, with a share shift of
  zero. The reservation step, TBL_CAP writes and the aborts and markers of the
  initialization are not modelled. U never reaches its saturation at these
  sizes.
- Packet rules (SOP, EOP, open packets) are left out, so every data record
  fills one cell.
- A faulty peer overruns once per epoch and then stops accepting updates, which
  keeps the search within the time limit. With a peer that keeps going, the
  search passed 2,000,000 states in 250 s and was stopped.
- The liveness property of the earlier model (every credit returns) is left
  out. With the faulty peer its pass ran past 300 s. Without the faulty peer
  the model with liveness passed in 39 s over 48,397 states.
- At these sizes a channel holds at most two credits, so a release of 31 and
  the full 12-bit wrap are not reached. The acceptance rule itself is proved
  on ``mc_txcred`` with SymbiYosys.

7. Counterexamples
==================

Each fault below was put into a copy of the committed model and run. The
table gives the property that failed.

======================================== ============================ =====================================
Fault                                    Result                       Covered by
======================================== ============================ =====================================
Queued releases and a release placed in  "held and advertised cells   None yet. A release must wait in the
the pulse cycle survive initialization   within the window" fails     record FIFO at a ``link.init`` pulse
                                         after 5,393 states           in the ``unit.rxbuf`` test
Check ignores the release that left the  "received within the         ``unit.rxbuf`` overrun phase
FIFO in the previous cycle               advertised limit" fails
                                         after 4,867 states
======================================== ============================ =====================================

The earlier models of this loop found the faults below, all covered by the
``mc_credgen`` unit test: a change of L in the cycle its entry is taken that
does not queue the channel again, a take that clears a pending bit set in the
same cycle, a second receive that grows at pool_free 1, and stale updates kept
on the wire however far L has moved. They also found that comparing both
updates of a pair with the limit held before the pair is wrong. The transmit
rule compares the second update with the limit the first one leaves.
