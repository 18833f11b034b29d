===============================
Maratea-C2C Link Protocol Model
===============================

1. Design
=========

The rules of the chapter Link Protocol are checked by a rumur message model,
``dv/model/mc_link.m``. It has two sides, each with a transmitter (N, A, R,
replay count, stored record of every outstanding flit), a receiver (E, NAK
state) and a training state (round phase, own request, grant owed, peer
exchange seen, peer ready, peer E). One channel per direction carries data
flits, idle flits, training words and exchange words in order. ``make model``
builds and runs it.

Every action of the model is a rule that may fire in any order. The rules are
listed below.

=========================== ========================================================
Rule                        Effect
=========================== ========================================================
send new data               Sequence N, with or without a record of the credit channel
resend data                 Flit R of a replay
send idle                   Sequence N, current E, NAK bit and limit
send training word          Seen bit of the round
send exchange word          req, grant, ready and E
replay timer expires        Go-back-N from A, counted
NAK timer expires           Sent NAK cleared
free a cell                 One receive cell freed, limit advanced
reset                       One side to its reset state, peer untouched
receive                     Head message handled by the peer
lose                        Head message dropped (one-way loss of any word)
corrupt flit                Head flit dropped and a NAK raised at the receiver
=========================== ========================================================

Timers are abstracted as expiry at any time. Credits are modelled for one
channel with cumulative limits. The receiver advertises freed cells plus the
window, every flit header carries the current limit, and the transmitter
accepts a limit only when it moves forward by less than half the modulus. Lost
flits lose their updates and every later header repeats them.

2. Checks
=========

A message that its receiver does not expect in its state is an error, and so
are the conditions in the table below.

==================================================== =============================================
Check                                                Meaning
==================================================== =============================================
data out of order or repeated                        An accepted flit carries the ghost payload tag
                                                     the receiver expects next in its epoch
flit from another epoch                              An active side receives only flits of its epoch
acknowledge outside the window                       Every acknowledge satisfies the window rule
data flit or idle flit beyond the window             No sequence more than the window ahead of E
only accepted flits are released                     (E - A) <= (N - A) within one epoch
replay pointer inside the window                     A <= R <= N and N - A <= window
record beyond the advertised limit                   No record received above the limit
receive buffer overflow                              No cell written to a full buffer
credit accounting matches the receive buffer         Received minus freed equals cells held
transmit credit never exceeds the buffer             L - S never exceeds the window
both active sides agree on the epoch                 Initialization leaves one epoch on both sides
exchange word while active, training word that       Words of an unfinished round never reach an
answers a round not started                          active side
link recovers (liveness)                             From every state a state is reachable with both
                                                     sides active in one epoch, every flit
                                                     acknowledged, every cell freed and its credit
                                                     known to the transmitter
==================================================== =============================================

The liveness property is the deadlock check. A state from which the link
cannot return to full recovery fails it, even while rules remain enabled.

Payload tags run modulo 3, which does not divide the sequence modulus, so a
flit accepted one lap of sequence numbers early or late fails the order check.
The epoch is a ghost counter of resets. A side that was zeroed, has not been
active since and has no flit of the resetting side on the way to it holds
exactly the state of a fresh epoch, and joins the new epoch.

3. Sizes and Results
====================

The model was cut to the sizes below to finish within five minutes on a shared
machine.

=================================== ===============
Parameter                           Value
=================================== ===============
Sequence modulus                    8
Duplicate boundary                  4
Window                              2 flits
Payload tag values                  3
Credit modulus                      4
Receive cells of the channel        1
Replay limit                        1
Messages in flight per direction    1
Resets of either side               1
Data direction                      side 0 to side 1
=================================== ===============

The results of the runs of the final model are given below.

============================================ ============================================
Run                                          Result
============================================ ============================================
``make model``, committed sizes              No error found, 2,095,713 states,
                                             12,799,170 rules fired, 81 s
Same sizes, idle flit carrying R             No error found, 2,479,475 states
Full size of section 6                       No error in 13.3 million states, stopped at
                                             the 300 s limit, not complete
============================================ ============================================

The run time of the committed model varied from 81 s to 203 s with the load
of the machine.

Cover points confirmed that the committed model reaches a sequence wrap with
both sides active, a retrain that keeps nonzero counters, a reset while the
peer is active, a surviving side that holds cells at initialization, a sent
NAK, a replay at the limit, and a stale word in flight after a reset. A cover
point kept in the model is hit by an exchange word of an earlier round that
reaches a side after a retrain, 71,721 times in the committed run.

Each check was shown to fail on a seeded fault. The table below lists the
faults that were run and their outcome.

=============================================== ==============================================
Fault                                           Outcome
=============================================== ==============================================
Exchange words taken without a peer training    Fails in 6,000 states. A side retrains on its
word of the round (seen set by the same word)   replay limit, goes active on the peer's last
                                                exchange word of the round before, and then
                                                meets the training word with seen set that
                                                its own training word drew from the peer
