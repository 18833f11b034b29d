===================
Maratea-C2C Build B
===================

1. Design
=========

Build B splits the link controller into a transmit-only top, ``mc_top_tx``,
and a receive-only top, ``mc_top_rx``. The data lanes run from
``mc_top_tx`` to ``mc_top_rx``. Acknowledges, NAKs, credit updates and the
receiver's training messages run back on a sideband of four DDR data wires, a
forwarded clock and a sync wire at 125 MHz, driven by ``mc_top_rx``. Both tops
take ``CFG = mc_pkg::CFG_B``, which gives a replay buffer of 512 entries and a
window of 511 flits. The ports are given in the interface specification
(section 4) and the sideband frame in its section 4.3.

``mc_top_tx`` contains the transmit path ``mc_tx_path`` (``mc_txbuf``,
``mc_sched`` with ``mc_txcred``, ``mc_pack``, ``mc_replay`` and
``mc_pack_framer``), the transmit half of the lanes and training
(``mc_link_phy_tx``), the sideband deframer ``mc_sbfc_rx`` and ``mc_csr``.
``mc_top_rx`` contains the receive half of the lanes and training
(``mc_link_phy_rx``), the receive path ``mc_rx_path`` (``mc_rxchk``,
``mc_rxbuf`` and ``mc_credgen``), the sideband framer ``mc_sbfc_tx`` and
``mc_csr``. The two path modules are those of build A, and ``CFG.sideband``,
which is set in ``CFG_B``, selects the sideband return inside them. The units
behave as their chapters state, except where this chapter says otherwise.

The block diagram below shows the two tops. The scheduler and credit unit
(``sched/txcred``) belong to ``mc_tx_path`` and ``credgen`` to ``mc_rx_path``.

::

  mc_top_tx                                          mc_top_rx
              [--------- mc_tx_path ----------]                                  [ mc_rx_path ]
  AXI-S in -> txbuf -> pack -> replay -> framer -> lane tx ==lanes==> lane rx -> rxchk -> rxbuf -> AXI-S out
                ^                ^                  ^                   |          |        |
             sched/txcred <------+ ret          train_tx            train_rx    E, NAK   credgen
                ^                |                  ^                   |          |        |
                +------------ sbfc_rx <=========== sideband =========== sbfc_tx <--+--------+

2. Return Path
==============

2.1 Forward headers
-------------------

The forward link headers carry zero in the acknowledge and both credit
updates, because ``mc_pack_framer`` leaves those fields empty when
``CFG.sideband`` is set and ``mc_top_tx`` ties the header fill inputs of
``mc_tx_path`` to zero. ``mc_top_rx`` leaves the return that ``mc_rxchk``
extracts from them unused, and ``mc_rx_path`` does not pass their NAK flag to
``mc_credgen``. Flit types are IDLE and DATA only, because the transmitting
end never sends a NAK.

2.2 Sideband frames
-------------------

``mc_sbfc_tx`` sends one 64-bit frame every 64 ns, back to back. While
``mc_top_rx`` is not active, and for 32 core cycles after it goes active, it
sends training frames (type 0x8) that carry its exchange message. Otherwise it
sends normal frames. Each normal frame carries the receiver's next expected
sequence E as the acknowledge, the NAK flag and up to two credit updates
taken from ``mc_credgen``. The sideband chapter gives the framer and the
deframer in full.

``mc_sbfc_rx`` checks each frame and passes good ones to the core of
``mc_top_tx``. A good normal frame becomes one ``mc_ret_t`` with ``valid`` set,
which ``mc_replay`` reads for the acknowledge and NAK and ``mc_txcred`` reads
for the credits, exactly as a received header in build A. A good training
frame goes to ``mc_link_phy_tx``. A frame with a bad CRC-8 or an unknown type is
dropped and counted.

