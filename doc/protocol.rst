=========================
Maratea-C2C Link Protocol
=========================

1. Design
=========

Each direction of the link is an independent go-back-N protocol. The
transmitter numbers every data flit with a 10-bit sequence number and keeps it
in the replay buffer until the peer acknowledges it. The receiver accepts data
flits strictly in sequence and reports its next expected sequence E in the
header of every flit it sends the other way. A flit that is lost or arrives
with a bad CRC is recovered by a NAK or by the replay timer, and the
transmitter then resends every flit from the point the receiver names.

The protocol state of a direction is the set of counters below. All of them
are zero after initialization and are kept through a retrain.

========= ========== ============================================================
Counter   Held in    Meaning
========= ========== ============================================================
N         mc_replay  Sequence of the next new data flit
A         mc_replay  Oldest unacknowledged sequence
R         mc_replay  Sequence of the next data flit to send (equal to N outside a replay)
count     mc_replay  Replays without progress
E         mc_rxchk   Next expected sequence
========= ========== ============================================================

Sequence arithmetic is modulo 1024. In build A at most 256 flits are
outstanding, so (N - A) mod 1024 never exceeds 256.

2. Header Use
=============

Every flit carries a link header, whose layout is given in the chapter Link
Formats. The table below lists how each flit type uses the sequence and
acknowledge fields. The two credit updates are used the same way in every flit
type and are described in the chapter Credit Rules.

============ ======================================== ===========================
Type         seq                                      ack
============ ======================================== ===========================
DATA         Sequence of this flit                    E of the sending side
IDLE         R of the sending side                    E of the sending side
DATA_NAK     Sequence of this flit                    E, and a NAK from E
IDLE_NAK     R of the sending side                    E, and a NAK from E
============ ======================================== ===========================

The framer fills the acknowledge, the NAK bit and the credit updates at send
time, for new and replayed flits alike. A replayed flit therefore carries the
current values and never the ones of its first transmission. Only data flits
are stored for replay.

R is the sequence of the next data flit the transmitter will send. Outside a
replay R equals N. During a replay R is the next flit to be resent, so an idle
flit sent while a go-back-N starts never looks ahead of the receiver's E and
draws no needless NAK. mc_replay also sends the flits of a replay back to back.

3. Transmitter
==============

3.1 New data
------------

A new data flit is sent only when no replay is in progress (R = N) and
(N - A) mod 1024 is below the window of 256 flits. It takes sequence N, is
written to the replay buffer, and N and R both advance by one.

3.2 Acknowledge
---------------

An acknowledge carrying v, with or without the NAK bit, is valid when

    (v - A) mod 1024 <= (N - A) mod 1024.

A valid acknowledge releases every flit from A up to v - 1 and sets A to v. If
R lies behind the new A, R is set to A, so that released flits are never
resent. An acknowledge that is not valid is ignored. With the lanes delivering
in order it cannot occur while both sides are in one epoch, and the protocol
model treats it as an error.

An acknowledge of v = A releases nothing. After initialization E is zero, so
the first acknowledges release nothing until flit 0 is accepted.

3.3 Go-back-N
-------------

A valid acknowledge with the NAK bit, after its release, sets R to v. The
transmitter then resends the stored flits from v to N - 1 in order and
continues with new data. A NAK that arrives during a replay restarts the
replay from its own v.

3.4 Replay timer
----------------

The replay timer runs while A differs from N. It restarts on every acknowledge
that releases at least one flit and whenever a replay starts. When it expires
after ``ctrl.replay_timer`` cycles (640 after reset), R is set to A and the
replay starts as for a NAK from A.

3.5 Replay count and limit
--------------------------

A replay, started by a NAK or by the timer, counts only when it resends at
least one flit, which is when its start point differs from N. A NAK on an
idle link therefore never counts. The count is cleared by every acknowledge
that releases at least one flit and by a resume after a retrain. When the
count exceeds ``ctrl.replay_limit`` (8 after reset), mc_replay raises
``retrain_req`` and the link retrains.

4. Receiver
===========

4.1 Data flits
--------------

Headers of every flit with a good CRC are used whatever its sequence number,
so acknowledges, NAKs and credit updates keep flowing during a replay. A data
flit with sequence S is handled by the rule below.

======================================== ===================================================
Condition                                Action
======================================== ===================================================
S = E                                    Accepted, E advances by one, a sent NAK is cleared
(S - E) mod 1024 >= 512                  Duplicate, discarded without a NAK
0 < (S - E) mod 1024 < 512               Gap, discarded, NAK unless one is outstanding
======================================== ===================================================

A data flit that is discarded because the receive buffer had no room is
treated as a flit with a bad CRC.

4.2 Idle flits
--------------

An idle flit whose sequence is ahead of E, by (S - E) mod 1024 from 1 to 511,
shows that the tail of the data stream was lost, and raises a NAK unless one is
outstanding. An idle flit with S = E, or behind E, changes nothing.

4.3 NAK
-------

A bad CRC, a good CRC with a type that is not listed in section 2, a gap and a
revealing idle flit all raise a NAK. The receiver holds at most one NAK, in one
of the states below.

========= =========================================================================
State     Meaning
========= =========================================================================
None      No NAK held. The next error moves to Requested.
Requested ``nak_req`` is high. The next header the framer commits carries the NAK bit.
Sent      The NAK is outstanding. Further errors raise no NAK.
========= =========================================================================

The framer commits exactly one header with the NAK bit per request and pulses
``nak_sent``, and the state moves to Sent. The NAK carries the value of E at
the time the header is built. An accepted data flit clears the Sent state, and
so does the NAK timer, which expires ``ctrl.nak_timer`` cycles (512 after
reset) after the NAK was sent. A request that has not yet been sent is not
withdrawn when the expected flit arrives, because a NAK carrying the current E
is harmless.