Seen bit set by any peer word, exchange words   Fails in 1,937 states, training word with
still taken only after a training word          seen set reaches an active side
Seen bit set by a peer exchange word as well as Fails in 3,247 states. A side retrains on
a training word (alignment on the exchange      its replay limit, takes the peer's last
words of the round before)                      exchange word of the round before as
                                                seen, and its training word with seen set
                                                reaches the peer, which is still active
Duplicate treated as a gap                      Fails, data flit beyond the window
Surviving side sets F to zero at initialization Fails, credit accounting
No go-back-N at resume                          Passes, the replay timer recovers the flits
Quiet time after reset removed                  Passes at these sizes, fails at full size
                                                (section 4, counterexample 4)
=============================================== ==============================================

4. Counterexamples
==================

The counterexamples below were found on the way, in this order. Each names
the test it must become.

4.1 Stale grant after a reset
-----------------------------

Side 0 requested initialization and side 1 initialized and granted it. Side 0
was then reset. A training word with seen set and an exchange word with grant
set, both sent by side 1 to the previous life of side 0, let the new side 0
clear its fresh request. Both sides went active with zero counters but
different epoch tags. The state of both sides was zero and neither had sent a
flit since, so this was judged harmless, and the model's epoch tag was refined
as described in section 2. Test: reset one side during the exchange after the
peer has granted its request, and check that both sides go active and deliver
every later packet in order.

4.2 Old flits after a reset
---------------------------

With the first refinement, a zeroed side joined the new epoch although data
flits of the previous life of the resetting side were still on the way to it.
It went active on the first of them and received the second. The flits belong
to the epoch in which that side still is, so the refinement was restricted to a
peer with no such flit in flight. Test: reset a side while its data flits are
on the wire to a peer that is waiting to go active, and check that the peer
initializes on the request that follows and that nothing of the old epoch is
delivered after ``link.init``.

4.3 Epoch tag wrap
------------------

With the ghost epoch counted modulo 3, three resets of one side made an old
flit look current, and the release check failed. This is a fault of the model
only. The reset count is now bounded so that the tag never wraps. Test: the
reset test of 4.1 repeated three times in a row.

4.4 Exchange word while active
------------------------------

Side 1 was reset twice during bring-up. After the second reset it received a
training word with seen set that side 0 had sent to its previous life, moved
straight to exchange words, and took a grant from side 0 that answered its
previous request. It went active while its own earlier exchange word with req
set was still on the way. Side 0 initialized again on that word and sent a
grant without ready, which reached side 1 while active. This is a fault of the
protocol, fixed by the quiet time after reset of the chapter Link Protocol
(section 6.4). Test: reset one instance twice within a round trip during
bring-up, with training and exchange words in flight, and check that no
exchange word other than a trailing ready word reaches an active side
(assertion in mc_train) and that traffic is delivered afterwards.

5. Decisions
============

The rules below were not fixed by the plan and were decided while writing the
model. All of them are stated in the chapter Link Protocol.

#. Training words carry a seen bit, and exchange words are used only after a
   training word of the same round, so that exchange words of an earlier round
   are never taken as current.
#. Initialization uses a request, a grant and a ready bit, and a flit after a
   word without request also shows that the peer is ready. The first such flit
   is discarded.
#. An active side discards trailing exchange words with ready set and retrains
   on a training word with seen clear.
#. After reset a side ignores the lanes for a quiet time, 1,024 cycles, longer
   than the round trip.
#. At resume the peer's E is applied as an acknowledge with a NAK. That replay
   is not counted, the count is cleared and the NAK state of the receiver
   returns to None.
#. A NAK that has been requested but not yet sent is not withdrawn when the
   expected flit arrives.
#. An idle flit carries N. The model also passes with R, which avoids a NAK
   caused by an idle flit sent in the middle of a replay.

6. Not Covered
==============

The committed sizes leave out the items below. They were present in the full
size run of section 3 (window 3, two messages in flight, credit modulus 8 with
two cells, three resets), which found no error but did not complete.

* Windows of 3 or more flits and two messages in flight per direction.
* Data in both directions. Side 1 sends only idle flits, so NAKs that cross
  are not explored.
* Release records and more than one receive cell.
* Retrains from lane faults in any state. Retrains come from the replay limit
  and from the peer's training words.
* More than one reset.

mc_train, like the model, sends ``seen`` set only after a peer training word
of the round. Its alignment can complete on the peer's exchange words of the
round before, so alignment alone does not set it.

The model does not cover the lanes, markers, widths and the timing of the
timers. The quiet time is modelled as discarding every word that the peer sent
before it received the first training word of the reset side, which holds when
that word arrives within the quiet time less one round trip.
