===============================
Maratea-C2C Top-Level Testbench
===============================

1. Structure
============

The top-level testbench (``tb_top``) joins two build A tops, A and B, through
a lane model. Every component is a plain SystemVerilog class in ``tb_pkg``.
The testbench is cycle based: at each rising clock edge it samples every
output of both tops, steps the classes in a fixed order and drives the inputs
for the next cycle with nonblocking assignments. Test sequences run in
``tb_top`` and wait on the falling edge, so knob changes never race the step.

The classes are listed in the table below.

==================== ==========================================================
Class                Role
==================== ==========================================================
``tb_packet``        User packet: channel, class, length and data bytes
``tb_axis_source``   AXI4-Stream driver with per-channel queues, urgent queue,
                     random gaps and optional respect of ``tx_chan_ready``.
                     In interleave mode it chooses every beat anew, from the
                     next channel in order or, when set to stay, from the same
                     channel while that channel's bit allows. A channel whose
                     bit is low therefore never holds the others. A packet for a channel the DUT does not have
                     fails the test when it is queued
``tb_axis_sink``     AXI4-Stream monitor with random ``m_axis_tready`` and
                     per-channel ready modes (ready, random, stalled)
``tb_apb_driver``    APB4 master with queued requests
``tb_lane_model``    One direction of the link: delay, skew, lane order, valid
                     gaps, lane loss, bit errors, and the PHY lock and ready
``tb_wire_monitor``  Decoder and protocol checker on one transmit port
``tb_link_model``    Transaction-level model of the link and scoreboard
``tb_env``           Owns all of the above and the watchdog
==================== ==========================================================

1.1 Lane and PHY model
----------------------

Each direction has its own lane model. A word that leaves ``phy_tx_data`` in
cycle t, while ``phy_tx_valid`` and ``phy_tx_ready`` are high, appears on the
peer's ``phy_rx_data`` in cycle t + 96 + skew of its lane. The 192-cycle round
trip is therefore the default. Skew is drawn per lane from 0 to 16 words, and
the lane order can be reversed. A valid gap holds a lane's word for one cycle
and is only inserted while the lane's total delay stays within 16 words of
skew. Block lock rises per lane some 20 cycles after start. A killed lane
drops lock and valid and carries random data, and a restored lane takes lock
again at once.

A test can also have a lane model set ``seen`` in every exchange word it
carries, with the check field made good again. This stands for a peer that
sends the bit in exchange words, where a receiver must ignore it. The words
are changed before any bit error is applied.

Bit errors are applied after the wire monitor, which tells the lane model the
role of every column (training, marker or flit) and, for a flit, its header and
the layout of its words on the lanes. Any bit of any flit word can be hit,
header and CRC included, and the model finds the column and physical lane that
carry that word at every width. The hits a test can request are listed below.
Each hit flips one bit unless stated otherwise, and the bit and flit word are
either given or drawn at random.

========================= =====================================================
Hit                       Flit or column
========================= =====================================================
Sequence                  The data flit with a given sequence number, on its
                          first transmission
Idle                      The next idle flits
Training type             The next data flits, with ``FT_TRAIN`` written into
                          the type field
Training word             The next data flits, with flit word 0 replaced by a
                          valid training word (pattern, lane and check field)
Credit update             The next flit whose header carries a new limit for a
                          given channel, and optionally the next flits that
                          carry the same limit again
Every data flit           Every data flit, new or replayed, while set
Every flit                Every flit, data or idle, while set
Marker                    The next marker columns, on a given or random logical
                          lane
Random                    One bit of one lane in use, in flit columns, with a
                          mean interval in columns set by the test
========================= =====================================================

1.2 Wire monitor
----------------

The wire monitor decodes every column on a transmit port at x8, x4 and x2.
While the link is not active, a column whose physical lane 0 holds
``FT_TRAIN`` in bits 3:0 is a training word. The first other column opens a
stream, and the monitor then takes the lane layout from the first flit. It
tries the layout that the training chapter gives for the lanes the lane model
has not killed (x8 on all lanes, x4 on the four lowest, x2 on the two lowest),
and then the other widths, and keeps the one whose flit has a good CRC and
type. A first flit that decodes at no width fails the test. In the active
state a column at a flit-slot boundary whose logical lane 0 word holds
``FT_TRAIN`` is a marker (pattern 0x3C9) or a training word. Two training
columns take the link out of the active state, and the next flit starts a new
epoch when its sender owes an initialization or resumes the old epoch
otherwise. A sender owes one from its own reset, or from an exchange word that
it sends with ``req`` or ``grant`` set, until it next goes active. These are
the rounds that end in ``link.init`` in the training chapter.

After a resume the first flit is the one left in the replay output register
when the link went down, and it may be ahead of flits that were lost in the
framer and lanes. The monitor accepts that one flit up to 8 ahead of the next
sequence, counts it, and checks its payload against the copy that the replay
brings later.

At x4 and x2 a flit spans several columns, and a reset of the sender can cut
one after its first column. The monitor therefore starts a new flit slot
whenever the sending instance is in reset. The checks on every column and
flit are listed below.

===================== =========================================================
Check                 Rule
===================== =========================================================
CRC                   Bits 511:480 equal zlib ``crc32`` of bytes 0 to 59, computed
                      over DPI-C
Type                  Idle, data, idle NAK or data NAK
Idle sequence         Equals the next sequence to be assigned
Data sequence         The next sequence (new flit) or one of the last 256 (replay)
Replay                A replayed payload equals the original payload of its
                      sequence
Acknowledge           Never moves back and never passes the peer's next
                      sequence
Limit                 A limit sent for a channel never moves back in an epoch
Credit                Every record, and every release count, fits the limit the
                      transmitter can have accepted
Records               No header straddles two flits, at most two records end in
                      one flit, every non-final record holds 32 bytes
Markers               Exactly 4,096 flit slots after activation or the last
                      marker, the marker word of each logical lane as the lanes
                      chapter gives it, with its CRC-8 check field
Unused lanes          Physical lanes outside the layout carry zero in data mode
Packets               Records rebuild the accepted packets of each channel in
                      order, with their class and data
===================== =========================================================

Acknowledges and credits are checked only while neither sender owes an
initialization. Both sides initialize in one handshake and neither goes
active while a request is unanswered, so the current epochs of the two
directions then belong to the same handshake. Their epoch counts need not
match, because a reset that comes before one direction has started its epoch
leaves that epoch out of its count but not out of the other's. Each monitor
counts the acknowledge and credit checks made since the last reset of either
instance.

The accepted limit follows the transmitter's window, so an update still behind
zero after a one-sided reset is ignored as ``mc_txcred`` ignores it. Limits are
taken from the peer's transmit port, which is earlier than the transmitter
sees them, so the credit check can only be too lenient, never too strict.

1.3 Reference model and scoreboard
----------------------------------

The model keeps, per direction and channel, the packets accepted at the
source in acceptance order. A packet enters the model when its first beat is
accepted and is complete when its last beat is accepted. Every packet leaving
``m_axis`` must equal the head of its channel's queue in length, data and
class, and is removed from it. Delivery is therefore checked in order and
exactly once.

A reset changes the predictions as follows:

