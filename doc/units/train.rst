========================
Link Training (mc_train)
========================

1. Design
=========

``mc_train`` brings the link up and keeps it up. It qualifies the receive
lanes, aligns and identifies them, chooses the width of each direction, runs
the exchange handshake of the chapter Link Protocol (section 6) and then holds
the link active until a retrain cause appears. A retrain keeps the protocol
state of every other unit, and the link comes back with ``link.resume``. After
a reset of either side both sides come back with ``link.init``.

The training logic of both builds is made of the shared modules below, and
the lanes are described in the chapter Lanes. The transmit half drives the
transmit lanes with training words while the link is not active. The receive
half reads the receive lanes through their registered lane view and their
deskewed training slots.

================== ==================================================================
Module             Contents
================== ==================================================================
mc_train_fsm       States of section 4, handshake flags of section 6.2, timers of
                   section 8, ``link`` and the events, the message sent
mc_train_receive   ``mc_lane_rx``, ``mc_train_disc``, messages read from training
                   slots, the peer training word of the round, the peer flit run,
                   round restarts and the lane retrain causes
mc_train_send      ``mc_lane_tx``, recorded peer ``exp`` and ``rx_lanes``, transmit
                   lane map and training words
================== ==================================================================

``mc_link_phy`` holds all three in build A. In build B, given in section 11,
``mc_link_phy_tx`` holds the state machine and the transmit half and reads the
messages from sideband frames, while ``mc_link_phy_rx`` holds the state
machine and the receive half and sends sideband frames. Each wrapper adds only
the rules in which its build differs. The state machine reports its state to
the halves in ``mc_train_view_t`` and takes the round progress and the peer
message in ``mc_train_round_t``, both in ``mc_lane_pkg``.

2. Ports of mc_link_phy
=======================

The wrapper has the ports below, besides ``clk`` and ``rst_n``.

============== ===== ============== ==================================================
Port           Dir   Type           Description
============== ===== ============== ==================================================
ctrl           in    mc_ctrl_t      Register settings
flit_valid     in    1              Flit from the framer
flit_ready     out   1              Flit accepted (lanes chapter, section 4.2)
flit           in    512            Flit
phy_tx_*       both                 PHY transmit (lanes chapter, section 2.1)
phy_rx_*       in                   PHY receive and ``phy_rx_ready``
rx_flit_valid  out   1              Flit to mc_rxchk, only while ``link.active``
rx_flit        out   512            Flit
exp_seq        in    10             E of mc_rxchk, sent in exchange words
retrain_req    in    1              Retrain request of mc_replay
init_hold      in    1              ``sweep_busy`` of mc_rxbuf, holds an owed
                                    initialization (section 6.4)
link           out   mc_link_ctl_t  Link control for every unit
status         out   mc_status_t    Link status for mc_csr
marker_err_evt out   1              Marker slot with a bad word, while active
retrain_evt    out   1              Retrain entered from the active state
timeout_evt    out   1              Training attempt timed out
link_up_evt    out   1              ``link.active`` rose
link_down_evt  out   1              ``link.active`` fell
============== ===== ============== ==================================================

3. Exchange Message
===================

Every training word carries the message below in bits 55:28. The word itself
is given in the chapter Lanes (section 3.1). All eight lanes of a column carry
the same message.

====== ======== ===================================================================
Bits   Field    Meaning
====== ======== ===================================================================
1:0    kind     0: training word, 1: exchange word, 2 and 3 reserved
9:2    rx_lanes Transmit lanes of the peer that this side receives in order
10     seen     Training word: this side has aligned on the peer and read a peer
                training word in this round
11     req      Initialization requested, from reset until a grant arrives
12     grant    A peer request was received and this side will initialize
13     ready    No own request, and a peer exchange word without request arrived
23:14  exp      E of this side, zero while an initialization is owed
27:24  reserved 0
====== ======== ===================================================================

