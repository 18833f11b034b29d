======================
Build B Sideband Model
======================

1. Design
=========

``dv/model/mc_sideband.m`` is a rumur message model of the build B return
path, from the receiver state of ``mc_top_rx`` through ``mc_sbfc_tx``, the
sideband wire and ``mc_sbfc_rx`` to ``mc_replay`` and ``mc_txcred`` of
``mc_top_tx``. It follows the chapters Build B and Build B Sideband. The model
holds the parts below.

================== ==============================================================
Part               State
================== ==============================================================
mc_top_tx          active, exchange frame with ready seen, initialization owed,
                   A, N and R
mc_top_rx core     active, train_en, initialization owed, epoch bit, E, NAK state
                   (None, Requested, Sent)
mc_sbfc_tx         synchronizers loaded since the last reset, train_en and epoch
                   bit as seen in the sideband domain, sampled acknowledge, its
                   readiness, NAK toggle handshake, training body crossed, credit
                   FIFO of one entry with its epoch, credit FIFO delivered since
                   the last reset
Lanes              one data flit in flight, lost or corrupted at any time
Sideband           one frame on the wire and in the frame FIFO, in order, dropped
                   at any time for a bad CRC-8, with a flag for a frame that no
                   sync follows directly
================== ==============================================================

Every action is a rule that may fire in any order. The rules are listed
below.

================================= =================================================
Rule                              Effect
================================= =================================================
send new data, resend data        Flit N, or flit R of a replay, onto the lanes
replay timer expires              Go-back-N from A
flit arrives, flit corrupted      Accepted, duplicate or gap at the receiver. A gap
                                  or a bad CRC requests a NAK unless one is held
NAK taken by the framer           ``nak_sent``: the NAK state moves to Sent and the
                                  request toggle starts to cross
NAK timer expires                 Sent returns to None
credit update taken               A take while active and the FIFO is empty, with
                                  the epoch of the take cycle
retrain starts                    Both sides leave active, with or without an
                                  initialization owed, and flits in flight are lost
receiver follows a retrain        An active ``mc_top_rx`` that sees training words
receiver goes active              ``link.init`` (E jumps, epoch bit toggles) or
                                  ``link.resume`` of ``mc_top_rx``
train_en falls                    The end of the 32 cycles after active
synchronizers load after reset    Every sideband-domain copy reloads
train_en crosses, epoch bit       One crossing each
crosses, NAK toggle crosses, NAK
toggle returns, training body
crosses
acknowledge sampled               The Gray-coded E reaches the sideband domain
entry of another epoch dropped    The framer discards the head of the credit FIFO
frame sent                        Once the training body has crossed since the last
                                  reset, a normal frame when the first-frame rule
                                  allows it and a training frame otherwise
frame arrives                     Dropped if no sync follows it, otherwise
                                  acknowledge, NAK and credit update applied, or
                                  a training frame handled
frame dropped for its CRC         The frame is lost
reset of either sideband domain   ``sb_rst_n`` of ``mc_top_rx`` clears the framer
                                  and its crossings, and either cuts a frame,
                                  whose head carries any acknowledge and credit
                                  update, or leaves the last frame on the wire
                                  without a following sync. ``sb_rx_rst_n`` of
                                  ``mc_top_tx`` loses the frames in flight
================================= =================================================

No frame is sent after a reset of either sideband domain until the training
body has crossed again. A frame is then normal when the sampled acknowledge is
ready, train_en is low in the sideband domain, and the credit FIFO has
delivered an entry since the last reset or holds one now. It carries the
sampled acknowledge, the NAK flag when a NAK has crossed, and the entry at the
head of the credit FIFO. A training frame carries a ready exchange message
while ``mc_top_rx`` is active and a training message otherwise. The model
keeps the zero body that a reset leaves in the body register, so that a frame
sent without the rule shows as one.

2. Checks
=========

The checks are listed below. A counter leaving its range is also an error.

======================================== ==================================================
Check                                    Meaning
======================================== ==================================================
acknowledge ahead of delivery            Every acknowledge that ``mc_replay`` accepts lies
                                         between A and the receiver's E
acknowledge outside the window           While both sides are in one epoch no acknowledge
                                         falls outside A to N
acknowledge from before the              An acknowledge that ``mc_replay`` accepts was
initialization                           sampled in its own epoch
NAK acted on twice                       ``mc_replay`` starts go-back-N at most once per NAK
                                         taken by the framer
