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
                     random gaps and optional respect of ``tx_chan_ready``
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
epoch when an initialization is expected (bring-up or a reset of either
instance) or resumes the old epoch otherwise.

After a resume the first flit is the one left in the replay output register
when the link went down, and it may be ahead of flits that were lost in the
framer and lanes. The monitor accepts that one flit up to 8 ahead of the next
sequence, counts it, and checks its payload against the copy that the replay
brings later. The checks on every column and flit are listed below.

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
packet, a beat held stable while ``m_axis_tready`` is low, and at most two
beats of a channel after its ``rx_chan_ready`` bit falls.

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
latency_bulk           Target of section 4, row 3
credit_return          Target of section 4, row 4
throughput             Target of section 4, row 5
crc_stall              One data flit corrupted under steady traffic. The stall is
                       counted from the corrupted copy on B's receive lanes to the
                       replayed copy there, against the round trip plus 32 cycles
throughput_after_burst The throughput run after one channel ran alone at full rate
                       and then idled past RELEASE_IDLE, so that its credit returns
throughput_stalled     The throughput run while the consumers of two other channels
                       are stalled and hold about 345 cells each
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
                       once, in order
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
                       until the link retrains. ``COUNT[8]`` must read 1, replays at
                       least 4, ``ERR_LOG`` of A replay_limit and of B crc_err,
                       ``INT_STATUS`` bit 8 set with ``irq`` high, and ``irq`` low
                       after the bit is cleared
replay_release_stall   PHY ready low in 40 % of cycles, ``REPLAY_TIMER`` of 300 on
                       A, and 12 bursts of 450 cycles in which every flit of B to A
                       is hit, so that A's timer resends flits that B holds and the
                       next acknowledge releases them during a stall. Every packet
                       must arrive exactly once. The flits A sends 16 or more
                       cycles after an acknowledge at its pins released them are
                       counted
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
                       cycles
====================== ===============================================================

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
Latency behind bulk      latency_bulk           2 cycles    2        met
Credit return            credit_return          12 cycles   4        met
Credit return after NAK  credit_return          12 cycles   4        met
Corrupted-flit stall     crc_stall              224 cycles  213      met
Throughput A to B        throughput             92 %        92.3     met
Throughput B to A        throughput             92 %        92.3     met
Throughput after burst   throughput_after_burst 92 %        92.3     met
Throughput, two stalled  throughput_stalled     92 %        90.2     not met
Throughput, one channel  throughput_one         92 %        82.1     not met
Credit after lost update nak_last_credit        224 cycles  18       met
Update and repeat lost   nak_last_credit_repeat 730 cycles  85       met
======================== ====================== =========== ======== ========

The transmit latency uses a 64-byte latency-class packet on an idle credited
link, from the cycle TVALID and TREADY are both high to the cycle the last lane
word of its second flit leaves. The receive latency runs from the first lane
word of that packet at the peer to TLAST on its output. In crc_stall the stall
was made of a NAK path of 9 cycles, the 96-cycle wire in each direction, and 12
cycles from the NAK's arrival to the first replayed flit.

In nak_last_credit the figure runs from the hit flit's arrival at A to the
channel's next record on A's lanes. Without a hit the same interval was 16
cycles, so a lost last update cost 2 cycles, because the repeat of the update
left B in the next header. With the repeat hit as well, the calendar repaired
the update and the channel lost 69 cycles.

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
Credit return            credit_return_*  8 cycles   24 cycles
Credit return after NAK  credit_return_*  10 cycles  26 cycles
======================== ================ ========== ==========

In replay_release_stall, seed 1, A sent 3 data flits 16 or more cycles after
an acknowledge at its receive pins had released them, and each was discarded
at B as a duplicate, as the replay chapter allows for a flit held in the output
register.

4.1 Results
-----------

Every test and seed in ``dv/tests/top_tests.txt`` passes except
throughput_stalled and throughput_one, which miss their targets and are listed
in ``dv/tests/known_issues.txt``. The cause of the throughput_stalled
shortfall has not been found. With the
stalled channels each holding 320 cells and nothing of theirs left staged at
the transmitter, the same run reached 91.1 %, so the shortfall does not come
from stalled data filling the staging buffer. The one-channel figure of
throughput_one equals the rate that the receive buffer chapter allows one
channel at the output, two beats of 64 bytes in three cycles, which is 82.1 %
of the payload capacity, so meeting the target needs a change of that rule.

After every retrain under traffic the first flit on the lanes is the one left
in the replay output register, two ahead of the peer's expected sequence
because the two flits behind it in the framer were lost. The peer reads a gap,
sends a NAK and starts a second go-back after the resume replay. Delivery
stays correct and the monitor accepts the flit (section 1.2), but the
protocol chapter means a go-back to draw no needless NAK.

5. Limits of the Testbench
==========================

Outputs are not checked in the first three cycles of simulation, where they
still hold their random initial values. From then on every output that must be
low in reset is checked whenever ``rst_n`` is low.

The wire monitor takes the lane layout from the first flit after training
and checks it against the lane set only through the tests that read STATUS
(degrade and the degraded-width tests). Random bit errors are applied to flit
columns only, so training words are hit only through the marker and training
hits of section 1.1. The statistics counters other than ``crc_err``,
``replay``, ``replay_limit``, ``retrain``, ``rec_drop`` and ``marker_err`` are
not checked. The release of a flit held in the replay output register is seen
only from the pins, by the time between an acknowledge at A and a data flit
that it released, so replay_release_stall cannot tell a flit held in the output
register from one held in the framer. Each stress seed applies one lane loss
and one reset, at times drawn from the seed.

6. Planned Tests
================

The tests below belong to parts that are not built in this release. They are
part of the test plan and will join the list when build B lands.

======================== ===========================================================
Test                     Stimulus and checks
======================== ===========================================================
b_sideband_reset         Reset of the sideband domain of mc_top_rx alone while the
                         transmitter holds A = 900, N = 100 and the receiver expects
                         950. No flit may be released before the receiver accepted
                         it, and no credit update of channel 0 with limit 0 may be
                         accepted from an empty credit FIFO
b_ack_crossing           Build B traffic with the sideband and core clocks at
                         unrelated phases. No released flit lies beyond the
                         receiver's expected sequence, and each NAK causes exactly
                         one go-back-N
b_window_full            Build B with 511 flits outstanding and the last one lost.
                         A NAK follows without the replay timer
b_tx_reset_credit        mc_top_tx reset alone while the sideband credit FIFO of
                         mc_top_rx holds limits of the old epoch. No old limit is
                         accepted after initialization
b_crc_stall              Corrupted-flit stall of build B against its own round trip
======================== ===========================================================