- Packets of the reset instance that its peer had acknowledged in full
  (their last record is in a flit below the peer's acknowledge) must still be
  delivered complete. Its other packets may be delivered, aborted or lost.
- Packets of the other instance whose first record was sent before the
  initialization may be delivered, aborted or lost. Packets not started are
  sent in the new epoch and must be delivered.
- A packet cut short at the source by the reset can only be aborted or lost.

A packet that may be lost is skipped when a later packet of its channel
arrives. An aborted delivery (``m_axis_tuser[1]``) must match the head of a
packet that may be aborted. Packets that must be delivered are never skipped.

1.4 Output rules
----------------

The sink checks, for every beat: TKEEP all ones on non-final beats and
contiguous from byte 0 on the final beat, a class bit constant within a
packet, a beat held stable while ``m_axis_tready`` is low, and at most three
beats of a channel after its ``rx_chan_ready`` bit falls, the bound that the
interface specification gives with an output queue of three beats.

1.5 Watchdog and end of test
----------------------------

The watchdog fails a test after 100,000 cycles without an accepted or
delivered beat while traffic is pending. A test waits at most 400,000 cycles
for its traffic to drain. At the end every packet that must be delivered has
been delivered, no output packet is left open, and ``COUNT[10]`` (rec_drop)
reads zero on both instances. The test then prints a line starting with
``TEST PASSED``.

2. Running
==========

``make top BUILD=<dir>`` builds the testbench into ``<dir>/top/Vtb``. A test
runs as ``Vtb +verilator+rand+reset+2 +verilator+seed+N +TEST=<name> +seed=N``.
The tests and their seeds are listed in ``dv/tests/top_tests.txt`` and run by
``make test``. Each measured figure is printed as
``MEASURE <name> <value> <unit> target <target>``, and a missed target fails
the test. A figure that the specification gives no target for is printed with
``target none``.

3. Tests
========

The tests are listed in the table below. Every test also runs every check of
section 1.

====================== ===============================================================
Test                   Stimulus and checks
====================== ===============================================================
bringup                Reset of both tops to active at x8. ID, VERSION, widths.
                       3,000 idle cycles with idle flits only, no CRC error, no
                       retrain
single_packet          One packet each way, bulk and latency class
random_traffic         Packets of 1 to 1,024 bytes on 24 channels each way, 20 %
                       latency class, random skew, reversed lanes, valid gaps, source
                       gaps, one source ignoring ``tx_chan_ready``, random
                       ``m_axis_tready``, random and stalled channel readies
mixed_class            Alternating latency and bulk packets on channel 7 while 16 bulk
                       channels saturate both directions (per-channel order)
wrap                   Over 4,096 records on one channel and over 2,048 data flits, so
                       sequence numbers wrap twice and the channel's credit counters
                       wrap. The wraps are checked to have happened
pool_exhaust           Packets of 1 to 8 bytes on 200 channels whose consumers are
                       stalled. The sum of accepted limits must reach the pool and
                       never exceed 2,048 cells
reset_mid_a            Reset of A alone under traffic both ways. An APB read of ID and
                       an AXI beat are presented in the first cycle after
                       ``rst_n`` rises. The read must return the ID and the packet
                       must be delivered
reset_mid_b            The same with B reset
reset_stalled          B's consumer of channel 20 stalled with about 500 cells held,
                       then A reset. Every held packet acknowledged before the reset
                       must be delivered after the stall ends
lane_kill              A reset, then lane 5 of A to B killed once B reaches the
                       exchange. The link must come up narrower than x8 in that
                       direction and deliver all new traffic
crc_first              The first data flit after bring-up is corrupted. Replay and
                       ``crc_err`` must be seen and all traffic delivered
crc_wrap               The first data flit after a sequence wrap is corrupted
idle_errors            Twelve corrupted idle flits each way on an idle link.
                       ``crc_err`` must count exactly twelve, with no retrain
latency_idle           Targets of section 4, rows 1 and 2
latency_bulk           Target of section 4, row 3. Three 64-byte latency-class
                       probes on channel 200 each way on an idle link, then ten each
                       way while 3,000 packets of 256 bytes on 16 bulk channels
                       saturate both directions. The transmit and the receive figure
                       are each compared with the idle figure of the same direction
credit_return          Target of section 4, row 4
throughput             Target of section 4, row 5
crc_stall              One data flit corrupted under steady traffic. The stall is
                       counted from the corrupted copy on B's receive lanes to the
                       replayed copy there, against the round trip plus 32 cycles
throughput_after_burst The throughput run after one channel ran alone at full rate
                       and then idled past RELEASE_IDLE, so that its credit returns
throughput_stalled     The throughput run while the consumers of two other channels
                       are stalled and hold what the share rule leaves them (about
                       345 cells each in build A)
header_errors          One bit of the header word of 8 idle and 8 data flits each way
                       (the four type bits first, then random bits). ``crc_err``
                       must count exactly 16 on each side, with at least 8 replays
                       and no retrain
train_type             Four data flits each way with ``FT_TRAIN`` in their type
                       field and four whose word 0 is a whole valid training word.
                       ``crc_err`` must count exactly 8, with no retrain
marker_errors          One bit of one marker word from A to B. ``marker_err`` must
                       count 1 with no retrain. Then, with ``MARKER_ERR_LIMIT`` of
                       2, the next two markers of logical lane 3 are hit, and B
                       must retrain and count 3
random_errors          Single-bit errors on any lane and bit of a flit, one per 1,500
                       columns on average each way, for 30,000 cycles of traffic on
                       64 channels, skew up to 16 words, gaps, reversed lanes.
                       ``crc_err`` must equal the errors applied (two in one flit
                       count once), with no retrain
degrade                Saturating traffic, skew up to 16 words, reversed lanes. Lane
                       2 of A to B is lost while packets are open on the wire (x4),
                       then lanes 1, 4, 6 and 7 (x2). After each loss the wire
                       monitor decodes the new width, STATUS shows the widths of
                       both sides and the lane sets, and every packet arrives
                       once, in order. The x2 phase lasts 17,000 cycles, so that
                       at least one marker is checked at x2
retrain_in_replay      A data flit of A to B is hit under load. Between 4 and 20
                       cycles after the first replayed flit leaves A, CTRL.RETRAIN
                       is written on A. The last data flit before training must be
                       a replayed one. CTRL reads 1 afterwards
retrain_in_replay_lane The same with lane 6 of A to B lost instead (x4 afterwards)
nak_last_credit        B gives channel 33 a window of one cell (``CHAN_RESV`` of 1
                       before the link comes up, ``SHARE_SHIFT`` of 15), so every
                       update of the channel is its last while A waits at zero
                       credit. In 8 of 16 rounds the flit that carries the update
                       is hit (data flits in the first half, idle flits in the
                       second). The channel's next record must leave A within the
                       corrupted-flit stall of 224 cycles, counted from the hit
                       flit's arrival at A
nak_last_credit_repeat The same with the repeat of the update hit too, so that only
                       the calendar can repair it. Bound 730 cycles (NAK path 10,
                       both wires 192, the 512-header calendar sweep after a NAK,
                       grant 16)
replay_limit           ``REPLAY_LIMIT`` of 3 on A, every data flit of A to B hit
                       until the link retrains, with both error logs, ``INT_STATUS``
                       and the counters cleared before the first hit. On A,
                       ``COUNT[8]`` must read 1, replays at least 4, retrains at
                       least 1, ``INT_STATUS`` bits 10 and 8 set, and ``irq`` high
                       with bit 10 enabled and low once it is cleared. B logs
                       CRC_ERR with the sequence of the first hit flit, and B's
                       first flit after the resume is idle. A receives only good
                       flits in order, so its ``ERR_LOG``, ``ERR_INFO`` and
                       ``seq_err`` read zero. MORE must equal the other logged
                       errors counted. After a clear, both logs read zero after
                       1,000 loaded cycles
replay_release_stall   ``REPLAY_TIMER`` of 300 on A and 32 bursts. In each, every
                       flit of B to A is hit for 450 cycles, so A's timer resends
                       flits that B holds, and then A's PHY ready is low for 32
                       cycles from a start swept from 8 cycles before to 23 cycles
                       after the first good flit of B reaches A. When that
                       acknowledge arrives at least 12 cycles before the stall
                       ends, at most four released flits may follow the stall,
                       and four show that the flit in the replay output register
                       was released while held. That must happen at least once.
                       B must count no CRC error, sequence error or NAK, and its
                       ``COUNT[16]`` must equal the new data flits sent
throughput_one         One bulk channel each way, 256-byte packets, 5,000-cycle
                       window against the 92 % target
throughput_x4,         The throughput run on 32 channels with lane 5 lost before
throughput_x2          bring-up (x4 on lanes 0 to 3), or lanes 1, 3, 4, 6 and 7 (x2
                       on lanes 0 and 2), against the payload capacity of the width
latency_x4, latency_x2 The latency_idle probes at x4 and x2
credit_return_x4,      The credit_return rounds at x4 and x2
credit_return_x2
stress                 Random packets of 1 to 1,024 bytes on all 256 channels, 25 %
                       latency class, random source gaps, one source ignoring
                       ``tx_chan_ready``, random ``m_axis_tready``, 8 channels with
                       random ready per side, two stalled consumers per side that
                       change every phase, random skew, gaps and lane order,
                       random bit errors, one lane lost and restored with a
                       retrain, and a reset of one instance, in 8 phases of 10,000
                       cycles. ``+stress_errors=N`` sets the mean error interval
stats_compare          Random traffic on all 256 channels with bit errors, replays
                       and backpressure. Every channel counter of both instances and
                       every link counter against the model (section 7)
err_log_sources        One phase per logged source with ERR_LOG, ERR_INFO, MORE,
                       INT_STATUS and ``irq`` checked (section 7)
reg_after_reset        Three resets of both instances, each with reads of ID,
                       VERSION, CTRL, REPLAY_TIMER or NAK_TIMER whose setup phase is
                       the first cycle after ``rst_n`` rises (section 7)
quota_change           B gives channels 40 to 43 a ``CHAN_CAP`` of zero and stalls
                       their consumers, so they run out of credit while 32 other
                       channels carry traffic each way. A gives each of them one
                       64-byte packet at a time while its ``tx_chan_ready`` bit is
                       high. ``CHAN_QUOTA`` is drawn per seed, even, below 64 at
                       first (zero on channel 40) and then raised by 2 to 64 under
                       traffic. Once the other traffic has drained, each channel
                       holds its cells at A (beats taken less records on the wire).
                       It must hold exactly 2 cells plus its quota, or one cell less
                       when an odd number of its records has left, unless the
                       staging share stops it first. The share is the free shared
                       space of the settled buffer shifted right by
                       ``TX_SHARE_SHIFT``, and a channel below its quota value must
                       be one that the share refuses (u + 2 above the share). Each
                       ``tx_chan_ready`` bit must equal the three conditions of the
                       Staging Buffer chapter, section 5.1, on the settled counts, or
                       for a channel with no cell its credit rule of section 5.3.
                       Lowered below the cells held, the bits must stay low with no
                       beat taken for 1,500 cycles. After the cells drain under a
                       cap of 64, the refill must stop at the lowered quota or the
                       share by the same rule. The channel statistics of both ends
                       must count every packet, and ``tkeep_err`` must read zero
drr_quantum            Four bulk channels each way with a ``CHAN_QUOTA`` of 120 get
                       one 64-byte packet at a time while ready. ``CHAN_QUANTUM``
                       is drawn per seed from 0 to 500, with one value below 68
                       that must read back as 68 and no share above 0.45, and is
                       drawn again while they run. In a window of 6,000 cycles
                       after 1,000 of settling, each channel's share of the
                       records on the wire must be within 0.02 of its quantum over
                       the sum of the quanta. Channel statistics are checked at
                       the end
long_packets           Two bulk and two latency packets each way, one of each class
                       of 65,537 to 80,000 bytes and one of 16,385 to 50,000, longer
                       than the staging buffer (the first two also longer than the
                       receive buffer). A 64-byte latency packet follows the
                       last beat of the first bulk packet and must leave its
                       sender before that packet's last record. The channel
                       statistics of both ends must count every packet and byte
chan_wedge             Before the link comes up, B gives every channel but 200 a
                       ``CHAN_RESV`` and a ``CHAN_CAP`` of zero, and with
                       ``SHARE_SHIFT`` at 15 one 128-byte packet per channel spends
                       the 4 cells that the cut leaves in its window. A's source
                       interleaves channels, stays on a channel while it may,
                       and presents a beat only in the cycle after its
                       ``tx_chan_ready`` bit was high. It offers
                       three packets of 64 to 256 bytes on each of the 255
                       starved channels, and 4,000 cycles later ten 200-byte
                       packets on channel 200. These must all be delivered within 4,148
                       cycles of the offer, which is 18 credit loops of 224 cycles
                       for 70 records at the 4 cells of the reservation, plus 116
                       cycles for the last record to reach the output. No starved
                       channel's limit may move. A reset of B then restores the
                       tables and every packet must drain
chan_wedge_192         The same with 192 starved channels (0 to 191)
orphan_tails           Six 3,000-byte packets of A on channels 10 to 15, offered by
                       a source that interleaves them beat by beat, are open at B
                       when B is reset. After the initialization A sends their
                       remaining records without SOP and 20 packets of 64 to 2,048
                       bytes on the same channels. B must send no NAK. A's
                       ``nak_rx`` and ``replay`` counters and the replayed flits on
                       the wire must not rise, B's ``seq_err`` and ``nak_tx`` must
                       read zero, and neither ``INT_STATUS`` nor ``ERR_LOG`` of B
                       may hold SEQ_ERR. At least one record must reach B without
                       SOP
retrain_twice          Five rounds under traffic both ways. A writes CTRL.RETRAIN,
                       and writes it a second time 13, 20, 30, 40 or 50 cycles
                       after B's first flit that follows the first request. Each
                       side's ``retrain`` counter must rise by exactly 2 in the
                       round, and every packet must be delivered
retrain_seen_exchange  Both lane models set ``seen`` in every exchange word. Six
                       times under traffic both ways, starting from reset, the
                       side whose flits start first writes CTRL.RETRAIN 0, 12, 24,
                       36, 48 or 60 cycles after the other side's first flit,
                       while the other side's last exchange words are still on its
                       receive lanes. A round of a side starts with its first
                       training word after other words, and its first exchange
                       word must follow a training word of the peer on its
                       receive lanes in that round. At least one request must
                       come with exchange words on the receive lanes. Each side
                       counts 6 retrains, 7 link-ups and 6 link-downs, each
                       direction goes active 7 times in one epoch, and every
                       packet is delivered once
reinit_open_hold       B stalls the consumers of channels 0 to 254, and A gives each
                       of them one packet of 40 to 256 bytes at a time, within the
                       shared staging space, until at least 64 packets are open on
                       the wire, no record moves and B's limits sum to within 64
                       cells of 2,048. A is then reset. Channel 255, whose consumer
                       is ready, gets 16 packets of 1 to 128 bytes one at a time, and
                       each must be delivered within 596 cycles of being queued
                       (section 9.1). In every cycle in which both directions are in
                       one epoch, no channel's records on the wire may pass B's limit
stalled_2, stalled_8,  With default registers, 2, 8 or 64 consumers from channel 128
stalled_64             up stall in each direction, and each of their channels gets
                       1,600 packets of 64 bytes (3,200 cells, more than the 3,072
                       cells of the receive and staging buffers together). Once their
                       held cells stop growing, 32 bulk channels run the throughput
                       load and window on channels 64 to 95 and must reach 90 % of the
                       payload share that the share rule leaves them (section 9.2)
release_burst          Every channel starts with its reservation of 4 cells as
                       unused credit. While 400 packets of 256 bytes run each way on
                       channels 240 to 243, both tops set RELEASE_IDLE to 16 and
                       RELEASE_FLOOR to 1, so every idle channel releases at once,
                       and again whenever its released credit is advertised back.
                       5,000 cycles after the bulk is delivered both registers
                       return to their reset values. No payload may carry more than
                       one release record, and each direction must show a run of at
                       least 32 data flits in sequence that each carry one. Neither
                       top may send a NAK or replay a flit, ``seq_err``, ``nak_tx``,
                       ``nak_rx`` and ``replay`` read zero, ``INT_STATUS`` and
                       ``ERR_LOG`` hold no logged error, and data_tx of the sender
                       equals data_rx of the receiver and the wire. After 4,000
                       quiet cycles each channel's unused credit at the sender must
                       equal its reservation read at the receiver, and the sender
                       must hold the last limit the receiver sent
====================== ===============================================================

The three tests above and reinit_stalled_release end by requiring each wire
direction to have made acknowledge and credit checks since the last reset.

4. Measured Targets
===================

Every target is measured at x8 with the 96-cycle one-way delay, by the tests
that ``make test`` runs with seed 1. The table below gives the worst case over
the samples of that run.

======================== ====================== =========== ======== ========
Figure                   Test                   Target      Measured Result
======================== ====================== =========== ======== ========
Transmit latency         latency_idle           8 cycles    8        met
Receive latency          latency_idle           12 cycles   12       met
Extra transmit, A to B   latency_bulk           2 cycles    2        met
Extra receive, A to B    latency_bulk           2 cycles    0        met
Extra transmit, B to A   latency_bulk           2 cycles    2        met
Extra receive, B to A    latency_bulk           2 cycles    0        met
Credit return            credit_return          12 cycles   6        met
Credit return after NAK  credit_return          12 cycles   6        met
Corrupted-flit stall     crc_stall              224 cycles  213      met
Throughput A to B        throughput             92 %        94.1     met
Throughput B to A        throughput             92 %        94.1     met
Throughput after burst   throughput_after_burst 92 %        94.1     met
Throughput, two stalled  throughput_stalled     92 %        94.0     met
Throughput, one channel  throughput_one         92 %        94.1     met
Credit after lost update nak_last_credit        224 cycles  18       met
Update and repeat lost   nak_last_credit_repeat 730 cycles  81       met
======================== ====================== =========== ======== ========

The transmit latency uses a 64-byte latency-class packet on an idle credited
link, from the cycle TVALID and TREADY are both high to the cycle the last lane
word of its second flit leaves. The receive latency runs from the first lane
word of that packet at the peer to TLAST on its output. The extra wait behind
bulk is the worst sample of a figure behind bulk less the worst idle sample of
the same figure and direction. Each marker column that falls between the
measured words is taken off its sample as one cycle. For the receive figure
these are the columns between the packet's first and last lane words, because
a marker after the last lane word does not delay the packet. In crc_stall the stall
was made of a NAK path of 9 cycles, the 96-cycle wire in each direction, and 12
cycles from the NAK's arrival to the first replayed flit.

In nak_last_credit the figure runs from the hit flit's arrival at A to the
channel's next record on A's lanes. Without a hit the same interval was 16
cycles, so a lost last update cost 2 cycles, because the repeat of the update
left B in the next header. With the repeat hit as well, the calendar repaired
the update and the channel lost 65 cycles.

The specification states its targets at x8 only. The figures below were
measured at x4 and x2 by the tests that ``make test`` runs with seed 1 and are
reported without a target. Throughput is given against the payload capacity
of the width (52 bytes per two cycles at x4 and per four cycles at x2), and the
latencies are counted as at x8.

======================== ================ ========== ==========
Figure                   Test             x4         x2
======================== ================ ========== ==========
Throughput, each way     throughput_x4/x2 94.1 %     94.1 %
Transmit latency         latency_x4/x2    13 cycles  25 cycles
Receive latency          latency_x4/x2    14 cycles  18 cycles
Credit return            credit_return_*  10 cycles  28 cycles
Credit return after NAK  credit_return_*  12 cycles  26 cycles
======================== ================ ========== ==========

In replay_release_stall, seed 1, the first good acknowledge of each burst
reached A's receive pins 96 cycles after the hits ended. The flit held in the
replay output register was released during the stall in 15 of the 32 bursts,
in every burst whose stall began no later than 6 cycles after that
acknowledge reached the pins. In each of them the fourth flit after the stall
was a resent data flit behind the acknowledge, and B discarded it as a
duplicate: B counted no CRC error, sequence error or NAK, and its data_rx
equaled the 24,948 new data flits that A sent. No burst sent more than four
released flits after its stall. Run with ``+stall_first=8`` (stalls that start
after the acknowledge has reached mc_replay), the case is never reached and
the test fails, as it must. That run first showed B's data_rx 8 below the
new data flits at A's pins, because release records still left A after the
drain and were on the wire when B was read. The test now compares once no new
data flit has left A for 400 cycles, and both counts then matched (13,038).

In replay_limit, seed 1, B logged CRC_ERR for flit 705, the first one hit,
with MORE at 1,745. A logged nothing, and B's first flit after the resume was
idle with sequence 685.

4.1 Results
-----------

Every test and seed in ``dv/tests/top_tests.txt`` passes except those listed
in ``dv/tests/known_issues.txt``. The throughput figures rose from 92.3% to
94.1%, and throughput_stalled from 90.2% to 94.0%, when the scheduler began to
count the pack queue pops in the cycle they arrive (mc_sched chapter). Before
that the eight queue places carried exactly 1.5 records a cycle, and with two
stalled consumers the 14-cell credit windows of the other channels gave single
records often enough to pad flits. The one-channel figure rose from 82.1% when
the receive output arbiter stopped limiting a channel to two beats
outstanding.

The credit return includes one cycle of the register from which the receive
buffer sends its free events to the credit generator (Receive Buffer
chapter, section 4.6).

4.2 Coverage
------------

``make coverage`` builds every unit testbench and both top-level testbenches
with ``--coverage-line --coverage-user`` into ``build/cov``, runs the ``make
test`` list there with the same pass rules, and then runs ``make
coverage_report``. The report (``dv/coverage.py``) sums the data of the
passing runs only, over every run and every instance, and writes
``build/cov/coverage.txt``. A source line of ``rtl/*.sv`` counts as hit when
every Verilator line point on it was hit. Every ``if``, ``else`` and ternary
arm is a branch. The target is 90% of lines and 90% of branches over
``rtl/``, with every cover point hit.

The report fails when a passing run wrote no data, a record cannot be parsed,
a module of ``rtl/`` with procedural code or a condition has no data, a cover
property of the plan files has no data, or an entry of
``dv/coverage_exclude.txt`` no longer matches its source line or was hit.
Every exclusion carries its reason in that file.

Verilator places no point on a continuous assignment without a condition or
on an instance, so the line figure covers procedural code only, and the three
tops and ``mc_credgen_read`` have no points. Code in a generate branch that no
build elaborates has no point, and neither has a package function. Verilator
5.052 never counts an ``if`` or ``case`` arm whose statement is a ``return``
inside a function, even when it runs, so the functions of ``mc_csr``,
``mc_lane_tx`` and ``mc_pack_queue`` assign their result instead. The report
marks any such line that remains and counts it as missed.

Coverage builds split generated functions at 2,000 statements
(``--output-split-cfuncs``). Without the split, the coverage point table of
``tb_top`` is one function of 38,902 calls, and gcc did not finish the file
that holds it within an hour.

``make coverage`` runs in CI in place of ``make test``, on the same list with
the same pass rules. On revision 4621371 it summed 214 passing runs, left out
the three failing runs that the known-issues list names, and met the target:
2,457 of 2,466 lines (99.6%), 1,134 of 1,146 branches (99.0%) and 22 of 22
cover points. The files under 100% in either figure in that run are listed
below, with the statements that hold the missed lines and arms.

==================== ============= ============= ========================================
File                 Lines         Branches      Missed statements
==================== ============= ============= ========================================
mc_credgen_read      8/8           1/2           Entry guard of a read group
mc_credgen_slot      112/112       43/44         Step of the calendar gap count
mc_csr_events        73/73         27/28         Saturation of a link counter
mc_link_phy_tx       8/8           1/2           Count of normal frames in the exchange
mc_rxbuf             201/203       75/76         Drop of an SOP record on an open packet,
                                                 release term of the record FIFO
mc_rxbuf_parse       73/75         36/36         Partial record in the first slot
mc_rxchk             49/50         22/22         Default arm of the NAK state
mc_sched_bank        37/37         21/24         Invariant checks of the staged counts
                                                 and the quanta
mc_train_disc        40/44         27/28         Alignment retry, identification failure
mc_train_fsm         47/47         31/32         Link disable
mc_txbuf_quota       80/80         31/32         Invariant check of the quota flags
mc_txcred            126/126       51/52         Invariant check of the credit takes
49 further files     1,603/1,603   768/768
Total                2,457/2,466   1,134/1,146
==================== ============= ============= ========================================

The missed arms fall into three groups. First, link disable in
``mc_train_fsm``, the alignment retry of ``mc_train_disc``, the default arm
of the NAK state in ``mc_rxchk``, the saturation of the link counters in
``mc_csr_events`` and a partial record in the first slot of
``mc_rxbuf_parse`` are reached by no test. Second, the misses of
``mc_sched_bank``, ``mc_txcred`` and ``mc_txbuf_quota`` are invariant checks
for an assertion, reached only by a design fault. They are not excluded,
because an exclusion that a faulty design hits would fail the report with a
less useful message. Third, the arms of ``mc_link_phy_tx``,
``mc_credgen_read`` and ``mc_credgen_slot`` and the three misses of
``mc_rxbuf`` (a new packet on a channel with one open, and a release record
ahead in the record FIFO) have not been judged. The record FIFO of the
present design holds no release record (Receive Buffer chapter, section 4.6),
so the last of these statements no longer exists.

The exclusion list holds no entry in this release, so the report excludes
no point.

The cover points below are cover properties of ``tb_cover`` (build A,
instantiated in ``tb_top``, one set per direction) and ``tb_b_cover`` (build
B, forward direction). They sample the top ports and the state of the
testbench classes once per core cycle and read no RTL signal. Verilator sums
the two directions of a build A point into one count. A limit wrap is sampled
on one channel a cycle, so it is seen up to 256 cycles late. The hit counts
are those of the run above.

===================== ===================================================== ========= =========
Cover point           Event                                                 Build A   Build B
===================== ===================================================== ========= =========
c_seq_wrap            Sequence number of the wire monitor wraps at 1,024    1,805     992
c_limit_wrap          A channel's absolute credit limit passes a multiple   106       84
                      of 4,096
c_nak_sent            NAK flit on the wire of the receiving top (A)         1,319     \-
c_nak_frame           NAK frame at the sideband pins of ``mc_top_tx`` (B)   \-        238
c_nak_replay          Replayed flit within 2,000 cycles of a NAK            250,444   30,354
c_replay              Replayed flit on the wire                             266,673   31,486
c_retrain_in_replay   Wire monitor leaves the active state within 64        175       46
                      cycles of a replayed flit
c_degrade_x4          Link active at x4                                     278,741   51,180
c_degrade_x2          Link active at x2                                     137,360   6,792
c_sb_crc_burst_dry    Eight frames with a bad CRC-8 in a row while every    \-        60
                      bulk channel that has sent holds under two records
                      of credit (B)
c_rx_stall_open       ``rx_chan_ready`` low on a channel with a packet      11,537    386
                      partly delivered
c_tx_stall_pending    ``tx_chan_ready`` low on a channel with packets       68,740    52,465
                      waiting at the source
c_latency_in_bulk     Latency-class beat at the output while a bulk packet  240,630   \-
                      of another channel is open (A)
===================== ===================================================== ========= =========

4.3 Run Time
------------

CI runs ``bash .ci/run`` on a fresh clone. After the packages it runs ``make
lint``, ``make -j4 JOBS=2 coverage`` and ``make -j3 -O elab mutants formal``,
in which the last three checks run side by side. Most of
the time goes into compiling testbenches, and the builds are arranged so that
gcc never works on one very large function or file while other cores wait:

* Each build A test is a method of the class ``tb_tests``. Verilator inlines
  a module task into its caller, so the tests used to form one coroutine of
  about 81,000 lines in the initial process of ``tb_top``, which gcc compiled
  for about nine minutes. Each method is now a coroutine of its own.
* Generated files are compiled ungrouped (``--output-groups 0``). Verilator
  otherwise joins them into as many files as build jobs, so with ``JOBS=2``
  the coverage build of the credgen unit test was two gcc calls on 28 MB and
  26 MB of C++.
* The test builds share one job per core. Under the jobserver of make,
  Verilator leaves out its own ``-j``, so ``make -j4 JOBS=2`` used to run
  four compiles in all. The top testbenches start first, then the credgen
  and rxbuf unit tests.
* Every run starts as soon as its own testbench is built, so the unit runs
  overlap the top builds. Each build writes a ``ready`` file beside its
  executable, and a run whose testbench was not built fails. The runner
  takes the first run in list order whose testbench is ready, so a slow
  build holds back only its own runs. Before, it took the runs strictly in
  list order, and on 2 cores the top-level runs waited 34 minutes behind
  unit testbenches that were still building.
* At least two mutants are built and run at once, also on 2 cores, because
  one mutant alone leaves a core idle while it is verilated and while its
  seeds run.
* The coverage builds go through a ccache in the build folder. Mutant builds
  use the same flags and the same cache, so a mutant recompiles only the
  files that its changed line touches. The first mutant of each unit used to
  compile everything, and 59% of all compiles of a run were cache hits.
* The three tops are linted in parallel.
* The coverage builds place points on ``rtl/`` and on the two cover plan
  files only (``dv/coverage.vlt``), because the report reads nothing else.
  The testbench points were more than half of the coverage points of the
  mem and lane unit tests.
* The unit tests of csr, lane, mem, replay, rxchk, txbuf and txcred compile
  their model without optimization (``UNIT_O0`` in the Makefile), and the
  others at ``-O1``. Without optimization the txbuf unit test built in
  179 s of CPU time instead of 430 s and its five seeds ran 116 s instead of
  18 s. The credgen, sched, pack, stats, train and trainb unit tests ran
  about 5 to 20 times longer without optimization and stay at ``-O1``.
* The build B tests are module tasks, which Verilator inlines into one
  coroutine of about 77,000 lines in the initial process of ``tb_top_b``.
  The file that holds it is compiled without optimization
  (``dv/initial.mk``). Alone it took gcc 389 s of CPU time at ``-O1`` and
  37 s at ``-O0``. Four build B tests linked with it (random_traffic,
  reset_rx_core, throughput and window_full, seed 1) took 4% to 12% more
  user time than with the ``-O1`` file.

The receive buffer unit test splits generated functions at 2,000 statements
(``dv/unit/rxbuf/vflags``), because its largest file took gcc more than 12 GB
at ``-O1``. Code that runs once, such as the constructors and the coverage
point table, is compiled without optimization, and the rest at ``-O1``. With
no optimization at all, the credgen unit test built in 169 s of CPU time
instead of 405 s but ran seven times longer.

Every step writes its CPU time, the user and system seconds of the step and
its children, to a file beside its log: a run to ``<log>.cpu``, a
testbench build to ``build.cpu`` beside ``build.log``, a mutant to
``<id>.build.cpu`` and ``<id>.run.cpu``, and each proof, linted top and the
elaboration to a ``.cpu`` file in its folder. The Verilator share of a build
is taken from the report at the end of ``build.log``, and the rest is the C++
compile. ``make cputime BUILD=<dir>`` lists every step and the sums by kind,
and fails on a step without a readable time. The machine of the
measurements below was shared with other builds and layout runs at a load
average near 30 on 8 cores, so their wall times mean nothing and are not
given, and the CPU times are likely higher than on a quiet machine.

The figures before the changes were taken on revision 4621371 with the time
recording added (``make -j2 JOBS=2 coverage``, ``make lint``, ``make elab``
and ``make formal``, then ``make cputime``). They are listed below per
testbench.

=================== ====== ======== ======== ======== ======
Testbench           Runs   Verilate C++      All runs At -O0
                           (s)      (s)      (s)
=================== ====== ======== ======== ======== ======
tb_top (build A)    83     122.0    660.1    1,727.4  \-
tb_top_b (build B)  68     70.2     775.1    834.8    \-
credgen             3      59.6     337.3    26.0     no
csr                 3      2.4      53.4     4.4      yes
lane                3      8.6      49.2     0.8      yes
mem                 2      0.5      29.2     0.2      yes
pack                3      1.3      57.7     0.9      no
replay              3      1.8      56.3     0.2      yes
rxbuf               5      38.9     94.5     12.0     no
rxchk               3      0.9      20.9     0.4      yes
sbfc                5      0.3      17.5     15.7     no
sched               4      3.8      54.7     88.0     no
stats               2      0.6      20.5     2.9      no
topb                2      71.8     239.9    20.4     no
train               12     6.9      38.3     2.8      no
trainb              8      3.4      29.3     1.5      no
txbuf               5      63.3     366.6    17.7     yes
txcred              3      0.2      16.7     0.6      yes
=================== ====== ======== ======== ======== ======

The longest top-level runs were stress in build A (67 to 72 s a seed),
nak_last_credit and nak_last_credit_repeat (61 s each) and window_full in
build B (30 s). Lint took 124.8 s over the six tops, the elaboration
112.4 s, and the nine proofs 256.2 s, of which replay_data and replay_order
took 78 s and 75 s.

The effect of the changes is listed below. The unit tests were built and run
again with the changes of this section on revision afc3aa9, with the same
rules as ``make coverage``. The mutants were run once, on that revision
only. The two top-level testbenches were not built again, because the
shared machine could not take both builds again in time, so their rows give
only the figures before the change.

======================== ======= ======== ======== ===================================
Part                     Steps   Before   After    Change
                                 (s)      (s)
======================== ======= ======== ======== ===================================
Unit builds, Verilate    16      264.2    241.5    testbench coverage off
Unit builds, C++         16      1,482.0  1,064.4  testbench coverage off, ``UNIT_O0``
Unit runs                66      194.4    307.7    ``UNIT_O0``
Build A, whole build     1       782.1    n/a      testbench coverage off, not rebuilt
Build B, whole build     1       845.3    n/a      initial process file at ``-O0``,
                                                   not rebuilt (file alone 389 to 37)
Top-level runs, build A  83      1,727.4  n/a      not run again
Top-level runs, build B  68      834.8    n/a      not run again
Mutant builds            40      n/a      1,071.8  ``UNIT_O0``, coverage off
Mutant runs              40      n/a      91.5     ``UNIT_O0``
Lint, elab and proofs    16      493.4    n/a      no change, not run again
======================== ======= ======== ======== ===================================

The mutant run killed all 40 mutants. Verilation took 532 s of its builds,
252 s of them for the six txbuf mutants, and 88% of its C++ compiles were
ccache hits. The C++ compile of the first credgen mutant was terminated from
outside the run and the mutant was run again alone, so the second credgen
mutant found less of its C++ in the cache than it would have. In the unit
runs, seed 1 of the csr and mem unit tests hit the same RTL points with the
testbench points removed, with slightly different counts. The other unit
tests compared (rxbuf, sched, train and txbuf) gave identical counts.

The measured cut is 327 s in the unit tests and 351 s in the build B file,
against which the build B runs are somewhat slower. That falls well short of
halving the CPU time of CI. Most of what remains is in the top-level runs
(2,562 s), the two top-level builds (1,627 s), the verilation of the txbuf,
credgen, rxbuf and topb unit tests and of their mutants, and the C++ of the
credgen, topb and txbuf unit tests. The txbuf unit testbench and the build B
tests are module tasks that Verilator inlines at every call, which makes the
txbuf C++ and verilation large and gives build B its long initial process.
Moving them into classes, as the build A tests were, was not done here.

The CI runs of this release are listed in the table below. Each ran
``bash .ci/run`` on a fresh clone with an empty home folder. A quiet run had
no other build or flow run on the machine, and the 2-core run was pinned with
``taskset -c 0,1``.

========== ===== ====== ========= ========= ===========================================
Revision   Cores Quiet  Wall time CPU time  Result
========== ===== ====== ========= ========= ===========================================
5217bda    8     yes    26.1 min  n/a       Pass
cb7111a    8     no     32.3 min  11,351 s  Pass, 191 runs, two known issues
ae501ae    8     yes    28.3 min  n/a       Pass, the run that landed the revision
6aa505b    2     yes    60 min    n/a       Stopped at 121 of 217 coverage runs
6aa505b    8     yes    33.7 min  13,900 s  Pass, 214 runs, three known issues
6098f96    8     no     16.9 min  5,346 s   Stopped after coverage, 5 unexpected failures
0c98211    8     yes    17.5 min  7,050 s   Pass, 230 runs, two known issues, 50 mutants
6faf21d    8     no     37.0 min  12,053 s  Pass, 259 runs, two known issues, 56 mutants
51402b1    8     yes    27.1 min  10,032 s  Pass, 259 runs, two known issues, 56 mutants
969baeb    2     yes    94.8 min  11,164 s  Pass, 259 runs, two known issues, 56 mutants
========== ===== ====== ========= ========= ===========================================

The run of cb7111a shared the machine with a testbench build and top-level
runs for its first 17 minutes. The runs of 5217bda and ae501ae were made on
this machine after the work on it had stopped, and their CPU time was not
recorded. The 2-core run of 6aa505b was stopped after 60
minutes, with 17 of the 18 testbenches of ``make coverage`` built and 121 of
its 217 runs done, to leave time for the 8-core run. At that rate the whole
run takes well over the aim of 75 minutes on 2 cores. The last complete
2-core run, of an earlier release on a machine that also ran other builds,
took 93.1 minutes and 10,623 s of CPU time. The run of 6098f96 shared the
machine with layout and testbench builds, and the CPU time given is that of
its lint and coverage steps, after which it stopped. The run of 0c98211 was
made with nothing else on the machine, after every change of this release
except documents. No 2-core run was made of it. The run of 6faf21d shared the
machine with two whole-top syntheses. The 2-core run of 969baeb, whose code is
that of 51402b1, finished ``make coverage`` after 61 minutes and the whole run
after 94.8 minutes, over the aim of 75 minutes and inside the 120-minute
limit of CI.

5. Limits of the Testbench
==========================

Outputs are not checked in the first three cycles of simulation, where they
still hold their random initial values. From then on every output that must be
low in reset is checked whenever ``rst_n`` is low.

The wire monitor takes the lane layout from the first flit after training
and checks it against the lane set only through the tests that read STATUS
(degrade and the degraded-width tests). Random bit errors are applied to flit
columns only, so training words are hit only through the marker and training
hits of section 1.1. The statistics counters are checked by the tests of
section 7, with the limits given there. The release of a
flit held in the replay output register is seen only from the pins.
replay_release_stall identifies that flit by its place, the fourth after the
stall, which relies on the pipeline that the replay, packer and lanes chapters
give (one replay output register, two framer stages and one PHY register), and
it bounds the arrival of the acknowledge at mc_replay by the 12-cycle NAK path
of the protocol chapter. Each stress seed applies one lane loss and one reset,
at times drawn from the seed. Stress seed 7, and seeds 11 and 12 with an
error every 300 columns (about 280 errors each way), passed on an earlier
revision and are not in the list.

The coverage figures of section 4.2 sum every passing run, so a line counts
as hit when any unit or top-level test reached it, in either build. They do
not show which build reached a line, nor that a check observed its effect.
The cover points sample testbench state and the top ports, so they show that
the stimulus reached an event, not how the RTL handled it.

6. Build B
==========

6.1 Structure
-------------

The build B testbench (``tb_top_b`` in ``dv/tb_b``, ``make top_b``) joins
``mc_top_tx`` and ``mc_top_rx``. It reuses the classes of section 1 through
one ``tb_env``: source 0 drives ``mc_top_tx``, sink 1 takes the output of
``mc_top_rx``, lane model 0 carries the forward lanes, wire monitor 0 decodes
them at the transmit port, and APB driver 0 and 1 reach the two tops. The
reference model predicts direction 0 only, so the one model of the block
checks every delivery of build B, per channel, in order and exactly once.
Outputs of both tops are taken at the falling clock edge, where they have
settled for the cycle that ends at the next rising edge.

The sideband model sits between the sideband pins. It is written in
``tb_top_b`` with transport delays, so that every edge is kept, and contains
the parts listed in the table below.

===================== ============================================================
Part                  Function
===================== ============================================================
Source clock          ``sb_clk`` with a period and phase set by the test (125 MHz
                      by default, or a value drawn from the seed within 0.5 %)
Wires                 Sync and data delayed by ``sb_wire_ps`` (3 ns by default),
                      the forwarded clock by 2 ns more
Error injector        One bit of one DDR edge in each hit frame, applied between
                      the data change and the sampling edge. Hits are counted,
                      and the CRC-8 catches every one
Decoder as sent       Frames at the pins of ``mc_top_tx`` before the errors
Decoder as received   Frames at the pins of ``mc_top_tx`` after the errors, held
                      idle while ``sb_rx_rst_n`` is low
===================== ============================================================

Both decoders assemble frames from the sync wire and the edge order of the
interface specification (section 4.3) and check the CRC-8 themselves. A
complete frame counts only when the next rising edge carries the sync of the
following frame, as ``mc_sbfc_rx`` requires, and is otherwise counted as cut. The
received decoder feeds every good normal frame to the checks below.

- The acknowledge must lie within 511 flits behind the next sequence sent, must
  never move back within an epoch, and must not release more flits than had
  left ``mc_top_tx`` at least one lane delay earlier. A sampling fault of a
  binary acknowledge shows as a jump ahead or back.
- The reserved bit must be zero.
- Credit updates go to the wire monitor, which checks that a limit never moves
  back and that no record is sent beyond the limit. Updates that arrive between
  the receiver's training frames and the start of a new epoch are held and
  applied at the start, and frames older than the last training frame are not
  used. The updates of normal frames that ``mc_top_rx`` still sends after
  ``mc_top_tx`` has begun to retrain are applied, as ``mc_top_tx`` applies
  them. The return-direction monitor, which sees no flits, is marked as
  initialized at the start of every epoch, so the credit check of section 1.2
  runs in every test.
- A frame belongs to the epoch in which it left ``mc_top_rx``. After a core
  reset of ``mc_top_rx`` alone, a frame whose last edge left before the reset
  began is applied to the current epoch, however late it reaches
  ``mc_top_tx``, because ``mc_top_tx`` applies it there. After a core reset of
  ``mc_top_tx`` every later frame is held.
- NAK frames are counted with their arrival cycle.

A sideband reset of ``mc_top_rx`` is also checked at its pins: sync and data
must be low from the third ``sb_clk`` edge of the reset on. During a core
reset of ``mc_top_rx`` no frame may start after the twelfth ``sb_clk`` edge.
Every run has a cycle limit of 2,000,000 cycles besides the watchdog of
section 1.5.

Every reset input of both tops (``rst_n``, ``sb_rst_n`` and ``sb_rx_rst_n``)
is high at time zero and falls at 100 ps, before the first clock edge, so that
every reset flop and synchronizer sees a falling edge from its random start
value. The two sideband reset pins then stay low until their own clock has
made four rising edges, and only after that follow the requests of the test.
The forwarded clock reaches ``mc_top_tx`` one wire delay late, up to 288 ns
in throughput, and a synchronizer released before its first clock edge would
leave the logic behind it unreset. A synchronizer whose input comes from
another synchronizer can still see no falling input, and its simulation model
holds its output low while its input is low, as the level-sensitive clear of
the real flip-flops does. The testbench forces no signal inside the tops.

6.2 Tests
---------

The tests below are listed in ``dv/tests/top_tests_b.txt`` and run under
``make test`` as ``top_b.<test>.s<seed>``. The lanes have 96 cycles of delay
in every test. Tests that draw the sideband clock from the seed print it.

======================== ================================================================
Test                     Stimulus and checks
======================== ================================================================
bringup                  Reset of all four domains, link up, STATUS of each top (its own
                         direction at x8, the other zero), 3,000 idle cycles with 139
                         to 142 good normal frames and no gap or bad frame, no
                         sideband CRC error and no retrain, then one packet of each class
random_traffic           Lanes reversed with up to 12 words of skew and 2 % valid gaps,
                         sideband clock from the seed, 600 packets of 1 to 1,024 bytes
                         on 24 channels with 20 % latency class, 10 % source gaps, 70 %
                         ``m_axis_tready``, four channels with a toggling ready bit and
                         two stalled consumers that resume after 20,000 cycles
throughput               1,800 packets of 256 bytes on 32 bulk channels, 288 ns of
                         sideband wire, so that the wire and PHY round trip is 192
                         cycles. Payload share over 5,000 cycles, target 92 %. The
                         other throughput tests use the same wire and target
latency_idle             Six 64-byte latency-class packets on an idle link, targets 8
                         and 12 cycles as in build A
latency_bulk             Three 64-byte latency-class probes on an idle link, then ten
                         behind 3,000 packets of 256 bytes on the 32 bulk channels. The
                         transmit and the receive latency behind bulk may each exceed
                         the idle figure by at most 2 cycles
credit_after_nak         Four rounds of 8 channels with one stalled packet each. In each
                         round an idle flit is corrupted and the consumers resume when
                         the bad lane word enters ``mc_top_rx``, so that the freed cells
                         meet the NAK request. No sideband wire. Exactly one NAK frame
                         per round, and each freed cell must reach a frame at the pins
                         of ``mc_top_tx`` within 181 cycles
throughput_after_burst   800 packets of 256 bytes on channel 10 alone, drained, 2,500
                         idle cycles, then the load and window of throughput
throughput_one           1,800 packets of 256 bytes on channel 10 alone, with the window
                         of throughput
throughput_stalled       Channels 20 and 21 stalled at the output with 256 single-beat
                         packets each until their held cells stop growing (the count is
                         printed), then the load and window of throughput
crc_stall                One data flit of a steady stream corrupted. The stall runs from
                         the bad copy at ``phy_rx_data`` of ``mc_top_rx`` to the replayed
                         copy there, against the measured round trip (lane delay plus
                         the largest acknowledge lag of the run) plus 32 cycles, and
                         against the build B chapter's D + 102 cycles plus the sideband
                         wire. Exactly one NAK and one go-back-N at ``mc_top_tx``
return_times             Acknowledge lag under a steady stream, NAK lag of four
                         corrupted flits, and credit return of four rounds of 8 pending
                         channels, each at the pins (section 6.3)
window_full              Credit built up on two channels, then every frame hit so that
                         no acknowledge arrives, 254 other channels sending into their
                         reservations, REPLAY_TIMER at 0xFFFF. The 511th flit of the
                         window is corrupted. Exactly 511 flits must be outstanding, a
                         NAK frame must leave ``mc_top_rx`` within 76 cycles plus two
                         frames of the idle flit's arrival, and one go-back-N follows
ack_crossing             Seeds 1 to 5 set the sideband clock to 125 MHz at two phases,
                         125.125 MHz, 124.875 MHz and 123.8 MHz, and the wire to 0 to 4
                         ns. 1,500 random packets on 64 channels and five corrupted
                         flits. Every acknowledge is checked, and exactly five NAK
                         frames, five ``nak_rx`` and five ``replay`` events must occur
sb_errors_no_credit      All 32 bulk channels stalled at the output until every one has
                         sent records and holds less than a two-record burst of credit,
                         then 200 frames hit in a row, with the consumers resuming in
                         the middle. Every packet is delivered once, COUNT[3] at
                         ``mc_top_tx`` equals the frames hit, and no retrain occurs
tx_reset_held            Two stalled consumers hold cells at ``mc_top_rx`` while 32 bulk
                         channels run, then ``mc_top_tx`` alone is reset. No record may
                         exceed a limit of the new epoch, none is dropped (COUNT[10] at
                         ``mc_top_rx``), and the APB read and AXI4-Stream beat of the
                         first cycle after the reset complete
rx_sb_reset_crc          Sideband reset of ``mc_top_rx`` for six frames in mid-traffic,
                         then the next data flit but one is corrupted. Full delivery, no
                         retrain, and no acknowledge moving back
reset_tx_core            Core reset of ``mc_top_tx`` alone in mid-traffic, APB read of ID
                         and an AXI4-Stream beat in the first cycle after it
reset_rx_core            Core reset of ``mc_top_rx`` alone in mid-traffic, APB read of ID
                         in the first cycle after it
reset_tx_sideband        Sideband reset of ``mc_top_tx`` for four to seven frames,
                         released so that the first rising edge after it opens a frame
reset_rx_sideband        Sideband reset of ``mc_top_rx`` for four to seven frames. Frames
                         must resume, and neither top may retrain
stats_compare            The statistics comparison of section 7 on the counters of each
                         top, with sideband CRC errors besides the lane bit errors
reg_after_reset          The reset reads of section 7 on both tops, with REPLAY_TIMER
                         at ``mc_top_tx`` and NAK_TIMER at ``mc_top_rx``
sb_reset_no_retrain      Forty sideband resets of ``mc_top_rx`` in mid-traffic, each 1 to
                         20 sideband cycles long, with both edges at a random offset
                         from a sideband clock edge. Every third release is aimed 50 to
                         400 ps ahead of a rising sideband edge and at most 500 ps after
                         a rising core edge, where the framer leaves reset earliest
                         against the core side of its crossings. The first frame after
                         each release must be a normal frame or an exchange frame with
                         ``ready`` set and ``req`` clear, complete at the ``mc_top_tx``
                         end of the wire within 6 core cycles plus 26 sideband cycles
                         and the wire. A normal frame must follow within 20,000 cycles.
                         No training frame other than a ready exchange frame, and none
                         with a zero body, may reach an active ``mc_top_tx`` on the
                         wire, COUNT[9] of both tops stays zero, and every packet is
                         delivered once and in order. The run fails unless the first
                         frame of all 40 resets, 14 of them aimed, was checked. The
                         ``_124m9`` and ``_125m1`` variants run the sideband clock at
                         124.906 and 125.094 MHz
lane_loss                Lanes reversed with up to 16 words of skew and 1 % valid gaps.
                         Transmit lane 2 is lost inside packets on the 32 bulk channels,
                         then lanes 1, 4, 6 and 7, then every lane is restored through
                         ``CTRL.RETRAIN`` of ``mc_top_rx``. After each step both tops
                         must show STATE active and their own width (x4, x2, then x8)
                         and lane set in STATUS, ``mc_top_rx`` the lane map of the width
                         rule in LANE_MAP and ``mc_top_tx`` zero there. COUNT[9], 14,
                         15 and 17 of both tops must count each retrain and each
                         narrower width, with the same bits in INT_STATUS, and no
                         marker error occurs
marker_errors            MARKER_ERR_LIMIT of 2 at ``mc_top_rx``. One bad marker on
                         logical lane 0 counts once in COUNT[11] and starts no retrain,
                         then two in a row on logical lane 3 start exactly one retrain
                         at each top, back at x8. ERR_LOG and ERR_INFO must name the
                         physical receive lane of each first bad marker
random_errors            Single-bit errors on the forward lanes every 1,500 columns on
                         average for 25,000 cycles, lanes reversed with skew and gaps,
                         80 % ``m_axis_tready``. COUNT[3] at ``mc_top_rx`` equals the
                         errors (two in one flit count once), NAK requests at
                         ``mc_top_rx``, NAK frames and ``nak_rx`` agree, data_rx and
                         data_tx match the wire, and no retrain occurs
replay_limit             Every forward data flit hit until ``mc_top_tx`` passes a
                         REPLAY_LIMIT of 3. COUNT[8] is one, each top retrains once,
                         ``irq`` follows the enabled REPLAY_LIMIT source, and
                         ``mc_top_rx`` logs a CRC error with the sequence of the first
                         hit flit
retrain_in_replay        A corrupted flit of a steady stream, then ``CTRL.RETRAIN`` at
                         ``mc_top_tx`` while the go-back-N is on the lanes. The last
                         data flit before training must be a replayed one. One retrain
                         at each top, exactly one NAK, and delivery continues at x8
retrain_in_replay_lane   As retrain_in_replay, with transmit lane 6 lost in place of the
                         register write, so that ``mc_top_tx`` learns of the retrain
                         only from the training frames. The link resumes at x4
stress                   Five phases of 5,000 cycles with random packets of 1 to 1,024
                         bytes on every channel, bit errors on the lanes, 1 to 3 % of
                         sideband frames hit, random skew, gaps and lane order, two
                         stalled and eight toggling consumers. One random lane is lost
                         in phase 1 or 2 and restored by ``CTRL.RETRAIN`` of a random
                         top two phases later. COUNT[3] of ``mc_top_rx`` is held to the
                         bit errors, which pause around each retrain, COUNT[3] of
                         ``mc_top_tx`` equals the frames hit, and each top counts two
                         retrains and one degrade
reinit_open_hold         As in build A (section 9.1), with a core reset of
                         ``mc_top_tx`` as the retrain. ``mc_top_rx`` stalls the
                         consumers of channels 0 to 254 until at least 64 packets are
                         open on the lanes and its limits sum to within 64 cells of
                         2,048. Each of the 16 packets of channel 255 must be
                         delivered within 11,366 cycles, and no channel's records may
                         pass the limit seen on the sideband while the lanes are in
                         an epoch
stalled_2, stalled_8,    As in build A (section 9.2), in the forward direction, with
stalled_64               the 288 ns sideband wire of throughput and the build B credit
                         loop
chan_wedge               Before link-up ``mc_top_rx`` gives channel 128 a reservation of
                         64 cells and every other channel a reservation and cap of
                         zero, with ``SHARE_SHIFT`` at 15. A lowered reservation
                         leaves the window of 4 cells until cells are freed, so
                         each other channel still receives 4 cells of credit at
                         link-up and none after. Each of these 255 channels is
                         offered three packets of 64 to 256 bytes
                         by a source that picks a channel for every beat and presents
                         a beat of channel c only when ``tx_chan_ready[c]`` was high
                         in the cycle before. After 4,000 cycles, channel 128 must
                         read ready and its ten packets of 200 bytes must all be
                         delivered within 1,000 cycles. Their 40 beats fit the window,
                         and input, 20 flits, the latency targets, the lane delay and
                         output add up to 216 cycles
handshake_loop           Sideband at 125.000 MHz. The link first carries flits at cycle
                         1,564, and ``CTRL.RETRAIN`` of ``mc_top_rx`` is written at
                         cycle 1,590, while the last exchange words of ``mc_top_tx``
                         are still on the lanes. The core of ``mc_top_rx`` is reset at
                         cycle 6,000, and block lock of lane 7 is lost for 300 cycles
                         from cycle 8,000. The link must then carry 400 packets, each
                         top may count at most one retrain per event, and no retrain
                         may follow in 20,000 idle cycles. Plusargs move each event
handshake_loop_lock      Lane 7 loses lock for 300 cycles under traffic, and
                         ``CTRL.RETRAIN`` of ``mc_top_rx`` is written 26 cycles after
                         the wire monitor sees the link active again. The checks are
                         those of handshake_loop for two events
retrain_seen_exchange    The lane model sets ``seen`` in every exchange word of
                         ``mc_top_tx``. After link-up ``mc_top_rx`` writes
                         CTRL.RETRAIN, and after each of the next six resumes it
                         writes it again 0, 12, 24, 36, 48 or 60 cycles after the
                         first forward flit, once its STATUS reads active, while the
                         last exchange words of ``mc_top_tx`` are still on its lanes.
                         A round of ``mc_top_rx`` is taken to start 64 cycles before
                         its first training frame reaches ``mc_top_tx``, and its first
                         exchange frame of the round must follow a training word of
                         ``mc_top_tx`` on its lanes since then. At least one request
                         must come with exchange words on the lanes. Each top counts
                         7 retrains, 8 link-ups and 7 link-downs, the forward flits
                         start 8 times in one epoch, and every packet is delivered
                         once
orphan_tails             Six packets of 3,000 bytes on channels 10 to 15 are open on the
                         lanes when the core of ``mc_top_rx`` is reset for 40 cycles,
                         and 20 new packets on those channels follow. ``mc_top_tx``
                         sends the remaining records without SOP. No NAK frame may
                         reach ``mc_top_tx``, its COUNT[6] and COUNT[7] must read zero,
                         COUNT[4] and COUNT[5] of ``mc_top_rx`` must read zero with no
                         SEQ_ERR in INT_STATUS or ERR_LOG, and every new packet is
                         delivered
release_burst            As in build A (section 3) in the forward direction, once the
                         calendar sweep has given every channel more than one credit.
                         ``mc_top_tx`` sets RELEASE_IDLE and RELEASE_FLOOR, and the
                         bulk channels get 16,000 cycles at the low floor and the
                         link 8,000 quiet cycles before the credit check. No NAK frame
                         may reach ``mc_top_tx``, COUNT[6] and COUNT[7] of
                         ``mc_top_tx`` and COUNT[4] and COUNT[5] of ``mc_top_rx`` read
                         zero, and the limits sent by ``mc_top_rx``, received and held
                         at ``mc_top_tx`` must agree with its reservations
======================== ================================================================

6.3 Results
-----------

The figures below were measured by the tests of ``dv/tests/top_tests_b.txt``
built with ``make top_b`` and run as ``make test`` runs them. Each is the
worst case over the samples of the named seed, at x8 with 96 cycles of lane
delay.

========================== ========================== =========== ======== ========
Figure                     Test                       Target      Measured Result
========================== ========================== =========== ======== ========
Transmit latency           latency_idle, seed 1       8 cycles    8        met
Receive latency            latency_idle, seed 1       12 cycles   12       met
Extra transmit behind bulk latency_bulk, seed 1       2 cycles    2        met
Extra receive behind bulk  latency_bulk, seed 1       2 cycles    0        met
Corrupted-flit stall       crc_stall, seeds 1 and 2   189 cycles  158      met
Payload share, 32 channels throughput, seed 1         92 %        94.1     met
========================== ========================== =========== ======== ========

In crc_stall the target is the run's own round trip, the lane delay of 96
cycles plus the acknowledge path over the sideband, plus 32 cycles. On seed 1
that gave 189 cycles against a stall of 158, and on seed 2 a stall of 156.
The chapter's computed form, D + 102 cycles plus the wire, gives 199 cycles.

The return times were measured by return_times, seed 1, with no sideband wire,
and are compared in the table below with the bounds of the build B chapter
(section 6). Each figure ends at the last sideband edge of the frame at the
pins of ``mc_top_tx``, so it lacks the crossing into that core, and the
acknowledge figure starts at the lane word rather than at the change of E.

================================================ ======== ======== =====================
Path at the pins                                 Bound    Measured Samples
================================================ ======== ======== =====================
Lane word of an accepted flit to its acknowledge 76       60       7,046 flits
Bad lane word to the NAK                         76       56       4 NAKs
Freed cell to its credit, 8 channels pending     181      121      32 cells
================================================ ======== ======== =====================

The runs of this paragraph were made before the occupancy hold of the Credit
Rules chapter, section 3.5. With the hold, throughput_stalled reaches 94.1%
on seed 1, its stalled channels holding 20 cells each. With the first revision of the sideband checks of
section 6.4, every test of the list was run on its listed seeds and on seeds
11 and 12 (``make top_b``, then ``build/top_b/Vtb +TEST=<test> +seed=<n>``),
and every run passed except throughput_stalled on seeds 1, 11 and 12, for its
target alone. That revision compared some counts as unsigned values, which
left its NAK floor check idle. The revision with signed counts was run on the
listed seeds through the copy of section 6.5 with no fault enabled, where
only the NAK floor check failed (reset_rx_core, section 6.6), and that check
was then removed. The final revision passed every listed test and seed
again, except throughput_stalled on seed 1 for its target, with the credit
check of the wire monitor (section 1.2) also running in every test. The busiest runs reached 2,044 of the 2,048 cells in the buffer
check (stress, seed 1).
ack_crossing passes at all five sideband clocks. In rx_sb_reset_crc, seeds 1
and 2, the second data flit after a six-frame sideband reset of ``mc_top_rx``
left 3 cycles after the reset ended. The build B chapter sets no bound on
that gap.

sb_reset_no_retrain passes on seeds 1 to 8, 11 and 12 and on its 124.9 and
125.1 MHz variants, each with 40 resets, 14 of them aimed, and no retrain at
either top. In every one of these runs the first frame after each release was
a normal frame, complete at the ``mc_top_tx`` end of the wire 55 to 59 cycles
after the release, against a bound of 77 or 78 cycles. The acknowledge and
credit crossings fill about four sideband cycles before the framer chooses
its first frame, and the training body one cycle after them, so a sideband
reset of ``mc_top_rx`` alone never makes the framer wait for the body. The
training body rule of the sideband chapter (section 3.2) is exercised by
``unit.sbfc``, which holds the framer core in reset past its sideband reset,
and at this level by the core resets of ``mc_top_rx``, during which the
testbench requires the sideband to stay quiet. Earlier revisions of the test
required a good training frame at an active ``mc_top_tx``. The one or two
such frames per run all arrive during bring-up, before the first reset, so
that check depended on bring-up timing and failed on seed 4.

Every test of the list was also run on seeds 11 and 12 (``make top_b``,
then ``build/top_b/Vtb +TEST=<test> +seed=<n>``), and throughput on seeds 2
to 40. The failures found are listed below. After the change, throughput
passes on seeds 2 to 30 and 40, and every test passes on seeds 11 and 12. Both came from the power-up state
of the testbench and pass since the change described after the table, and
throughput seed 11 was added to the list.

============ ===== ============ ===================================== ==========================================
Test         Seed  Time         Expected                              Seen
============ ===== ============ ===================================== ==========================================
throughput   11    303,235 ps   The Gray write pointer of the frame   ``a_write_gray_step`` of ``mc_sbfc_rx``
                                FIFO of ``mc_sbfc_rx`` moves by one   fails on the first edges of ``sb_rx_clk``,
                                bit per ``sb_rx_clk`` edge            which reach ``mc_top_tx`` after the 288 ns
                                                                      wire, after every reset was released
throughput   40    303,235 ps   As above                              As above
every test   17    1,500 ps     ``nak_sent`` low while the core side  ``a_nak_quiet_in_reset`` of ``mc_sbfc_tx``
                                of ``mc_sbfc_tx`` is in reset         fails at the first core edge
============ ===== ============ ===================================== ==========================================

The sideband resets were then driven low from time zero, so a reset
synchronizer (``mc_sync_reset``) saw no falling input. A chain that starts at zero then
gives its flops no reset edge, and they keep their random start values until
their first clock edge, where the assertion of seed 17 samples them. A chain
that starts at ones keeps them, and when the input rises before the first
clock edge, as the 288 ns wire of throughput makes it for ``sb_rx_clk``, the
output rises at once and releases the deframer without synchronization. The
revision of ``mc_sbfc_tx`` before the training body rule fails the same way,
so neither failure comes from that change. The testbench then pulsed the
output of every reset synchronizer of both tops low at 50 ps and cleared its
chain by instance name. A run with that clearing removed and every reset input
falling at 100 ps failed throughput on seed 11 with ``a_write_gray_step`` of
the frame FIFO of ``mc_sbfc_rx`` at 290 ns. The test drove the sideband
request low at time zero, after the testbench had set it high, so the pin
saw no falling edge, and it was released about 60 ns in, before the first
edge of the forwarded clock. Since the pins follow the requests only after
four edges of their own clock (section 6.1), the clearing by name is gone and
throughput passes on seed 11.

Seeds 1 and 2 of sb_reset_no_retrain failed before the frame decoders of the
testbench followed the next-sync rule of the build B chapter (section 2.2).
A reset of ``mc_top_rx`` cut a frame after its third edge, the rest went out as
zeros, and the zero-padded head had a CRC-8 of zero, so the decoder took a
credit limit of 0 (seed 1) or an acknowledge of 72 (seed 2) that
``mc_sbfc_rx`` had dropped. Both decoders now keep a complete frame until the
next rising edge and count it only when that edge carries a sync, and a frame
without one is counted as cut.

Further seeds of the random and reset tests were run once outside the list
(``make top top_b``, then the executables with ``+TEST`` and ``+seed``), on
the revisions of this release before the selector lookup of the receive
buffer. The runs are listed in the table below.

======================================================== ========= ====== ======
Tests                                                    Seeds     Runs   Passed
======================================================== ========= ====== ======
Build A random_traffic, stress, random_errors,           101-110   70     70
mixed_class, retrain_in_replay, degrade, header_errors
Build B random_traffic, ack_crossing, rx_sb_reset_crc,   101-110   60     60
sb_errors_no_credit, reset_rx_sideband, reset_tx_core
Build A random_traffic, pool_exhaust, reset_stalled,     111-116   36     36
reset_mid_a, reset_mid_b, throughput_stalled
Build B random_traffic, reset_tx_core, reset_rx_core,    111-116   24     20
reset_tx_sideband
======================================================== ========= ====== ======

The four failures are reset_rx_core on seeds 112 to 115, which were added to
the list. In each, the last good frame that ``mc_top_rx`` sent before its
core reset is taken at the pins of ``mc_top_tx`` 2 to 7 cycles after the reset
began, because of the wire delay and the wait for the sync that follows a
frame. The sideband monitor holds the credit updates of every frame seen
after the reset began for the next epoch, while ``mc_top_tx`` applies them to
the current one, so the wire check reports the first record sent on the new
limit as sent without credit. The fault is in the monitor, which must take
the frames that left ``mc_top_rx`` before its reset as current. With that
change seeds 112, 113 and 115 passed, but seed 114 did not. There the core
reset began in the last two sideband cycles of a frame, after ``mc_sbfc_tx``
had already loaded the next one, so that frame still left with its sync and
``mc_top_tx`` applied its credit. The monitor now takes every normal frame
before the first training frame after a reset of ``mc_top_rx`` alone as
part of the old epoch, and holds only the frames after that training frame
for the new one. All four seeds pass.

6.4 Sideband Checks
-------------------

The sideband monitor (``tb_sb_checker``) holds the acknowledge and credit
invariants of the requirements in every build B test, from the first frame
after each reset. It decodes the frames at the ``mc_top_tx`` end of the
wires twice, before the error injector (the frames as ``mc_top_rx`` sent
them) and after it (the frames as ``mc_top_tx`` takes them), with its own
CRC-8 written from the interface specification (section 4.3) and the
next-sync rule of the build B chapter (section 2.2). It takes the forward
flits, records and go-back-Ns from the wire monitor, the bit errors from the
lane model by comparing the lane model's input with ``phy_tx_data``, and the
delivered cells from the output beats. It forces and reads nothing inside
the tops.

The monitor keeps the flits that have reached ``mc_top_rx`` in order. A data
flit counts when it and every flit before it have had a copy without a bit
error on the lanes for at least the lane delay. This count bounds E of
``mc_top_rx`` from above at every cycle.

The checks are listed in the table below. A failing check stops the test
with a line that names it.

===================== ======== ==============================================================
Check                 Frames   Rule
===================== ======== ==============================================================
Frame                 Sent     Every complete frame that ``mc_top_rx`` sends has a good CRC-8,
                               a known type and zero reserved bits
Limit forward         Sent     Within an epoch of ``mc_top_rx``, each channel's limit moves
                               forward by 0 to 2,047 modulo 4,096
Buffer                Sent     Over the channels advertised in the epoch, the sum of limit
                               less cells freed is at most 2,048, where the cells held at the
                               initialization count as freed minus held
Acknowledge bound     Sent     The acknowledge, with or without NAK, never passes the first
                               flit not yet received in order at the time the frame left, and
                               is zero before the first flit of the epoch
Acknowledge order     Sent     The acknowledge never moves back within an epoch, retrains
                               included. A NAK frame is held to both acknowledge rules, so
                               it names a flit not yet received in order
NAK exact             Sent     After a data flit that arrived with a bit error, with no other
                               bit error on the lanes in the 1,024 cycles before it, E stays
                               at that flit until its replayed copy arrives. A NAK frame that
                               leaves while it is the first flit not received in order must
                               name exactly that flit, so a NAK one flit behind fails
Credit                Received Records and release counts of each channel, counted on the
                               lanes, never exceed the last limit that a good frame gave
                               (``mc_txcred`` acceptance, 1 to 2,047 ahead)
Window                Received A new data flit never has 511 or more flits outstanding from
                               the last acknowledge of a good frame
Go-back-N             Received A replay never starts past the last acknowledge of a good
                               frame, the exchange frame's E included
===================== ======== ==============================================================

The three checks on received frames use only good frames, so they also show
that a frame with a bad CRC-8 changes neither the credit that ``mc_top_tx``
uses nor the acknowledge it acts on. They are taken at the pins, which lead
the core of ``mc_top_tx``, so they can be lenient but never too strict. The
buffer check counts a cell as freed when its beat leaves ``m_axis`` and
includes records in flight, which the receiver counts as advertised and
unused.

Epochs are told from the frames and the reset pins. An exchange frame with
``req`` or ``grant`` set shows that ``mc_top_rx`` initializes, and the next
normal frame starts its epoch, because its framer drops every credit pair of
the old one. The epoch of ``mc_top_tx`` starts with the first flit of a new
epoch on the lanes. After a core reset of either top, and while the lanes
train, normal frames that follow a training frame are held and applied when
the flits start again, to a new epoch or to the resumed one. After a core
reset of ``mc_top_rx`` alone, frames ahead of its first training frame still
count for the old epoch, as ``mc_top_tx`` applies them there. At the end of
every test the monitor prints its counts and fails the test when it checked
no limit, acknowledge, record or new flit.

6.5 Deliberate Faults
---------------------

The checks were shown to fail on a copy of ``rtl/`` outside the repository,
built with ``make top_b`` in the folder of the copy. The copy holds seven
one-line faults in ``mc_sbfc_tx`` and ``mc_sbfc_rx``, each enabled by its own
plusarg, so that one build served them all. With no plusarg the copy passed
the whole list of ``dv/tests/top_tests_b.txt`` except throughput_stalled
(its known target miss) and reset_rx_core, which failed on the NAK floor
check that was removed afterwards (section 6.6). The runs are listed in the
table below. The fault runs used that earlier revision of the monitor, which
had the NAK floor check and no NAK exact check. Its other checks are those of
section 6.4.

========================== ====================== ==============================================
Fault                      Test and seed          Check that fired (cycle)
========================== ====================== ==============================================
mc_sbfc_tx: cred0 limit    random_traffic, 1      Limit forward: chan 40 moved back from 409 to
one cell high                                     408 when that limit came in cred1 (8,212)
mc_sbfc_tx: both limits of sb_errors_no_credit, 1 Buffer: 2,051 cells held or advertised (6,546)
every pair one cell high
mc_sbfc_tx: acknowledge    bringup, 1             Acknowledge bound: acknowledge 1 ahead of the
one ahead                                         next sequence sent, 0 (1,590)
mc_sbfc_tx: NAK one ahead  crc_stall, 1           Acknowledge bound: NAK 516 passes flit 515,
of E                                              the corrupted one (5,393)
mc_sbfc_tx: NAK one behind crc_stall, 1           None, the test passed
E
mc_sbfc_rx: bad CRC-8 not  sb_errors_no_credit, 1 Credit: chan 73 used 37 credits against a good
dropped                                           limit of 36 (6,226)
mc_sbfc_rx: bad CRC-8 not  stress, 1              Credit: chan 74 used 1 credit against a good
dropped                                           limit of 0 (2,425)
mc_sbfc_rx: cred0 limit    sb_errors_no_credit, 1 Credit: chan 64 used 5 credits against a good
one cell high at the core                         limit of 4 (2,299)
========================== ====================== ==============================================

On that monitor a NAK one flit behind E passed unnoticed while flits
streamed, because the frame before it carried an older E and the frames
after it a later one, and the replay it causes only resends a flit that
``mc_top_rx`` discards. The NAK exact check of section 6.4 holds a NAK that
follows a flit with a bit error to exactly that flit. The frame, window and
go-back-N checks were not shown failing by a fault.

6.6 Limits
----------

The wire monitor of section 1.2 checks replayed and idle flits against the
build A window of 256 flits, so every build B test with a replay keeps the
sideband wire at a few nanoseconds and the go-back-N distance below 256 flits.
Only throughput uses the 288 ns wire, and it has no replay. The acknowledge
check of the sideband model bounds the receiver's E from the flits that left
``mc_top_tx`` at least one lane delay earlier, so a fault that releases fewer
than about 96 flits early is not caught by it. The in-order bound of section
6.4 is tighter, but E still trails it by the skew and the receive pipeline of
``mc_top_rx``, so an acknowledge a few flits early while flits stream is
caught only once the stream pauses. The figures of section 6.3 are taken at the
sideband pins of ``mc_top_tx`` and leave out the crossing into its core,
which the bounds of the build B chapter include. The statistics of both
tops are checked by stats_compare (section 7).

The checks of section 6.4 see ``mc_top_tx`` only at its pins, so a frame with
a bad CRC-8 that it applied shows only when the credit, acknowledge or
go-back-N point taken from it is used. The buffer check takes every record
sent and not delivered as held at an initialization after a core reset of
``mc_top_tx`` alone, a record cut by the reset included, which ``mc_rxbuf``
discards, so there it can be too strict by one cell per channel. The NAK
check would be too strict for a flit that ``mc_top_rx`` refuses for room,
which correct credits never cause. A fault that only delays, such as a credit
update dropped together with its repeat, breaks no invariant and is found only
by the throughput and return-time tests.

A NAK floor check, that a NAK never names a flit received in order 200 cycles
before its frame left, failed reset_rx_core on all six listed seeds and was
removed. After a core reset of ``mc_top_rx`` alone, ``mc_top_rx`` NAKs flits
that reached it without a bit error (11 NAK frames and 1,880 replayed flits
on seed 1, where no error is injected), and its E trails the in-order flits
by 4 to 40 flits for more than 200 cycles. The protocol chapter (section 4.1)
lets the receive buffer refuse a flit for room and treat it as a bad one, so
this is within the specification, but correct credits should leave no reason
for it, and the cause was not found.

7. Statistics, Error Log and Register Access
============================================

7.1 Channel statistics
----------------------

The testbench keeps its own record of every beat at the AXI4-Stream ports of
each instance (``tb_stat_model``). The beats are taken at the rising edge that
transfers them and numbered as the APB driver numbers the cycle in which a
transfer completes. A beat adds to the five counters of its channel as the
interface specification defines them: the input length of a final beat is its
highest set TKEEP bit plus one, and the output length is the number of set
TKEEP bits. The record also holds the clears. A STAT_CLEAR write whose access
cycle is A clears the beats of cycle A-2 and earlier, and a clear-on-read
read that completes in cycle P clears the beats of cycle P-6 and earlier of
its counter.

Every read of ``STAT_LO`` is followed by a read of ``STAT_HI`` and compared,
as a 64-bit value, with the beats of cycle P-6 and earlier that no clear has
removed. The transfer must have three or four wait states. At the end of a
test the port totals of every channel are also compared with the packets and
bytes that the link model of section 1.3 counted at the source and at the
sink, which ties the port record to the scoreboard.

stats_compare runs 800 packets each way on all 256 channels with random bit
errors (one per 1,500, 500 or 1,000 columns on average for seeds 1, 2 and 3), skew, reversed lanes, valid gaps,
source gaps, one source ignoring ``tx_chan_ready``, random ``m_axis_tready``,
four channels with a toggling ready bit and two stalled consumers per side.
While the traffic runs, a reader process picks an instance, a channel and a
counter at random and reads it, with clear on read in a quarter of the reads.
Every fortieth step is a STAT_CLEAR of one channel, and every four hundredth a
STAT_CLEAR of every channel. After the traffic has drained and both sides are
stopped, all five counters of all 256 channels of both instances are read,
and a ``STAT_LO`` access with a COUNTER of 5 to 7 must answer ``pslverr`` and
zero without wait states.

7.2 Link counters
-----------------

stats_compare stops the link before it reads the link counters, because idle
flits would otherwise keep counting. A's CTRL.LINK_EN is cleared first. B
retrains when A's training words reach it, and its LINK_EN is cleared once
its STATUS no longer shows the active state. Every flit that A sent has then
reached B. The wire monitor counts the flits at each transmit port, and a
tap behind the lane model records which flits were hit and which data flit
on the wire starts a go-back (a resent flit at or behind the data flit before
it). At x8 a column is a whole flit, so every bit error hits exactly one flit.
The predictions are listed in the table below for the receiving instance R of
a direction and its transmitter T.

========================= ====================================================
Counter                   Prediction
========================= ====================================================
flit_tx, data_tx          Flits, and data flits new or replayed, at T's port
flit_rx                   Flits at T's port. At A it is bounded below by 400
                          fewer, because B's flits sent after A stopped, and
                          those on the wire, are dropped at A
crc_err                   Bit errors applied to the direction
seq_err                   At most 768 per bit error and per lost NAK of the
                          reverse direction: the NAK timer of 512 cycles plus
                          the corrupted-flit stall of 224 cycles, one flit per
                          cycle. The number of gap flits behind a bad flit
                          depends on pipeline timing, so no exact value
nak_tx                    Flits with the NAK bit at R's transmit port
nak_rx                    NAK flits of the reverse direction less those hit
replay                    Go-backs seen on the wire
data_rx                   New data flits of the direction
link_up, link_down        One each
retrain                   Zero at A, one at B
replay_limit, rec_drop,   Zero
marker_err, tkeep_err,
train_timeout, degrade
========================= ====================================================

Before the link is stopped, STATUS must show x8 in both directions on both
instances. In build B the link counters are split between the tops as
section 2.4 of the interface specification states, and an access to a
counter that a top lacks must answer ``pslverr``. COUNT[3] at ``mc_top_tx``
must equal the sideband frames hit, ``nak_rx`` the good NAK frames at its
pins and ``nak_tx`` at ``mc_top_rx`` the NAK frames it sent. The seq_err bound
of build B is 1,024 per bit error.

Build B applies lane bit errors (one per 2,000 columns on average) and
sideband CRC errors (one frame in 100) during the 18,000 cycles of traffic.
Because a run that short can hit only a few frames, both sources then stay on
until at least 10 bit errors and 5 hit frames have been applied, for at most
200,000 more cycles, after which the test fails.

7.3 Error log
-------------

err_log_sources runs one phase per source, in the order of the table below.
Each phase clears ERR_LOG and INT_STATUS on both instances, enables only the
phase's source on the instance that logs it, reads the six logged counters as
a base, and checks that ERR_LOG and ERR_INFO read zero and ``irq`` is low.
After the stimulus, ERR_LOG must hold VALID, the KIND of the table and a MORE
equal to the logged errors counted since the base less one, and ERR_INFO the
fields of the table, with CHANNEL_VALID and SEQ_VALID clear where the table
gives no field. INT_STATUS must hold the source and ``irq`` must be high. With
every other source enabled and this one disabled, ``irq`` must follow the
other bits only. With the source enabled again, a write of one to its bit
must drop ``irq`` and the bit. The instance that logs nothing must show no
logged error at all.

================== ===================================== ======== ==================
Phase              Stimulus                              KIND     ERR_INFO
================== ===================================== ======== ==================
CRC, idle          Three idle flits of A to B hit on an  CRC_ERR  SEQ, the next
                   idle link. MORE must be 2                      sequence A sends
CRC, data          Data flit S of A to B hit under       CRC_ERR  SEQ = S
                   traffic. The gaps behind it are
                   sequence errors, counted in MORE
Marker             Markers of logical lanes 3 and then   MARKER   CHANNEL, physical
                   5 of A to B hit, with reversed lanes  _ERR     lane of logical
                                                                  lane 3 at B
TKEEP              At A, a final beat with TKEEP         TKEEP    CHANNEL = 21
                   0x3FF003FF on channel 21, then a      _ERR
                   non-final beat that is not all ones
                   on channel 22. Both packets must be
                   delivered with the lengths of the
                   interface specification, and
                   TX_BYTES must follow them
Replay limit       REPLAY_LIMIT of 3 on A, every data    CRC_ERR  SEQ of the first
                   flit of A to B hit until A retrains.  at B     hit flit
                   REPLAY_LIMIT is set at A and
                   COUNT[8] rises by one, while A logs
                   nothing, because the resume starts
                   each side at the other's E
Lane loss          Lane 2 of A to B lost under traffic.  None     None
                   B must show link up, link down,
                   retrain and degrade in INT_STATUS,
                   with DEGRADE as the enabled source,
                   RX_WIDTH x4, and no logged error on
                   either side
Training time-out  TRAIN_TIMEOUT of 3,000 at B while A   TRAIN    None
                   is held in Down by LINK_EN, until B   _TIMEOUT
                   timed out twice
================== ===================================== ======== ==================

The replay limit is an interrupt source without a KIND, so its phase checks
the log of the receiver, which sees the CRC errors first. The lane loss logs
nothing because a lane without lock carries no valid word and the lanes
chapter then delays that lane only, so no damaged flit is formed before the
retrain.

7.4 Register access after reset
-------------------------------

reg_after_reset resets both instances (in build B every domain of both tops)
three times on an idle link. Before each reset REPLAY_TIMER and NAK_TIMER are
written away from their reset values, and before the third CTRL is written
to zero. Two reads are queued on each instance as ``rst_n`` rises, so that
the first has its setup phase in the first cycle after the reset ends. The
first reads are ID, then REPLAY_TIMER, then NAK_TIMER in build A, and the
second reads REPLAY_TIMER, VERSION and CTRL. Build B reads REPLAY_TIMER at
``mc_top_tx`` and NAK_TIMER at ``mc_top_rx``. Each read must return the reset
value without ``pslverr``, and the link must come up after each reset.

7.5 Results
-----------

The tests were built with ``make top`` and ``make top_b`` and run as ``make
test`` runs them. The table below gives the figures of each run.

===================== ===== ======================================================== ======
Test                  Seed  Figures                                                  Result
===================== ===== ======================================================== ======
top.stats_compare     1     567 reads during traffic, 3,127 in all. Bit errors       Pass
                            10 and 9, go-backs 10 and 9, NAKs received 10 and 9 (A
                            to B and B to A)
top.stats_compare     2     597 reads during traffic, 3,157 in all. Bit errors 30    Pass
                            and 27, go-backs 24 and 23
top.stats_compare     3     589 reads during traffic, 3,149 in all. Bit errors 18    Pass
                            and 15, go-backs 17 and 15
top.err_log_sources   1, 2  Every phase of section 7.3. In the replay limit phase    Pass
                            of seed 1, B counted 431 CRC and 1,323 sequence errors,
                            so MORE read 1,753
top.reg_after_reset   1, 2  First read completed 4 cycles after its setup phase      Pass
top_b.stats_compare   1     942 reads during traffic, 2,222 in all. Lane bit errors  Pass
                            10, sideband frames hit 7, go-backs 10
top_b.stats_compare   2     973 reads during traffic, 2,253 in all. Lane bit errors  Pass
                            10, sideband frames hit 12, go-backs 9
top_b.stats_compare   3-6   Lane bit errors 10, 11, 10 and 10, sideband frames hit   Pass
                            9, 8, 8 and 12, go-backs 10, 11, 10 and 10. These
                            seeds are not in the test list
top_b.reg_after_reset 1, 2  Both tops, all three resets                              Pass
===================== ===== ======================================================== ======

No run found a disagreement between the design and the specification, so
none of these tests is listed in ``dv/tests/known_issues.txt``. No NAK flit
was hit in the build A runs, so the subtraction in the ``nak_rx`` prediction
is exercised only by build B seed 2. With the fault of mutant M39 of the
mutant table (capture of the small counters only when a software read and the
sweep meet) applied to a copy of the RTL, stats_compare seed 1 failed at its
first ``STAT_LO`` read, which never completed.

7.6 Limits
----------

The counters stay far below 2^32, so STAT_HI and COUNT_HI only ever read zero
and their capture at the low read is not exercised at the top level. A
go-back that restarts at the flit that the replay would send next leaves no
trace on the wire and would be missed by the replay prediction. No run
reaches the MORE saturation at 0xFFFF, a dropped record (REC_DROP) or a
sequence error without a CRC error before it. The lane loss phase relies on
the lane model dropping lock and valid together. The link model counts the
bytes of a packet when its last beat is accepted, so the cross-check of
section 7.1 holds only in runs without a reset, which is how the statistics
tests run.

8. Receive Drops, Reinitialization and Exits
============================================

8.1 Flit edits
--------------

The tests of this section change flits of A to B inside the lane model. An
edit is made in the delay line after the wire monitor has decoded the column
and before the column leaves for B, and the flit CRC is computed again, so B
receives a good flit that differs from the one A sent. The edits need x8,
where one column is one flit. Three edits are used:

- Redirect. Every data record of one channel in the flit is given another
  channel and SOP. Release records are left alone. The position of the first
  header is taken from the monitor's record parser, so records that straddle
  two flits are found. A replayed flit of the burst is edited in the same
  way.
- Loss. A data flit becomes an idle flit with the same sequence, acknowledge
  and credit fields (IDLE_NAK for DATA_NAK) and a zero payload. B then sees
  the data flit lost without a CRC error, and A still holds it for replay.
- Forge. A single-record packet of a victim channel is given the faulty
  channel, or two adjacent ones become a release record of the faulty channel
  followed by one data record over the same bytes, so the record ends of every
  flit stay as A sent them. The test parses the records itself and edits a
  header while its flit is still in the delay line, which can be the flit
  before the one where the record ends. A replayed flit gets the edited
  payload again. Each rewritten victim packet is removed from the scoreboard,
  and each forged record becomes a packet of the faulty channel that must be
  delivered when it had credit and must never be delivered otherwise.

8.2 Tests
---------

The tests are listed in the table below. Each one ends with the checks of
section 1.5 and runs on seeds 1 and 2.

====================== ================================================================
Test                   Stimulus and checks
====================== ================================================================
drop_burst             Before the link comes up, B raises the reservation of channel 10
                       to 600 cells. RELEASE_IDLE of A is set to 65,535 so that A keeps
                       that credit. Channels 20 and 21 get a CHAN_CAP of zero at B and
                       four one-record packets each, which B holds in stalled consumers,
                       so both have no credit left. Eight stalled channels of B hold
                       cells of other packets. A packet of 40 records on channel 10 is
                       then redirected to channel 20, and a packet of 200 records to
                       channel 21, while B sends traffic to A. After each burst
                       COUNT[10] of B must equal the records redirected, ERR_LOG must
                       hold REC_DROP with MORE one less than the logged errors counted,
                       ERR_INFO must hold the target channel with CHANNEL_VALID, and
                       INT_STATUS must hold REC_DROP. A must count no drop. After the
                       stalls are released and 200 more packets are sent each way,
                       every packet must be delivered as the model predicts, none on
                       channel 10, and the four packets of each target channel
overrun_peer           A to B forges records of channel 30 (section 8.4) from the
                       single-record packets of channel 31, while eight channels carry
                       traffic each way. A sends nothing on channel 30 and B's
                       consumer of it is stalled except between the groups of the
                       table in section 8.4. After each group COUNT[10] of B must rise
                       by exactly the forged records beyond credit, ERR_LOG, ERR_INFO,
                       INT_STATUS and ``irq`` must hold the drop as in the
                       drop_burst row (or nothing without a drop), channel 30 must
                       deliver exactly its records within credit, and its limit must
                       then move as the credit rules give. A last group forges a
                       two-record packet with one credit left, which must arrive
                       ending with TUSER[1]. Limits of the other channels are
                       checked as in section 8.4
reinit_sweep           Four rounds. Consumers of every channel are stalled at both
                       ends, and each channel is given one packet of 40 to 256 bytes
                       at a time, within the shared staging space, until at least 64
                       packets are open on the wire each way and no record moves. A
                       is reset while B's consumers stay stalled, and A is reset
                       again 0, 1/4, 1/2 and 3/4 of the packets then open on the wire
                       A to B (plus 0 to 3) cycles after B's sweep starts, which must
                       still be busy then. Each of B's two sweeps must end within 264
                       cycles with its consumers stalled, and B must not be held.
                       After B's second epoch the stalls are released. The link must
                       come up, and 2,000 cycles of traffic on all channels, then one
                       packet per channel each way, must drain. The packet and read
                       presented after the second reset must complete
reinit_lane_loss       Four rounds with the same load and one reset of A. Lane 2 of A to
                       B, lane 3 of B to A, lane 4 of A to B and lane 5 of B to A are
                       lost 0, 4, 16 and 48 cycles after B first reports the exchange
                       state (or active). The link must come up, and 2,000 cycles of
                       traffic, then one packet per channel each way, must drain. The
                       lane is restored before the next round
seq_loss_exit          One retrain without a loss, then ten exits of A to B from the
                       active state, each with one data flit lost just before it. Four
                       exits are retrain requests on A, with the lost flit 4, 3, 2 and
                       1 flits before A's last flit. Six exits are losses of lane 3 of
                       A to B, made once 6 to 1 flits behind the lost one have left the
                       lane model. The lane is then restored and A retrains back to x8
reinit_stalled_release Three rounds on seeds 1 to 3. B gives channels 0 to 7 a CHAN_CAP
                       of zero and keeps their consumers ready while A sends short
                       packets on them. B stalls the consumers of channels 8 to 255,
                       which are loaded as in reinit_sweep until at least 64 packets
                       are open on the wire and no record of them moves. A then gets
                       a RELEASE_IDLE of 16 and a RELEASE_FLOOR of zero and is reset
                       while flow packets and releases are in flight, and again
                       after the same writes inside B's sweep, in round r at r/4 to
                       (r+1)/4 of the packets then open on the wire A to B (random
                       per seed) cycles after the sweep starts. A sends only release
                       records between the resets. Both sweeps of B must end within
                       264 cycles, and B must not be held. After B's second epoch
                       the stalls are released and the link is up, every consumer of
                       B is stalled and A sends on every channel until no record
                       moves, so every channel uses its whole credit. Then 2,000
                       cycles of traffic on all channels and one packet per channel
                       each way must drain, with COUNT[10] of B read every 100
                       cycles and zero
====================== ================================================================

In drop_burst every redirected record meets a channel without credit, and
because it carries SOP it cannot be taken for a tail without a packet, which
the receive buffer discards instead of dropping. About half the flits of a
burst carry two record ends and the rest one, so the drops arrive at about 1.5
per cycle for the whole burst.

The hold is read inside B: the test counts the cycles in which B's receive
buffer reports its sweep busy while B's training unit is in the exchange
state with an initialization owed. A packet that A had started before one of
its resets loses its tail, and the scoreboard requires B to abort it.

The sweep takes no cell (Receive Buffer chapter, section 5). It closes one
open packet per cycle behind at most the 8 records of the record FIFO, so
``sweep_busy`` is high for at most 256 + 8 = 264 cycles after a ``link.init``.
A reset peer stays quiet for 1,024 cycles before its discovery starts (Link
Training chapter, section 8), so B owes the second initialization more than
1,024 cycles after the second reset. B's first initialization needs exchange
words that A sent before that reset, so it comes at most a wire delay after
it. No timing of a reset of A therefore makes B owe an initialization while
its sweep is busy. reinit_sweep and reinit_stalled_release place the second
reset inside the sweep, timed from the rise of ``sweep_busy`` by the packets
left open, and check the sweep bound and that B is never held. The hold itself
is checked by the unit test of the training unit, which drives ``init_hold``
directly (Link Training chapter, section 10).

In reinit_stalled_release the credit limits are compared with the credit
rules on the wire. A was reset before every epoch, so the first limit it
advertises for each channel in an epoch must be the ``CHAN_RESV`` reset
value of 4, because no record of that channel can reach A before that limit.
The same holds for B in the first epoch. A ``CHAN_CAP`` of zero keeps the
window of channels 0 to 7 at B at their reservation of 4 cells, so
once both directions have started the epoch of the last reset, B's limit on
them may never exceed 4 plus the credit that A has sent in the epoch, and
after the last drain and 3,000 idle cycles it must equal it. Every other
window (limit less credit sent) must then be at least 4 cells, and the
windows of each side must sum to at most 2,048 cells.

A packet that lost its head in the transmit pipeline at an initialization is
skipped by the model only when a later packet of its channel arrives
(section 1.3). reinit_sweep, reinit_lane_loss and reinit_stalled_release
therefore send one packet per channel each way before the drain of every
round.

After each exit of seq_loss_exit the test waits until A sends training and
one wire delay more, and reads COUNT[2], COUNT[4], ERR_LOG and ERR_INFO of B
before the link can resume. The flits that reached B's receive check are the
first ones that A sent. With the flits lost at the exit before, counted the
same way after the first retrain, COUNT[2] gives the last flit that B decided
and the position, counted back from it, of the flit that revealed the loss.
When some flit revealed it, B must count a sequence error. When the sequence errors
are the only logged errors, ERR_LOG must hold SEQ_ERR with MORE one less than
their number and ERR_INFO the sequence of the lost flit. The test fails unless
at least one loss was revealed only by the last or second-to-last flit that B
decided. After the resume the scoreboard requires the lost flit's records to
be delivered exactly once.

8.3 Results
-----------

With ``make top``, reinit_sweep and reinit_lane_loss pass on seeds 1 and 2,
and reinit_stalled_release on seeds 1 to 3. In both sweep tests every first
sweep of B lasted exactly one cycle per packet open on the wire A to B (190
to 216 cycles), the second sweeps found no open packet, B was never held,
and B's second epoch started 1,459 cycles after the second reset in every
round. In reinit_stalled_release A sent no release record between the
resets, because the short epoch ends within the sweep. quota_change passes on
seeds 1 and 2. On seed 1 the share of 71 cells stops channel 43 at 70 cells
under a raised quota of 74, and every other channel ends at its quota value.
drop_burst and seq_loss_exit pass on seeds 1 and 2.

The limit checks of reinit_stalled_release were shown to fail on a design
that let the release records of the closed epoch reach the credit generator
after the initialization. On seeds 1 to 4 B then advertised a limit of 8 on
channels whose window was 4 cells, before A had sent a record, and dropped
records of those channels once A used that credit. A copy of the wire
monitor that wrongly rejected a record using the last credit while the epoch
counts of the two directions differed failed seed 2 of the same test at
cycle 7,935.

8.4 Overrun Peer
----------------

In overrun_peer the lane model of A to B acts as a peer that ignores its
credit on channel 30, the faulty channel. Its records are forged from those
of channel 31, the victim, which carries packets of 4 to 16 bytes. B's limit
for channel 30 is read from the credit updates of B to A. B gives channel 31
a reservation of 256 cells and a cap of zero, because every forged record
leaves A's credit for it one cell short. A keeps its idle credit
(RELEASE_IDLE of 65,535 and RELEASE_FLOOR of 4,095) and gives channel 31 a
DRR quantum of 1,024 bytes, so victim records gather during the turns of the
other channels and leave two to a flit.

Channel 30 first gets a cap of 6 and six records within credit, so that it
borrows 6 cells, and then a cap of zero, so that no later record grows its
window. Its unused credit after every drain is therefore its window of 4
cells plus the borrowed cells that releases have not given back. Each group
uses the credit down to the level in the table below with forged records
that fit it, waits 24 data flits and then forges its shape. The outcome of
every record follows from the credit left before it, as section 3 of the
credit rules chapter states, and a release of N credits with N at most the
borrowed cells lowers the unused credit by N. The table below lists the
groups.

========================= ====== ================================================ =====
Group                     Credit Shape                                            Drops
========================= ====== ================================================ =====
Growth                    4      Six records within credit, cap 6                 0
Two in a flit             1      Two records ending in one flit                   1
Two in a flit             0      Two records ending in one flit                   2
One and one               1      One record in each of two flits in a row         1
One, one and one          2      One record in each of three flits in a row       1
Two and one               2      Two records in a flit, one in the next           1
Two and two               2      Two records in each of two flits in a row        2
One and two               2      One record in a flit, two in the next            1
Release, credit left      3      Release of 2 and a record in the same flit       0
Release, none left        2      Release of 2 and a record in the same flit       1
Release, next flit        1      Release of 1, its record ends in the next flit   1
Release and next flit     1      Release of 1 and a record in the same flit, one  2
                                 more record in the next flit
Hole                      1      A two-record packet, stored SOP record and       1
                                 dropped EOP record
========================= ====== ================================================ =====

The hole group takes a packet of channel 32 with a 32-byte first record and
1 to 16 bytes more, and gives both records channel 30. The first is stored
and opens a packet, and the second is dropped for lack of credit. The test
requires B to deliver the packet's start ending with TLAST and TUSER[1], and
channel 30 to show exactly one aborted delivery in the whole run. Every
delivery with TUSER[1] low must equal a forged packet whole, as the
scoreboard requires. The Receive Buffer chapter (section 4.2) closes such a
packet with TLAST and TUSER[1] and handles the later records of the packet,
which carry no SOP, as records with no open packet. Those later records are
not exercised, because the channel has no credit for them.

The limits that B advertises for channels 40 to 47, which carry traffic from
A under a cap of 48, and for channels 60 to 63, which carry none, are
compared with the credit rules rather than with a second run, because the
cycle in which a limit is sent is not fixed by the specification. Every
window stays below the share, so each limit is the reservation plus the
cells grown plus the cells freed. Each advertised limit may never run ahead
of that sum with the records A has sent and the cells B has delivered, plus
the 8 cells that the output queue can hold, and after the drain each one
must equal it exactly. The limit of channel 31 must end at 256 cells plus
the cells it delivered. In every cycle the credit that B leaves open over all
channels, advertised less delivered, must stay within the 2,048 cells of the
buffer plus the same 8 cells.

The plusarg ``+overrun_credit_bias=N`` makes the model grant N credits that B
never advertised. With N of 1, seed 1 fails in the second group, where B
drops the record that the model wrongly counts as within credit, so the drop,
log and delivery checks are seen to fail when they disagree with the design.

With the exact credit check of the Receive Buffer chapter, section 4.2,
both seeds pass every group, with every drop counted in COUNT[10] and
logged. Before that check, the first five groups passed and B stored the
records of the table below beyond credit. In the sixth group the assertion
``a_top_bit_clear`` of ``mc_credgen_bank`` for channel 30 ended the run in
cycle 7,370 (seed 1) or 7,354 (seed 2), and with the design's assertions
turned off (``+verilator+noassert``) both seeds gave the results in the
table, the same on both seeds.

========================= ============== ============== ========================
Group                     Drops expected Drops counted  Stored beyond credit
                                         (old check)    (old check)
========================= ============== ============== ========================
Growth                    0              0              0
Two in a flit, 1 left     1              1              0
Two in a flit, 0 left     2              2              0
One and one               1              1              0
One, one and one          1              1              0
Two and one               1              0              1
Two and two               2              0              2
One and two               1              0              1
Release, credit left      0              0              0
Release, none left        1              0              1
Release, next flit        1              0              1
Release and next flit     2              1              1, in the release's flit
========================= ============== ============== ========================

Each seed forged 121 records, releases included. The final limits of
channels 40 to 47 and 60 to 63 equal the credit rules on both seeds, and no
limit ran ahead of its events.

No bit error is applied to the lanes, yet B sends one NAK on each seed, and A
then replays 228 (seed 1) and 200 (seed 2) flits. B refuses a good flit for
room after the hole group. The dropped second record of the hole packet
becomes an abort entry in the record FIFO, the check cycle that makes it
places none of its records, and the close at the FIFO head places none either
(Receive Buffer chapter, section 5.3). The flits behind it each end two
records, so within three cycles of the drop the FIFO holds 3 entries and
``room`` falls. B refuses the next flit, the fifth after the hole's flit,
which carries no forged record (flit 696 in cycle 13,631 on seed 1, flit 787
in cycle 13,703 on seed 2). The Link Protocol chapter (section 4.1) lets a
receiver refuse a flit for room and handle it as a bad one. The test does not
count NAKs, so both seeds pass. The plusarg ``+nak_trace`` prints the cause
of every NAK that either receive check raises.

9. Stalled Consumers and Open Packets
=====================================

9.1 Retrain with open packets
-----------------------------

In reinit_open_hold every window of the receiver is in use when the retrain
comes. Channels 0 to 254 hold their whole credit behind stalled consumers,
most with a packet open, and channel 255 holds nothing and has its
reservation of 4 cells as its window. The initialization must then close
every open packet without taking cells that channel 255 has been given, and
channel 255 must go on delivering. Each of its packets is queued only after
the one before has been delivered and has at most 4 records, so it never
waits for more than one credit update. The bound runs from the cycle the
packet is queued to its delivery and is the sum of the terms below.

========================================== ============ ============
Term                                       Build A      Build B
========================================== ============ ============
First limits after initialization          128          10,923
Limit to the transmitter                   96           70 + wire
Grant and transmit latency                 8            8
Lanes to the receiver                      96           96
Abort sweep, one cycle per open channel    256          256
Receive latency                            12           12
Bound                                      596          11,366
========================================== ============ ============

In build A, initialization queues all 256 channels in channel order and each
header carries two updates, so the last limit leaves within 128 cycles
(Credit Rules chapter, sections 4.1 and 5.1). Build B leaves the changed
queue empty and sends the new limits by the calendar, which sends all 256
within 512 frames of 64 ns after an initialization (Credit Rules chapter,
section 5.3), 10,923 cycles. The 70 cycles from a take to ``mc_txcred`` are
those of the Build B chapter, section 6, and the sideband wire of the test
adds one cycle. The sweep term is the bound of the Receive Buffer chapter,
section 5.1, of one abort per cycle over at most 256 open channels.

The test also checks in every cycle that the records of each channel on the
lanes do not pass the limit the receiver has advertised for it, as far as
the wire shows it. In build A the check runs while both directions are in
one epoch. In build B it runs while the forward lanes are in an epoch, with
the limits that the sideband model has taken from the frames.

The close of an aborted packet takes no cell (Receive Buffer chapter,
section 5.2), so the initialization leaves free every cell that the credit
of channel 255 covers.

9.2 Bulk channels beside stalled consumers
------------------------------------------

With ``SHARE_SHIFT`` at 0 a channel borrows a cell for each cell it
receives while its borrowed count B is below pool_free (Credit Rules
chapter, section 3.2). The pool outside the reservations holds 1,024 cells.
k stalled channels that fill first each stop at about 1,024 / (k + 1)
borrowed cells, and the same number stays free. The 32 bulk channels then
borrow until B reaches what is left, about a 33rd of it each, so their
window is

  W = 32 x 4 + 32 x P / 33,

where P is the pool_free that the stalled channels leave. The test applies
the rule one cell at a time, channel by channel in turn, to get W. A window
of W cells carries at most W / L records a cycle over a credit loop of L
cycles, and the link at most 52 / 34 records a cycle (a 32-byte record with
its 2-byte header in a 52-byte payload), so the payload share that the
window allows is

  R = 32 / 52 x min(W / L, 52 / 34).

In build A, L is 224 cycles: the 192-cycle wire and PHY round trip, the
transmit and receive latencies of 8 and 12 cycles, and the 12 cycles from a
freed cell to its credit. In build B, L is 626 cycles: the credit loop of
262 cycles and the 364 cycles between two updates of one of 32 bulk channels
(Build B chapter, section 6). The measured share must reach 0.9 x R. The
figures are listed below.

====== ============ ======== ======== ============ ============ ============ ============
Test   Stalled B    P        W        R, build A   Required A   R, build B   Required B
====== ============ ======== ======== ============ ============ ============ ============
k = 2  341 or 342   341      459      94.1 %       84.7 %       45.1 %       40.6 %
k = 8  113 or 114   113      238      65.4 %       58.8 %       23.4 %       21.1 %
k = 64 15 or 16     15       143      39.3 %       35.4 %       14.1 %       12.7 %
====== ============ ======== ======== ============ ============ ============ ============

Each stalled channel is offered 3,200 cells, more than the receive and
staging buffers hold together, so the stalled channels also fill the shared
staging space. The share, the space condition and the credit rule of the
Staging Buffer chapter (sections 5.1, 5.3 and 5.4) keep staging room for
the credited bulk channels beside them. The tests check the delivery rate,
not the staging space itself. Packets that the source has not taken by the
end of the window are withdrawn before the drain.

9.3 Results
-----------

The tests were run with ``make top`` and ``make top_b`` on seed 1 unless
stated. The results are listed below. Where build A measured both
directions, they gave the same figure.

=========================== ====== ===================================== ========
Test                        Build  Figure                                Result
=========================== ====== ===================================== ========
reinit_open_hold, seed 1    A      Delivery of channel 255, worst        319
                                   (cycles, bound 596)
reinit_open_hold, seed 2    A      The same                              243
stalled_2                   A      Payload share (required 84.7 %)       94.1 %
stalled_8                   A      Payload share (required 58.8 %)       60.0 %
stalled_64                  A      Payload share A to B (required        33.5 %,
                                   35.4 %)                               fail
reinit_open_hold            B      Delivery of channel 255, worst on     2,798
                                   seeds 1 and 2 (cycles, bound 11,366)
stalled_2                   B      Payload share (required 40.6 %)       94.1 %
stalled_8                   B      Payload share (required 21.1 %)       94.0 %
stalled_64                  B      Payload share (required 12.7 %)       21.6 %
=========================== ====== ===================================== ========

In reinit_open_hold the load left 209 packets open on the wire of build A on
both seeds, and 197 and 203 on the lanes of build B, each time with 2,044
records held and limits summing to 2,048 cells when the transmitter was
reset. The stalled channels of build A held 691, 943 and 1,266 cells for 2,
8 and 64 channels, as the share rule of section 9.2 gives. Those of build B
held 40, 160 and 1,268 cells under the occupancy hold of the Credit Rules
chapter (section 3.5).

stalled_64 of build A is listed in ``dv/tests/known_issues.txt``. The bulk
channels had a window of 201 cells on average, above the 143 that the share
rule gives, but their ``tx_chan_ready`` bits were low in 49.1% of the samples,
and at the end of the window the stalled channels held about 606 staging
cells against about 51 of the bulk channels.

In overrun_peer, seeds 1 and 2, the hole group counts its one drop and
delivers the stored start of the packet with TLAST and TUSER[1], the only
aborted delivery of channel 30 in the run.