A frame also counts only when the sync of the next frame follows its eighth
cycle directly. Otherwise it is dropped and counted as a bad frame. The rule
is needed because a reset of the sideband domain of ``mc_top_rx`` drives sync
and data low in the middle of a frame, and the zero-padded head of the cut
frame can carry any acknowledge or credit update. Its CRC-8 matches with a
probability of about 1 in 256, or 1 in 16 when only the last edge is lost.
For example, a frame of type 0x3 cut after its third edge, with the NAK flag
clear and an acknowledge of 72 modulo 128, has a CRC-8 of zero. The framer
starts its first frame eight sideband cycles after its reset is released, so
a cut frame never has a direct successor. Every receiver of the frames,
testbench monitors included, must apply this rule, or such a frame releases
replay entries that have not been delivered or moves a credit limit back.

The rules below hold for the return path.

- The acknowledge crosses into the sideband domain Gray coded. It moves by at
  most one per core cycle, except at ``link.init``, and training frames are
  sent for 32 core cycles after that jump.
- Each NAK request of ``mc_rxchk`` crosses through a handshake and goes out in
  exactly one normal frame. ``nak_sent`` pulses when the request enters the
  handshake, which starts the NAK timer. A NAK lost with its frame is
  covered by the NAK timer and the replay timer.
- ``mc_replay`` ignores an acknowledge outside its window, as in build A.
- ``mc_credgen`` hands a pair of updates to the framer's crossing FIFO
  whenever that FIFO is empty, about once per frame, so a pair never waits
  behind another. The framer drops pairs taken before the last ``link.init``
  of ``mc_top_rx``, so that no limit of the old epoch reaches the new one.
- After a reset of either of its domains, ``mc_top_rx`` sends no frame at all
  until the training body has crossed into the sideband domain again, so a
  training frame never carries the zero body left by the reset. It sends no
  normal frame until, in addition, the acknowledge synchronizer holds a real
  value and the credit FIFO has supplied a pair of real updates. After
  training it waits for the synchronizer alone. The sideband chapter gives
  the rules (section 3.2), and training frames are sent in the meantime.
  The frame on the wire when a core reset of ``mc_top_rx`` begins is
  normally not followed by a sync, so ``mc_top_tx`` drops it and counts one
  ``crc_err`` (``COUNT[3]``). When the reset begins in the last two sideband
  cycles of a frame, the next frame has already been loaded and still
  starts with its sync, so ``mc_top_tx`` applies the frame on the wire.
- ``mc_credgen`` receives no peer NAK in build B, because a lost sideband
  frame is not reported back. Lost updates are repaired by the calendar slots
  alone.

3. Training
===========

Training follows the rules of build A (chapter Link Protocol, section 6),
with each direction of the handshake on its own medium. ``mc_top_tx`` sends
training and exchange words on every lane. ``mc_top_rx`` qualifies, aligns,
identifies and deskews those lanes as in build A and answers with training
frames on the sideband. The frame body (``mc_sb_train_t``) holds the exchange
message in the layout of the training word message. The training chapter
gives both halves (section 11).

The handshake is the request and acknowledge of build A. A side that leaves
reset requests initialization in every exchange message until the peer
grants it, and neither side goes active, nor sends a data flit of the new
epoch, while a request of either side is unanswered. A retrain keeps
sequence, acknowledge, replay and credit state, and ``mc_top_tx`` resumes with
go-back-N from the E that ``mc_top_rx`` reports in its exchange frames. The
width of the link is chosen by ``mc_top_rx`` from the lanes it identifies (x8,
x4 on the four lowest healthy lanes, x2 on the two lowest) and reported in
``rx_lanes``, from which ``mc_top_tx`` derives the same lane map.

The causes of a retrain at each top are listed below.

============ ================================================================
Top          Retrain causes while active
============ ================================================================
mc_top_tx    ``CTRL.RETRAIN``, the replay limit, and a good training frame
             other than an exchange frame with ``ready`` set and ``req``
             clear
mc_top_rx    ``CTRL.RETRAIN``, block lock lost on a lane in use,
             ``phy_rx_ready`` low, a deskew FIFO overflow, the marker error
             limit, and a training slot other than an exchange word with
             ``ready`` set and ``req`` clear
============ ================================================================

A loss of the sideband alone never starts a retrain directly. With no
acknowledge, ``mc_replay`` replays on its timer and, after ``REPLAY_LIMIT``
replays without progress, requests a retrain.

4. Resets
=========