5. Retrain
==========

A retrain keeps every counter of section 1 and all credit state. Flits in
flight while the link trains are lost. The exchange word of each side carries
its E, and when a side goes active again (``link.resume``) mc_replay applies
the peer's value as an acknowledge with the NAK bit. Flits before it are
released and the replay starts from it. This replay is not counted and the
replay count is cleared. The NAK state of the receiver returns to None when
the side leaves the active state, because the resume already resends from E.

A retrain is entered when the replay count exceeds its limit, and for the lane
reasons given in the chapter on mc_train. An active side also retrains when it
receives a training word that starts a new round (section 6.2).

6. Initialization
=================

6.1 Words
---------

Training has two kinds of words, both sent on every active lane with
``FT_TRAIN`` in bits 3:0. The fields that the protocol relies on are listed in
the table below. Their encoding is given in the chapter on mc_train.

=========== ======== ===========================================================
Word        Field    Meaning
=========== ======== ===========================================================
Training    seen     A training word of the peer was received in this round
Exchange    req      The sender requests initialization
Exchange    grant    The sender received the peer's request and has initialized
Exchange    ready    The sender has no request pending and has received a peer
                     exchange word without a request
Exchange    exp      E of the sender
=========== ======== ===========================================================

6.2 Rounds
----------

A round starts at reset, at a retrain and when a training word with seen clear
arrives after the side has moved to exchange words. At the start of a round the
side clears its round state and sends training words with seen equal to
whether a peer training word has arrived in this round. It moves to exchange
words when a training word with seen set, or an exchange word, arrives after a
peer training word. Exchange words that arrive before any peer training word of
the round are discarded, because they can belong to an earlier round. This
holds at every round start, including a retrain that begins while the last
exchange words of the peer's previous round are still on the lanes.

6.3 Handshake
-------------

A side that leaves reset holds its own request and sends req set in every
exchange word until it receives an exchange word with grant set. The rules
below then apply to every exchange word received in a round.

#. A word with grant set clears the own request, and with it any ready or
   no-request word seen so far.
#. A word with req set makes the side initialize its counters and send grant
   set until it receives a word without req.
#. A word without req records the peer's exp. If ready is also set, the peer
   is ready.
#. A side goes active when its own request is clear, a word without req has
   arrived and the peer is ready. A flit that arrives after a word without req
   also shows that the peer is ready, and is discarded.

No side goes active, and so no side sends a data flit of the new epoch, while
a request of either side is unanswered. A lost exchange word only delays the
handshake, because every word is repeated until it is answered. An active side
discards exchange words with ready set and req clear, which are the last words
of the round it has just finished. Any other exchange word, or a training word
with seen set, never reaches an active side.

6.4 Quiet time after reset
--------------------------

After reset a side transmits training words at once and discards everything
it receives for 1,024 cycles. Words that the peer sent before it received the
first training word of the reset side can carry grants or requests of the
previous life of that side, and would otherwise complete the handshake
without the peer. The quiet time must exceed the round trip of 192 cycles plus
the pipelines of both sides.

6.5 Actions at link.init
------------------------

mc_train pulses ``link.init`` when it goes active after a round in which it
initialized, that is after reset or after receiving a request. It pulses
``link.resume`` after any other round. The table below gives the action of
each unit at ``link.init``.

=========== =====================================================================
Unit        Action
=========== =====================================================================
mc_replay   N, A, R and the replay count to zero, replay buffer emptied
mc_rxchk    E to zero, NAK state to None
mc_pack     Queued and partly sent records discarded, pipeline flushed
mc_sched    Grants in flight dropped
mc_txbuf    Grants in flight dropped, staged user data kept
mc_txcred   L and S of every channel to zero
mc_rxbuf    Partial record discarded, open packets aborted with TUSER bit 1,
            complete packets delivered
mc_credgen  Every channel keeps T, R to zero, F to minus its occupied cells,
            L to F plus T, and every channel queued
=========== =====================================================================

A packet whose head was sent before ``link.init`` loses its tail. The receiver
discards records that arrive with no open packet and without SOP and returns
their credit.

mc_rxbuf aborts the open packets one channel per cycle, so its sweep can take
up to 256 cycles after ``link.init``. A second initialization can be owed in
that time, for example when the peer is reset again or a lane is lost during
the handshake. A side that has initialized therefore does not go active while
the sweep of its previous initialization is still running. It keeps
exchanging words and goes active in the first cycle in which the handshake is
complete and the sweep is done. A round that ends in a resume is never held.

7. Bounds
=========

The bounds of build A at x8 are given below. They are measured at the lanes
on the slowest lane after deskew, with the round trip of wire and PHY at 192
cycles. The acknowledge bound counts from the cycle mc_rxchk accepts the flit,
6 cycles after its last lane word enters the PHY receive port at zero skew.

==================================================== ==========
Path                                                 Cycles
==================================================== ==========
Flit accepted to its acknowledge on the lanes        8 at most
Bad flit's lane word to the NAK header on the lanes  10 at most
NAK lane word to the first replayed lane word        12 at most
Stall of delivery caused by one corrupted flit       224 at most
==================================================== ==========

The stall of one corrupted flit is the NAK path of 10 cycles, the round trip
of 192 cycles and the replay start of 12 cycles, 214 cycles in all, within the
target of the round trip plus 32 cycles. The replay timer and the NAK timer must
exceed the time for an acknowledge to return, which is about 215 cycles with
the default round trip, and their reset values of 640 and 512 cycles do.
