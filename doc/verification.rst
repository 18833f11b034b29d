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
the test.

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
======================== ====================== =========== ======== ========

The transmit latency uses a 64-byte latency-class packet on an idle credited
link, from the cycle TVALID and TREADY are both high to the cycle the last lane
word of its second flit leaves. The receive latency runs from the first lane
word of that packet at the peer to TLAST on its output. In crc_stall the stall
was made of a NAK path of 9 cycles, the 96-cycle wire in each direction, and 12
cycles from the NAK's arrival to the first replayed flit.

4.1 Results
-----------

Every test and seed in ``dv/tests/top_tests.txt`` passes except
throughput_stalled, which misses its target and is listed in
``dv/tests/known_issues.txt``. Its cause has not been found. With the
stalled channels each holding 320 cells and nothing of theirs left staged at
the transmitter, the same run reached 91.1 %, so the shortfall does not come
from stalled data filling the staging buffer.

5. Limits of the Testbench
==========================

Outputs are not checked in the first three cycles of simulation, where they
still hold their random initial values. From then on every output that must be
low in reset is checked whenever ``rst_n`` is low.

The wire monitor decodes x8 only. In ``lane_kill`` the degraded direction is
not decoded after the lane is lost, so its sequence, credit and record checks
are off, while the scoreboard still checks every delivery. The statistics
counters other than ``crc_err``, ``replay``, ``retrain`` and ``rec_drop`` are
not checked.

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