Each top has a core domain (``rst_n``) and a sideband domain (``sb_rx_rst_n``
at ``mc_top_tx``, ``sb_rst_n`` at ``mc_top_rx``). Every reset is asserted
asynchronously and released through a two-stage synchronizer of its own
clock. A reset of either side of a clock crossing clears both sides of it.
The one exception to the asynchronous assertion is the core half of each
sideband crossing, which takes a sideband reset in through a two-stage
synchronizer of ``clk`` and enters reset at a clock edge. A sideband reset
alone therefore leaves every core register with a value it could have had at
a clock edge, and the core half keeps working for the two or three cycles
before it is cleared (Build B Sideband chapter, section 6).

The table below gives what a reset of each domain alone does.

======================= =================================================== ===================================================
Domain reset            Own top                                             Other domains and the peer
======================= =================================================== ===================================================
mc_top_tx core          Every unit returns to reset. Staged user data is    mc_top_rx sees training words while active, retrains
                        lost. The deframer's crossing FIFO is cleared.      and initializes with mc_top_tx (link.init at both).
                        Training words are sent from the second cycle after It aborts packets it holds in part (TUSER bit 1),
                        reset, and received frames are ignored for the      delivers complete ones, keeps each channel's window
                        1,024-cycle quiet time                              and drops credit pairs of the old epoch
mc_top_tx sideband      The deframer's input registers, frame assembly and  No effect on mc_top_rx. Frames sent during the reset
                        crossing FIFO return to reset. The core keeps       are lost. Acknowledges resume with the next good
                        running, with no acknowledge or credit arriving     frame, credits with the calendar, and a lost NAK
                        once the frames already in the FIFO are delivered.  with the NAK timer. A reset longer than the replay
                        ``ret`` keeps the acknowledge and credit limits of  timer times the replay limit leads to a retrain
                        the last frame delivered
mc_top_rx core          Every unit returns to reset. Packets held are lost. mc_top_tx sees no frame during the reset, then a
                        The framer's crossings are cleared, so it sends no  training frame while active, retrains and
                        frame until training supplies a message after the   initializes with mc_top_rx. Its replay buffer is
                        reset                                               emptied. Packets partly sent are lost at the
                                                                            receiver, packets not started are sent after
                                                                            initialization
mc_top_rx sideband      The framer returns to reset and its crossings are   As a sideband reset of mc_top_tx. The first normal
                        cleared. The forwarded clock keeps running, and     frame follows the rule of section 2.2
                        sync and data are low during the reset. The core
                        keeps running. A NAK or credit pair handed over
                        in the cycles before the core half is cleared is
                        lost, and the NAK timer and the calendar cover it
======================= =================================================== ===================================================

No port accepts a transfer while the logic behind it is in reset.
``s_axis_tready``, ``m_axis_tvalid``, ``phy_tx_valid``, ``pready`` and ``irq``
are low during a core reset and for the two cycles it takes to leave it, as
in build A. A transfer presented in the first cycle after ``rst_n`` rises is
held until the top leaves reset. The sideband inputs of ``mc_top_tx`` are
ignored during its sideband reset, and a frame cut by a reset is dropped as a
bad frame.

5. Registers
============

Each top has the register block of build A with the registers of its own half
only, as the Interface Specification gives in section 2.4. An access to a
register that its top lacks completes with ``pslverr``. ``STATUS`` shows the
fields of the top's own direction and reads zero in the others, and
``LANE_MAP`` reads zero at ``mc_top_tx``.

The events of the missing half never occur, and neither does nak_rx at
``mc_top_rx``. Three events change meaning, as the table below gives.

====== ============ ===============================================================
Event  Top          Meaning in build B
====== ============ ===============================================================
3      mc_top_tx    crc_err: sideband frame dropped for a bad CRC-8 or type
5      mc_top_rx    nak_tx: NAK request handed to the sideband
6      mc_top_tx    nak_rx: normal frame with the NAK flag received
====== ============ ===============================================================

6. Bounds
=========

The bounds below count core cycles of 3.0 ns and exclude the board's delay of
the sideband wires. They are computed from the design, using the worst-case
lags of the sideband chapter (section 7), and the smoke test ``tb_topb``
(``make unit U=topb``, seeds 1 and 2) measures those marked so. A measured
figure is the largest of both seeds. A frame lasts
64 ns, about 21.3 core cycles.