NAK sent in more than one frame          A NAK that is lost (dropped frame, reset,
                                         transmitter in training) was in exactly one frame
stale limit accepted after               No credit update taken before an initialization
initialization                           reaches ``mc_txcred`` after it
accepted limit moves backward            No update reaches ``mc_txcred`` after a later
                                         update of its channel
active transmitter retrains on a zero    No training frame with a zero body reaches an
body                                     active ``mc_top_tx``. The core of ``mc_top_rx`` is
                                         never reset here, so a zero body can only come
                                         from a sideband reset, which must not retrain
only delivered flits are released        (E - A) <= (N - A) while both are active in one
                                         epoch
link makes progress (liveness)           From every state a state is reachable in which
                                         both sides are active in one epoch, train_en is
                                         low and every flit is delivered and acknowledged
======================================== ==================================================

The liveness property is the deadlock check. A state from which the link
cannot return to full progress fails it, even while rules remain enabled.

Limit values are not modelled. Within an epoch L only rises, so an update that
carries a limit lower than one already accepted must have been taken earlier.
Each update carries a ghost flag that is cleared when a later update of its
channel is accepted, and an update of an earlier epoch is counted as accepted
whatever its value, because at the full size most old limits pass the
acceptance compare.

3. Sizes and Results
====================

The model runs at the sizes below.

=================================== ===============
Parameter                           Value
=================================== ===============
Sequence modulus                    4
Duplicate boundary                  2
Window                              1 flit
Channels of the credit updates      1
Data flits in flight                1
Frames in flight                    1
Initializations                     1
Sideband resets, either side        1
=================================== ===============

The result of ``make model`` is given below, with the cover points that show
the cases of interest are reached.

============================================= ================================
Run                                           Result
============================================= ================================
``make model``, sideband model                No error found, 248,721 states,
                                              1,776,592 rules fired, 5 s
Cover: training frame reaches an active       Hit 14,896 times
transmitter
Cover: framer waits for the training body     Hit 1,752 times
after a reset
Cover: update of the previous epoch waits at  Hit 11,934 times
the framer
Cover: cut frame reaches mc_sbfc_rx of an     Hit 40,880 times
active transmitter
Cover: NAK frame on the wire while the        Hit 29,003 times
transmitter trains
============================================= ================================

The run took 10 s of wall time on the shared machine, compilation included.

4. Decisions
============

The following choices were made in writing the model. The first five are
assumptions about timing that the chapters give as cycle counts, and the model
fixes only their order.

#. A sample of the Gray-coded acknowledge is a value E held. The sample that
   follows the jump at ``link.init`` may be any value.
#. ``link.init`` of ``mc_top_rx`` happens while train_en is high in the
   sideband domain, because training lasts far longer than a synchronizer.
#. train_en falls only after the epoch bit has crossed and the acknowledge
   has been sampled after the jump, because the 32 cycles after active exceed
   both crossings.
#. After a reset of its own domain the framer sends no frame before its
   synchronizers have reloaded, because its first frame starts eight cycles
   after the reset.
#. ``mc_sbfc_rx`` passes frames in order, and a tx sideband reset loses every
   frame in flight.
#. The head of a frame cut by a reset of the ``mc_top_rx`` sideband domain may
   carry any acknowledge and an update of the one channel. That update is
   marked as older than every update accepted, because its limit is a
   truncated value.
#. The training handshake is reduced to its result. ``mc_top_tx`` goes active
   on a normal frame once it has seen a ready exchange frame in this round and
   ``mc_top_rx`` is active with its own initialization done. It initializes
   when a request was made in this round and resumes from A otherwise. The
   link protocol model checks the handshake itself.
#. ``mc_top_tx`` ignores normal frames while it trains, and the frame that
   completes its handshake is not applied. A NAK in such a frame is lost and
   the NAK timer covers it.
#. An active ``mc_top_tx`` that receives a training frame other than a ready
   exchange frame retrains, as the training chapter states (section 11.4).
#. Every sequence number is rotated so that A reads zero. Both sides
   initialize to one common value in place of zero, which is the same up to
   rotation.

5. What the Model Leaves Out
============================

The model leaves out the following.

- Credit limit values, the pair of updates in one frame, and a second
  channel. Two channels at the committed sizes gave 550,000 states, and the
  liveness pass did not finish in five minutes. The pair order is checked by
  the credit pipeline model.
- A sequence modulus of 8 with a window of 2. This size was run with one
  channel and found no error in 1.57 million states, but its liveness pass did
  not finish in 400 s.