A receiver uses ``seen`` only in training words and the other fields only in
exchange words. The fields hold the state of the cycle in which the word is
taken by the transmit lanes.

4. State Machine
================

The states are listed below with their code in ``status.state``.

============ ======== ====================================================================
State        Code     Behaviour
============ ======== ====================================================================
Reset        0        One cycle after reset
Wait PHY     1        Training words sent. Waits for the quiet time to end, for
                      ``phy_rx_ready`` and for block lock on at least two lanes
Discover     2        Training words sent. Lanes qualified, aligned and identified
Exchange     3        Exchange words sent. Handshake of section 6
Active       4        Flits sent and received
Retrain      5        One cycle on leaving the active state for a retrain. Discovery
                      that follows a retrain also reports 5
Down         6        Training words with ``seen`` clear. Entered when
                      ``ctrl.link_enable`` is low and after a timeout
============ ======== ====================================================================

A round starts on entering Discover. Its state (``seen``, the peer training
word, grant, the peer exchange word and the peer's readiness) is cleared, while the own request and
an owed initialization are kept until they are answered. A round restarts in
Discover when a training word with ``seen`` clear arrives in Exchange, and when
a lane in use loses lock or its deskew FIFO overflows.

Activation takes priority over a round restart. When the exchange completes
(section 6.2) in the cycle a restart is seen, the side goes to Start, the
round state is kept and discovery is not restarted, so the exchange word sent
in Start still reports ``ready``. If a lane fault caused the restart, the
fault is a retrain cause of section 7 once the side is active. If a training
word caused it, the peer keeps sending training words, and the next one
retrains the side in the same way. A deskew FIFO overflow is a one-cycle
pulse and would be lost by then. One seen in the completing cycle or in Start
is therefore held, and the side retrains in its first active cycle as if the
overflow had been seen there (section 7). Activation is not blocked, so the
handshake and the Start word are the same as without the overflow.

5. Discovery
============

Discovery is placed in ``mc_train_disc``, which the receive half
``mc_train_receive`` instantiates in ``mc_link_phy`` and, in build B,
``mc_link_phy_rx``. It holds the qualification counts, the step of
the round, the alignment request and the receive lane map. The state machine
of its parent steers it with the three controls below, of which at most one is
asserted in a cycle (an assertion checks it).

============== ================================================================
Control        Asserted when
============== ================================================================
restart        Discovery starts from qualification: on leaving Wait PHY, at a
               round restart in Discover or Exchange unless the side goes
               active in that cycle, and in Retrain. The lanes in use are
               released.
release_lanes  The lanes in use are released without a new round: the link is
               disabled or the attempt times out in Discover or Exchange, or
               the link is disabled while active.
advance        The steps below may proceed: Discover with no transition of
               higher priority in the cycle.
============== ================================================================

The lane-set count, the width rule of section 5.3, the transmit lane map, the
handshake update of section 6.2 and the state encoding are functions and types
of ``mc_lane_pkg``, shared by every training module.

5.1 Lane qualification
----------------------

A receive lane is healthy after 16 consecutive valid training words with block
lock. A word that is not a valid training word resets its count, and so does
lost lock. A word with valid low leaves it unchanged. The healthy set must
hold at least two lanes and stay unchanged for 64 cycles before alignment
starts.

5.2 Alignment and identification
--------------------------------

Alignment starts on the healthy set with a target column number 32 columns
ahead of the training word then held by the lowest healthy lane. It must
complete within 256 cycles, or qualification starts over. Each aligned lane
then reports the transmit lane of the peer in its training words. Two lanes
that report the same transmit lane make the round start qualification again.

5.3 Width
---------

Each direction picks its width from the set of transmit lanes that its
receiver has identified, as in the table below. The receiver reports that set
in ``rx_lanes``, so both ends of a direction derive the same width and lane
order.

================ ======= ==========================================================
Lanes received   Width   Logical lane k is carried by
================ ======= ==========================================================
8                x8      Transmit lane k
4 to 7           x4      The k-th lowest numbered transmit lane of the set
2 or 3           x2      The k-th lowest numbered transmit lane of the set
0 or 1           none    The link cannot go active, the attempt times out
================ ======= ==========================================================

The receiver uses the width from the end of discovery. The transmitter takes
its width from the ``rx_lanes`` field of the peer's exchange words when it
goes active. After identification only the lanes of the chosen width remain in
use, and discovery is done.

6. Exchange and Activation
==========================

6.1 Reading messages
--------------------

Messages are read from deskewed training slots (lanes chapter, section 5.3),
only after discovery is done and never in the quiet time. Because the active
side checks training slots in the same column stream, it sees the last words
of a round in the order in which it decided to go active, whatever the skew.

Alignment accepts exchange words as well as training words, so after a
retrain that keeps block lock it can complete on the last exchange words of
the peer's previous round. When the healthy lane set has not changed, the
settle time is already over and this takes about 35 cycles. The flag
``peer_train`` is set by any training word read in Discover or Exchange and is
cleared in every other state and at every round restart. Until it is set,
exchange words are discarded, because they can belong to an earlier round
(chapter Link Protocol, section 6.2), and the training words carry ``seen``
clear. ``seen`` is sent set only when discovery is done and ``peer_train`` is
set, which is the meaning that the chapter Link Protocol gives it (section
6.1).

In Discover, once discovery is done, a training word with ``seen`` set moves
the side to Exchange. An exchange word does the same once ``peer_train`` is
set, and is also applied at once. An active peer sends no training words, so
the training words that reach it after this side retrains carry ``seen``
clear, and the first of them retrains it.

6.2 Handshake
-------------

Each exchange word received is applied by the rules below, in this order,
which are those of the chapter Link Protocol (section 6.3).

1. ``grant`` set while the own request is held: the request, the peer's
   readiness and the recorded peer word are cleared.
2. ``req`` set: an initialization is owed, ``grant`` is sent from now on, and
   the recorded peer word and the peer's readiness are cleared.
3. ``req`` clear: ``grant`` is no longer sent, the peer's ``exp`` and
   ``rx_lanes`` are recorded, and ``ready`` set marks the peer ready.

In Exchange, eight consecutive flit slots whose header type is IDLE, DATA,
IDLE_NAK or DATA_NAK also mark the peer ready, provided the own request is
clear and a peer word without request has been recorded. The side goes active
when its own request is clear, a peer word without request is recorded, the
peer is ready and the recorded ``rx_lanes`` give a width other than none.
When an initialization is owed, ``init_hold`` must also be low (section 6.4).

6.3 link.init and link.resume
-----------------------------

The side goes from Exchange to Active through one cycle in which exactly one of
``link.init`` and ``link.resume`` is high and ``link.active`` is still low.
``link.active`` rises in the next cycle, together with ``link.tx_width``,
``link.rx_width`` and the transmit lane map, and ``link_up_evt`` pulses in
that cycle. ``link.init`` is chosen when an initialization is owed, which is
after reset and after a request of the peer was received. ``link.resume`` is
chosen otherwise, and ``link.peer_exp`` holds the peer's ``exp`` from that
cycle until the next activation. Each exchange word reports ``exp`` as zero
while an initialization is owed, because mc_rxchk zeroes E only at
``link.init``.

6.4 Initialization hold
-----------------------

After a ``link.init`` pulse the receive buffer closes the packets that were
open, one channel per cycle (chapter Receive buffer, section 5), and raises
``sweep_busy`` until it is done. That signal drives ``init_hold``. While it is
high, a side that owes an initialization does not go to Start. It keeps
applying the exchange words of section 6.2 and sending its own, and it goes
to Start in the first cycle in which the conditions of section 6.2 hold with
``init_hold`` low. A side that will resume is never held, so a retrain that
keeps protocol state is not delayed.

The hold is reached only when a second initialization is owed before the
sweep of the first is done. A reset peer stays quiet for 1,024 cycles
(section 8), so in practice this needs a sweep slowed by a buffer without
free cells. The peer may go active first. Its flits are not received until
this side is active, so they are recovered by the peer's replay, or its
replay limit retrains the link and the handshake runs again. The attempt
timer keeps running during the hold.

7. Leaving the Active State
===========================

A retrain starts in the cycle after any of the causes below is seen while
active. ``link.active`` falls, and ``retrain_evt`` and ``link_down_evt``
pulse.

- ``ctrl.retrain_req`` or ``retrain_req`` from mc_replay
- Block lock lost on a lane in use, or ``phy_rx_ready`` low
- A deskew FIFO overflow, including one held from the completing cycle of the
  exchange or from Start (section 4)
- ``marker_fail``, a lane at ``ctrl.marker_err_limit`` consecutive bad markers
- A training slot other than an exchange word with ``ready`` set and ``req``
  clear, which are the trailing words of the round just finished

When ``ctrl.link_enable`` falls the side goes to Down from any state, with
``link_down_evt`` if it was active, and stays there until the bit is set
again. Down sends training words with ``seen`` clear, so an active peer
retrains and then waits in Discover.

8. Timers
=========

The fixed timers are listed below. ``ctrl.train_timeout`` is the only
register-set timer.

==================== ========= =====================================================
Timer                Cycles    Use
==================== ========= =====================================================
Quiet time           1,024     From reset, received messages are ignored and
                               discovery does not start
Qualification run    16        Valid training words that make a lane healthy
Settle               64        Unchanged healthy set before alignment
Alignment            256       Limit for alignment
Attempt              Register  Cycles in Wait PHY, Discover and Exchange, set by
                               ``ctrl.train_timeout`` (65,536 after reset, 0
                               disables)
Hold after timeout   64        Time in Down after a timeout
==================== ========= =====================================================

When the attempt timer expires, ``timeout_evt`` pulses and the side spends the
hold time in Down before it tries again from Wait PHY. The own request and an
owed initialization survive the timeout.

The attempt timer takes its limit from ``ctrl.train_timeout`` in every cycle
that it is held at zero, outside Wait PHY, Discover and Exchange, and keeps it
until the attempt ends. A write of TRAIN_TIMEOUT during an attempt is
therefore used by the next attempt, and a limit of zero taken at the start
leaves that attempt without a timeout.

9. Status
=========

The status fields are given below.

============== ==============================================================
Field          Value
============== ==============================================================
state          Code of section 4
tx_width       Width used by the transmit lanes
rx_width       Width used by the receive lanes
tx_lanes       Own transmit lanes that the peer reports in ``rx_lanes``
rx_lanes       Own receive lanes found healthy and identified
rx_lane_map    Logical lane of physical receive lane i at bits 3i+2:3i, for
               the lanes in use, zero elsewhere
============== ==============================================================

10. Verification
================

The testbench ``tb_train`` (``make unit U=train``) joins two ``mc_link_phy``
instances through lane models with a fixed delay of 20 cycles plus up to 16
words of skew (reversed lanes one way and shuffled lanes the other), 3% valid
gaps per lane and the PHY not ready in 5% of cycles. From the last enable
step on, 76 cycles are added to every lane, which gives at least 96 cycles
each way as at the top level. Each end has a framer
stub that sends numbered flits and goes back to ``link.peer_exp`` on resume,
and a checker that accepts data flits strictly in sequence and checks their
contents. The test runs the steps below in one simulation and checks the
number of ``link.init`` and ``link.resume`` pulses on each end after each
step, that every resume point equals the peer's E, and that data flows both
ways afterwards.

========================================== ============================================
Step                                       Expected
========================================== ============================================
Both ends leave reset                      One init on each end, x8 both ways, B
                                           reports the reversed lane map
``ctrl.retrain_req`` on A                  One resume on each end
``retrain_req`` of replay on B             One resume on each end
Reset of B alone under traffic             One init on each end
Reset of A, A's exchange words damaged     One init on each end
(300 columns)
Reset of A, B's exchange words damaged     One init on each end
(300 columns)
Lane 2 from A to B loses lock              One resume on each end, A to B at x4,
                                           B to A at x8, lane sets reported
Lane restored, retrain from B              One resume on each end, x8 both ways
Markers on one lane from A to B damaged    Exactly 4 marker errors at B (the reset
                                           limit), then one resume on each end
Lanes 1, 3, 4, 6 and 7 from A to B lose    One resume on each end, A to B at x2 on
lock                                       lanes 0 and 2, B to A at x8
Lanes restored, retrain from A             One resume on each end, x8 both ways
``ctrl.link_enable`` low on A for 9,000    A in Down, B times out at least once, one
cycles, then high                          resume on each end
``ctrl.retrain_req`` on the end that went  One resume and one retrain on each end, link
active first, 13 to 50 cycles after the    still up 3,000 cycles later
other end, with that end's last exchange
words still on the lanes
``ctrl.retrain_req`` on A, then again 13,  Two resumes and two retrains on each end in
20, 30, 40 or 50 cycles after B goes       each of the five rounds, link still up
active, with B's last exchange words       2,000 cycles later
still on A's lanes
Exchange words sent with ``seen`` set,     One resume and one retrain on each end in
then ``ctrl.retrain_req`` on the end that  each of the nine rounds, no end in
went active first, 0, 8, 16, 24, 32, 42,   Exchange before a peer training word,
50, 58 or 66 cycles after the other end,   link still up 2,000 cycles later
mostly with that end's last exchange
words still on the lanes
========================================== ============================================

Besides the damaged markers, a marker error is allowed only in a marker slot
that the next column, a training column, follows. The peer's first training
column after a retrain falls in a marker slot in this way when its last flit
ends just before one (lanes chapter, section 5.3), and that error is counted
apart. No other marker error is allowed in the run.

In every step, each end checks that it sends a training word with ``seen``
set, enters Exchange or sends an exchange word only after a training word of
the peer (kind 0) has reached its receive lanes since the end was last active.
The state is read from ``status.state`` and the words from the lanes. An end
that sends ``seen`` on alignment alone fails this check in each of the two
steps that follow the enable step.

The same simulation drives a third ``mc_train_fsm`` alone (``tb_train_fsm``),
wired as in ``mc_link_phy``, with the round inputs set directly. It forces a
round restart in the cycle the exchange completes in three ways, each followed
by a retrain from the register: a grant with a ready peer word in Exchange
after reset, a peer word with ``ready`` taken in Discover after a retrain, and
the peer flit run marking the peer ready in Exchange. In each case the state
must be Start for one cycle with exactly one of ``link.init`` and
``link.resume`` as section 6.3 gives it, the Start word must carry ``ready``
set and ``req`` and ``grant`` clear, and Active must follow. A restart alone
in Exchange must return to Discover and clear the recorded peer word. With
the restart applied to the round state in that cycle, as it was before, the
first case fails on the Start word (``ready`` clear), and with that check
removed ``a_no_active_with_request`` fires one cycle later.

The same test then holds ``init_hold`` high through two more retrains. The
first ends in a resume, which must go to Start at once. In the second, a peer
word with ``req`` set makes an initialization owed, and a word without
request then completes the exchange. The side must stay in Exchange for six
cycles with ``go_active`` and ``link.init`` low and ``ready`` set in its
words, and go to Start with ``link.init`` in the cycle after ``init_hold``
falls. A state machine without the hold fails this step, in Start where
Exchange is expected.

The same test then puts ``align_err`` in the completing cycle of an exchange,
together with the round restart that ``mc_train_receive`` raises with it, and
in a second round puts it in the Start cycle alone. In both cases the side
must go active as above, then enter Retrain in the next cycle with
``retrain_evt`` and ``link_down_evt`` and no other cause present, and return
to Discover. A clean activation that follows must stay active for four
cycles without ``retrain_evt``. The state machine without the held overflow
fails the first case (Active where Retrain is expected), and holding only the
completing cycle fails the second.

The last steps of ``tb_train_fsm`` write ``ctrl.train_timeout`` during an
attempt in Wait PHY, which is started by taking ``ctrl.link_enable`` low for
one cycle. The steps are listed below, with the cycles from the first cycle
of the attempt to ``timeout_evt``. The check allows two cycles past the limit
for the registered event.

============= =============== ============== ===================
Limit taken   Write           Timeout        Next attempt
============= =============== ============== ===================
40            10 at cycle 20  40 to 42       10 to 12
20            60 at cycle 10  20 to 22       60 to 62
============= =============== ============== ===================

A state machine that compares the timer with the live register times out
after 21 and 61 cycles and fails both steps.

The test ran on seeds 1 to 12 and passed on each. It does not reorder or hold back messages, so the rules that only
matter for stale words after a reset (the quiet time and the order of the
handshake rules) are covered by the protocol model alone.

11. Build B
===========

11.1 Structure
--------------

In build B the two ends of the handshake sit in different tops, and each
direction of the handshake uses its own medium. ``mc_link_phy_tx`` in
``mc_top_tx`` sends training and exchange words on the lanes and reads the
receiver's messages from sideband training frames. ``mc_link_phy_rx`` in
``mc_top_rx`` discovers the lanes as in section 5 and sends its messages in
sideband training frames. Both run the state machine ``mc_train_fsm`` of
section 4 with their own round rules, and the handshake of section 6.2.

11.2 Ports
----------

``mc_link_phy_tx`` has the ports below, besides ``clk`` and ``rst_n``.

=============== ===== ============== ==================================================
Port            Dir   Type           Description
=============== ===== ============== ==================================================
ctrl            in    mc_ctrl_t      Register settings
flit_valid      in    1              Flit from the framer
flit_ready      out   1              Flit accepted
flit            in    512            Flit
phy_tx_*        both                 PHY transmit
sb_train_valid  in    1              Good training frame from mc_sbfc_rx, one cycle
sb_train        in    mc_sb_train_t  Its body
sb_normal_valid in    1              Good normal frame from mc_sbfc_rx, one cycle
retrain_req     in    1              Retrain request of mc_replay
link            out   mc_link_ctl_t  Link control, ``rx_width`` is none
status          out   mc_status_t    Link status, receive fields zero
retrain_evt     out   1              As in build A
timeout_evt     out   1              As in build A
link_up_evt     out   1              As in build A
link_down_evt   out   1              As in build A
=============== ===== ============== ==================================================

``mc_link_phy_rx`` has the ports below, besides ``clk`` and ``rst_n``.

=============== ===== ============== ==================================================
Port            Dir   Type           Description
=============== ===== ============== ==================================================
ctrl            in    mc_ctrl_t      Register settings
phy_rx_*        in                   PHY receive and ``phy_rx_ready``
rx_flit_valid   out   1              Flit to mc_rxchk, only while ``link.active``
rx_flit         out   512            Flit
sb_train_en     out   1              Level: send training frames
sb_train        out   mc_sb_train_t  Body of the training frames
exp_seq         in    10             E of mc_rxchk
init_hold       in    1              ``sweep_busy`` of mc_rxbuf (section 6.4), low
                                     when left unconnected
link            out   mc_link_ctl_t  Link control, ``tx_width`` is none
status          out   mc_status_t    Link status, transmit fields zero
marker_err_evt  out   1              As in build A
retrain_evt     out   1              As in build A
timeout_evt     out   1              As in build A
link_up_evt     out   1              As in build A
link_down_evt   out   1              As in build A
=============== ===== ============== ==================================================

11.3 Training frame body
------------------------

A sideband frame of type 0x8 carries the receiver's message in its body
(``mc_sb_train_t``), with the field layout of the message of section 3. The
table below gives the frame bits.

====== ======== ===================================================================
Bits   Field    Meaning
====== ======== ===================================================================
5:4    kind     0: training frame, 1: exchange frame, 2 and 3 reserved
13:6   rx_lanes Transmit lanes of mc_top_tx that mc_top_rx receives in order
14     seen     Training frame: mc_top_rx has aligned on the lanes and read a
                training word of mc_top_tx in this round
15     req      Initialization requested, from reset until a grant arrives
16     grant    A request of mc_top_tx was received
17     ready    No own request, and an exchange word without request arrived
27:18  exp      E of mc_top_rx, zero while an initialization is owed
55:28  reserved 0
====== ======== ===================================================================

A frame carries the message of a cycle a few sideband cycles before it
starts, because the body crosses into the sideband domain through a
handshake (chapter Build B Sideband, section 3). Every field is repeated in
every frame until it changes, so a frame lost to a CRC error only delays the
handshake.

11.4 Transmitting end
---------------------

The transmitting end sends training and exchange words on every lane as in
build A, with ``rx_lanes`` and ``exp`` zero, because it receives no lanes. The
receiving end ignores those two fields. Its states differ from section 4 as below.

- Wait PHY ends when the quiet time is over. The transmitting end has no
  receive lanes to wait for.
- In Discover, the first good training frame (kind 0) of the round marks the
  sideband as found, and ``seen`` is sent set from then on. A later training
  frame with ``seen`` set, or an exchange frame, moves the side to Exchange, and
  an exchange frame is also applied at once. Exchange frames that arrive
  before the first training frame of the round are discarded.
- In Exchange, a training frame with ``seen`` clear starts a new round. That
  frame counts as the first of the new round, so the side returns to Discover
  with the sideband already found.
- The handshake rules of section 6.2 apply to exchange frames. Two consecutive
  good normal frames mark the peer ready, in place of the eight flit slots of
  build A, provided the own request is clear and a frame without request has
  been recorded.
- The side goes active when its own request is clear, a frame without
  request is recorded, the peer is ready and the recorded ``rx_lanes`` give a
  width other than none. The lane map and width follow section 5.3.
- While active, a training frame other than an exchange frame with ``ready``
  set and ``req`` clear starts a retrain. A training frame that retrains an
  active side does not count as the first of its new round. The other retrain
  causes are ``ctrl.retrain_req`` and ``retrain_req`` of mc_replay.

On ``link.resume`` the side sets ``link.peer_exp`` to the ``exp`` of the last
exchange frame without request, and mc_replay resumes with go-back-N from it.

11.5 Receiving end
------------------

The receiving end qualifies, aligns and identifies the lanes as in section 5 and
reads the transmitter's messages from the deskewed training slots as in
section 6.1. It sends its own message in training frames. ``sb_train_en`` is
high in every state but Active, and stays high for 32 cycles after the side
goes active, so that the acknowledge synchronizer of the sideband framer holds
E, which jumps to zero at ``link.init``, before the first normal frame. During
those 32 cycles the frames carry an exchange message with ``ready`` set and
``req`` and ``grant`` clear, which an active peer ignores.

The receiving end goes active when its own request is clear, an exchange word
without request is recorded and the peer is ready, as in section 6.2. It
picks its width from its own identified lanes and does not wait for a lane set
from the peer. Eight consecutive flit slots mark the peer ready as in build A.
Its retrain causes are those of section 7, less ``retrain_req``, which has no
source in ``mc_top_rx``.

11.6 Verification
-----------------

The testbench ``tb_trainb`` (``make unit U=trainb``) joins ``mc_link_phy_tx``
and ``mc_link_phy_rx`` through the lane model of ``tb_train`` (20 cycles plus up
to 16 words of skew, reversed lanes, 3% valid gaps) and a sideband model that
samples ``sb_train_en`` and ``sb_train`` once per frame (21 or 22 cycles) and
delivers the frame 34 cycles later, or drops it on request. On request it also
delivers each training frame with a reserved kind in place of kind 0 and with
``seen`` set. A reset of the transmitting end clears the frames in flight.
The transmitting end has a framer stub that sends numbered flits once a normal
frame has arrived and goes back to ``link.peer_exp`` on resume, and the
receiving end a checker that accepts data flits strictly in sequence. The
steps below run in one simulation, and after each the number of ``link.init``
and ``link.resume`` pulses at each end is checked, as are the resume point and
the flow of data.

============================================ ============================================
Step                                         Expected
============================================ ============================================
Both ends leave reset                        One init at each end, x8, reversed lane map
``ctrl.retrain_req`` at either end, and      One resume at each end, each time
``retrain_req`` of replay
Sideband frames dropped for 400 cycles       No retrain
while active
Reset of either end alone under traffic      One init at each end
Reset of the transmitter, its exchange       One init at each end
words damaged (300 columns)
Reset of the receiver, frames dropped for    One init at each end
3,000 cycles
Lane 2 loses lock, then restored and         One resume at each end each time, x4 with
retrained                                    lanes 0xDF received, then x8
Markers damaged on one lane                  One resume at each end
Lanes 1, 3, 4, 6 and 7 lose lock, then       One resume at each end each time, x2 on
restored and retrained                       lanes 0 and 2, then x8
``ctrl.link_enable`` low at either end for   The other end times out, then one resume
9,000 cycles                                 at each end
============================================ ============================================

The last steps add 76 cycles to the lanes, as in ``tb_train``, and are listed
below.

============================================ ============================================
Step                                         Expected
============================================ ============================================
Both ends reset, ``ctrl.retrain_req`` at the Link up, then no retrain for 5,000 cycles
transmitter 400 cycles later, the receiver
reset at cycle 921 and lane 5 without lock
from cycle 2,248 for 300 cycles
Lane 2 loses lock, and ``ctrl.retrain_req``  One resume and one retrain at each end,
at the receiver as soon as both ends are     link still up 3,000 cycles later
active again
Lane 2 restored and the transmitter's        In each round one resume and one retrain at
exchange words carried with ``seen`` set.    each end, x8, link still up 3,000 cycles
Eight rounds, each started by                later. Exchange words of the transmitter
``ctrl.retrain_req`` at alternate ends, with reach the receiving end 40 cycles or more
``ctrl.retrain_req`` at the receiver 1, 10,  after the request in at least four rounds
20, 30, 40, 50, 60 or 75 cycles after both
ends are active
Both ends reset, training frames delivered   The transmitter stays in Discover without
with kind 2 for 2,000 cycles                 a timeout and sends no exchange word and
                                             no training word with ``seen`` set, then
                                             one init at each end
``ctrl.retrain_req`` at the transmitter,     The transmitter stays in discovery (state
training frames delivered with kind 3 for    5) and sends no exchange word and no
2,000 cycles after it leaves the active      training word with ``seen`` set, then one
state                                        resume at each end
============================================ ============================================

In both steps with reserved kinds at least 40 such frames must be delivered.

In every step the receiving end checks that a training word of the
transmitting end has reached its receive lanes since it was last active
before it sends a training frame with ``seen`` set, sends an exchange frame or
enters Exchange. The flit payloads contain copies of a training word with
column count 3 and a zero message, which the check does not count. A
receiving end that sends ``seen`` on alignment alone fails this check in the
step in which lane 2 loses lock before the retrain at the receiver.

The test ran on seeds 1 to 8 and passed on each. The sideband model does not
corrupt single fields of a frame, because the CRC-8 of ``mc_sbfc_rx`` drops such
frames, and it does not model the lag of the body crossing. The two tops
together, with the real sideband, are tested by ``tb_topb`` (chapter Build B,
section 7).