================================================ ========== ============================
Path                                             Computed   Measured (make unit U=topb)
================================================ ========== ============================
Receiver's E advances to its acknowledge at       70         65
mc_replay of mc_top_tx
NAK request of mc_rxchk to the NAK at mc_replay   70         65
Bad lane word at mc_top_rx to the NAK at          76         71
mc_replay
Credit pair taken by the framer to mc_txcred      70         58
Freed cell to its credit at mc_txcred, 8          181        not measured
channels pending, no repeat due
Same, during a boosted calendar sweep             202        not measured
================================================ ========== ============================

A NAK request is taken by the framer in the cycle it is raised, and the bad
lane word reaches ``mc_rxchk``'s decision 6 cycles after it enters the PHY
receive port. ``mc_credgen`` hands over one pair of updates per frame, because
the framer takes a new pair only when its FIFO is empty, and its update stage
adds 4 cycles. The slot rules of ``mc_credgen`` (its chapter, section 4) then fix
the number of takes, each up to one frame apart, before the eighth pending
channel leaves. It leaves within five takes, one of which may go to the
calendar, because a repeat in build B never goes ahead of the changed queue
and only fills a slot that the queue leaves empty. The boosted sweep after
``link.init`` or ``link.resume`` gives the calendar every second take, which
makes six takes.

A frame lost to a CRC error costs no acknowledge, because the next good
frame carries a later E. Its credit updates are repaired by the calendar,
which reaches every channel within 2,048 frames (131 us) under a full changed
queue and within 128 frames (8.2 us) on an idle one.

Build B's round trip is the forward lane delay D plus the acknowledge path
above (70 cycles), and the corrupted-flit stall is held to that round trip
plus 32 cycles. The stall is the NAK path from the bad lane word (76 cycles),
the replay start of ``mc_replay`` (12 cycles) and D, so D + 88 cycles against
a target of D + 102. With D at 96 cycles the test ``top_b.crc_stall`` measures
158 cycles against its target of 189 (verification chapter, section 6.3), and
``top_b.latency_idle`` measures the latency targets at 8 and 12 cycles.

The payload target of 92% is met in the throughput test (``top_b.throughput``,
seed 1, ``make top_b``), which measures 94.1%. Two changes brought it there
from 13.6%. The credit slot rules of build B (mc_credgen chapter, section 4.1)
no longer refill the changed queue at initialization or serve repeats ahead
of it, so a bulk channel that has freed cells is not held behind idle
channels. The scheduler counts the pack queue pops in the cycle they arrive
(mc_sched chapter), which lets the link carry more than 1.5 records a cycle.

The same target applies while two consumers are stalled
(``top_b.throughput_stalled``), and it is met there by the occupancy hold of
build B (Credit Rules chapter, section 3.5). A bulk channel
never runs out of credit when its window covers the cells it sends during one
credit loop plus those it frees while it waits for its next update. The
credit loop is the wire and PHY round trip of 192 cycles plus the 70 cycles
from the take to ``mc_txcred``, 262 cycles in all, and with the calendar in
one slot of 16 each of the 32 bulk channels is updated once every 364 cycles
(mc_credgen chapter, section 4.1). At the payload rate of 1.50 records per
cycle the 32 bulk channels therefore need a window of

  1.50 x (262 + 364) = 939 cells, or 29 cells per channel.

Under the receive share rule alone (Credit Rules chapter, section 3.2) the
pool outside the reservations holds 1,024 cells. The two stalled channels fill
first, while the bulk channels are idle, and each borrows while B is below
pool_free, stopping at about 341 borrowed cells. Their cells are never freed,
so the 32 bulk channels then borrow from the 342 cells left and stop at 10 or
11 cells each, which gives them

  32 x 4 + 332 = 460 cells, or about 14 cells per channel.

The staging buffer keeps the stalled channels to their share (Staging Buffer
chapter, section 5), so their remaining packets wait at the source and the
bulk channels are staged beside them. The receive buffer is then free to hold
each stalled channel to H borrowed cells, and the 32 bulk channels stop at
(1,024 - 2H) / 33 cells each, which gives them

  32 x 4 + 32 x (1,024 - 2H) / 33 cells.