- Resets of either core, which retrain and initialize the link and are
  covered by the link protocol model, and more than one sideband reset.
- The frame cadence, the lags of the crossings and the depth of the frame
  FIFO, of which only the order is modelled.
- The requirement of two consecutive normal frames before ``mc_top_tx`` goes
  active. The model needs one, which only allows more behaviours.
- Idle flits that reveal a lost tail, the replay count and its limit, and the
  timing of the NAK and replay timers, which expire at any time.

6. Findings
===========

6.1 Seeded faults
-----------------

Each fault below was put into a copy of the committed model and run. The
table gives the outcome and the test that covers the fault in the RTL.

========================================== ==================================== ==================================
Fault                                      Outcome                              Test
========================================== ==================================== ==================================
Binary acknowledge crossing: any sample    "acknowledge outside the window"     ``top_b.ack_crossing``, and
taken while E moves may tear               after 1,692 states                   ``unit.sbfc`` with
                                                                                ``MC_SYNC_JITTER``
NAK sent as a level in every normal frame  "NAK sent in more than one frame"    ``unit.sbfc`` (every NAK on the
while the NAK state is Sent                after 3,669 states                   wire exactly once)
Normal frame without a ready acknowledge   "acknowledge outside the window"     ``unit.sbfc`` (assertion
                                           after 51,204 states                  a_normal_ready)
Normal frame without the credit condition  No error (340,633 states)            none needed
of the first-frame rule
No drop of entries of another epoch        No error (301,462 states)            ``top_b.tx_reset_held``
Deframer keeps a frame that no sync        "accepted limit moves backward"      ``unit.sbfc`` (frames followed by
follows directly                           after 69 states                      idle beats),
                                                                                ``top_b.sb_reset_no_retrain``
train_en falls before the epoch bit has    No error (391,607 states)            ``top_b.tx_reset_held``
crossed
Frame sent before the training body has    "active transmitter retrains on a    ``unit.sbfc`` (framer core reset
crossed after a reset                      zero body" after 3,668 states        held past its sideband reset)
========================================== ==================================== ==================================

The torn sample after the jump at ``link.init`` is what the first-frame rule
protects against. Without the readiness of the acknowledge, a normal frame
carries it to a transmitter that has already initialized.

6.2 Rules that no property needs
--------------------------------

Three safeguards of the design are never needed at this level: the credit
condition of the first-frame rule, the framer's drop of credit entries of
another epoch, and the order of train_en and the epoch bit. An entry taken
before ``link.init`` leaves in the first normal frame after train_en falls, and
that frame is consumed by ``mc_top_tx`` while it completes its handshake, so
the old limit never reaches an active ``mc_txcred``. The safeguards are kept,
because they protect the case that the model does not cover: a transmitter
that applies the credit updates of the frames that complete its handshake.

6.3 Training body after a sideband reset
----------------------------------------

A reset of the sideband domain of ``mc_top_rx`` clears the crossing of the
training body. An earlier revision of ``mc_sbfc_tx`` kept sending training
frames after such a reset and relied on the body crossing a few sideband
cycles before the framer chose its first frame. Had the body been late, the
frame would have carried a zero body and an active ``mc_top_tx`` would have
retrained on it. The model reached that state.

The framer now leaves its frame slots empty until the body has crossed after
the reset (chapter Build B Sideband, section 3.2), and the rule "frame sent"
of the model needs the crossed body. The model then finds no zero body at an
active transmitter, and the cover of the framer waiting for the body shows
that the state before the crossing is reached. The seeded fault of section
6.1 removes the rule and fails the check "active transmitter retrains on a
zero body".

6.4 Frames cut by a sideband reset
----------------------------------

A reset of the sideband domain of ``mc_top_rx`` drives sync and data low in
the middle of a frame, so the rest of that frame reaches ``mc_top_tx`` as
zeros. The head can pass the CRC-8 by chance, as the Build B chapter states
(section 2.2), with any acknowledge and any truncated credit limit. The model
puts such a frame on the wire and reaches it at an active transmitter (cover
above). Only the rule that a frame is kept when the next sync follows it
directly protects ``mc_replay`` and ``mc_txcred`` from it. The seeded fault
of section 6.1 removes that rule and fails at once. The frame monitor of the
build B testbench applies the same rule. Without it,
``top_b.sb_reset_no_retrain`` takes such a frame as good with seeds 1 and 2,
although ``mc_sbfc_rx`` drops it.