This is 1,121 cells at H = 0, and it reaches the 939 cells needed while H is
at most 94. The occupancy hold stops a stalled channel with the default
reservation of 4 cells at H = 16, which gives the bulk channels about 1,090
cells. A bulk channel whose cells are read keeps few of them occupied and is
not held. The hold rule tried before stopped each stalled channel at about
146 borrowed cells, for 838 cells, below even the 905 cells of the shortest
interval.

With the hold, ``top_b.throughput_stalled`` measures 94.1% on seed 1 with each
stalled channel holding 20 cells (its reservation and 16 borrowed cells), and
``top_b.throughput`` stays at 94.1%.

The other term is the interval. The head order of the build B changed queue
(Credit Rules chapter, section 5.1) offers first the channels with the
largest returns when more than 8 are pending, so that each update carries as
many cells as it can. It cannot shorten the interval below 341 cycles, the
time the sideband needs to send 32 updates, so the window needed stays above
1.50 x (262 + 341) = 905 cells.

The results of the designs tried are listed below, measured by the build B
tests on seed 1.

===================================================== ======================= ==================
Design                                                throughput_stalled      throughput
===================================================== ======================= ==================
Share rule, arrival order                             58.7%                   94.1%
Hold rule and head order                              0.0%                    94.1%
Share rule and head order                             65.6%                   94.1%
Share rule, head order and staging share              69.5%                   94.1%
Occupancy hold, head order and staging share (kept)   94.1%                   94.1%
===================================================== ======================= ==================

7. Verification
===============

Build B is covered by two unit testbenches, listed below, and by the build B
top-level suite of the verification chapter (section 6), which joins both tops
through the lane model and a sideband model and checks them against the same
reference model as build A.

================ =================================================================
Test             Stimulus and checks
================ =================================================================
unit.trainb      ``mc_link_phy_tx`` and ``mc_link_phy_rx`` joined by the build A lane
                 model (20 cycles plus up to 16 words of skew, reversed lanes, 3%
                 valid gaps) and a frame-level sideband model (one frame every 21
                 or 22 cycles, 34 cycles of delay). Bring-up, retrain from each
                 register and from replay, 400 cycles of lost frames, a reset of each
                 end alone, resets with lost exchange words and lost frames, lane
                 loss to x4 and x2 and back, marker errors, and link disable at each
                 end. Checks the number of init and resume pulses at each end, the
                 resume point, widths, lane sets and in-order data. Seeds 1 to 8
unit.topb        ``mc_top_tx`` joined to ``mc_top_rx``, lanes straight through
                 with 24 cycles of delay, sideband wires straight through with a 2
                 ns clock delay and the sideband clock at an unrelated phase.
                 Random packets of 1 to 300 bytes on six channels with random
                 ``m_axis_tready``, checked against a model of the packets sent:
                 in order, exactly once and intact. No acknowledge reaching
                 ``mc_replay`` may lie ahead of the receiver's E, and every credit
                 pair reaching ``mc_txcred`` must have been taken by the framer.
                 Bring-up, a reset of each sideband domain in mid-traffic with no
                 packet lost, a 9,000-cycle reset of the sideband of mc_top_rx
                 that must cause a retrain (``COUNT[9]`` at mc_top_tx) with no
                 packet lost, three corrupted flits recovered by NAK and replay,
                 degrade to x4 and x2 and back to x8 through ``CTRL.RETRAIN`` with
                 no packet lost and the widths read from ``STATUS``, and a reset
                 of each core in mid-traffic with an APB read of ID in the first
                 cycle after it. Seeds 1 and 2
================ =================================================================

The rumur link model (``make model``) covers build A, and the sideband model
of the Build B Sideband Model chapter covers the return path of build B at
message level: the frame order, the order of the crossings, the epoch of the
credit FIFO, a reset of either sideband domain and the frame cut by a reset
of ``mc_top_rx``, and the wait of the framer for the training body after a
reset. Neither models the frame cadence, the settle time after ``link.init``,
credit values or a reset of a core domain. The statistics
and the acknowledge, NAK and credit-return bounds of build B are measured by
that suite (verification chapter, section 6.3).
