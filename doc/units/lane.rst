===============
Lanes (mc_lane)
===============

1. Design
=========

The lane unit sits between the framer and rxchk on one side and the PHY on the
other. ``mc_lane_tx`` stripes 512-bit flits onto the transmit lanes, inserts
alignment markers and sends training words while the link is not active.
``mc_lane_rx`` registers each receive lane, removes skew in per-lane FIFOs,
maps physical to logical lanes through an 8 x 8 word crossbar, removes markers
and reassembles flits. The two halves share no state, so a transmit-only or
receive-only top can use one of them. The training unit (``mc_train``)
controls them through the ports in section 2. Its transmit half
``mc_train_send`` holds ``mc_lane_tx`` and its receive half
``mc_train_receive`` holds ``mc_lane_rx``, in build A and in build B alike. The shared formats are in package
``mc_lane_pkg``.

At x8 logical lane n carries flit bits 64n+63:64n, and every cycle moves one
flit. At x4 a flit takes two cycles on four lanes and at x2 four cycles on two
lanes. A group of words sent in one cycle on the active lanes is a column, and
the columns of one flit form a flit slot. Markers and training words are told
from data by their position in the column stream, never by content alone.

2. Ports
========

2.1 mc_lane_tx
--------------

The transmit half has the ports below, besides ``clk`` and ``rst_n``. The PHY
and framer ports keep the names they have on ``mc_link_phy`` and
``mc_link_phy_tx``.

=============== ===== ======== =====================================================
Port            Dir   Width    Description
=============== ===== ======== =====================================================
active          in    1        Data mode; low sends training words
width           in    2        Transmit width (``mc_width_e``), stable while active
lane_en         in    8        Physical lanes driven in data mode; others send zero
lane_slot       in    8 x 3    Logical lane carried by each physical lane
train_valid     in    1        Training words are presented
train_word      in    8 x 64   Training word of each physical lane
train_take      out   1        The output register takes ``train_word`` this cycle
flit_valid      in    1        Flit from the framer
flit_ready      out   1        Flit accepted when both are high
flit            in    512      Flit (type parameter ``flit_t``)
phy_tx_data     out   512      Physical lane p at bits 64p+63:64p
phy_tx_valid    out   1        Words valid
phy_tx_ready    in    1        Words taken when both are high
=============== ===== ======== =====================================================

2.2 mc_lane_rx
--------------

The receive half has the ports below, besides ``clk`` and ``rst_n``. The lane
view outputs come from the input registers and are indexed by physical lane.

================ ===== ======== ====================================================
Port             Dir   Width    Description
================ ===== ======== ====================================================
phy_rx_data      in    512      Physical lane p at bits 64p+63:64p
phy_rx_valid     in    8        Per-lane word valid
phy_rx_lock      in    8        Per-lane block lock; a word without lock is dropped
lane_word        out   8 x 64   Registered word of each physical lane
lane_valid       out   8        Registered valid and lock
lane_train       out   8        The registered word is a valid training word
lane_lock        out   8        Registered block lock
align_start      in    1        Restart alignment on ``lanes_used``
align_count      in    8        Training column number to align on
lanes_used       in    8        Physical lanes aligned and read
aligned          out   1        Every lane in ``lanes_used`` has started
align_err        out   1        Pulse, a deskew FIFO overflowed
width            in    2        Receive width, stable while ``flit_en`` is high
lane_phys        in    8 x 3    Physical lane of each logical lane
flit_en          in    1        Data mode
marker_err_limit in    8        Consecutive bad markers on one lane that set
                                ``marker_fail``; zero disables
stream           out   1        A flit stream is open
train_col        out   1        Pulse, a training slot was received in data mode
train_slot_word  out   64       Logical lane 0 word of that slot, held until the next
marker_err_evt   out   1        Pulse, a marker slot held a bad word on some lane
marker_err_lane  out   3        Physical lane of that error, valid with
                                ``marker_err_evt``
marker_fail      out   1        Some lane reached ``marker_err_limit``
rx_flit_valid    out   1        Flit valid, no backpressure
rx_flit          out   512      Reassembled flit
================ ===== ======== ====================================================

3. Lane Word Formats
====================

3.1 Training word
-----------------

Every training word is one 64-bit lane word. The table below gives its
fields. The pattern and the check field make a random data word pass as a
training word with a probability of about 2^-25.

======= =========== ==================================================================
Bits    Field       Value
======= =========== ==================================================================
3:0     type        0xF (FT_TRAIN)
15:4    pattern     0xA5C
18:16   lane        Physical transmit lane that sent the word
19      reserved    0
27:20   count       Training column number, the same on every lane of a column
55:28   message     Exchange message, given in the training chapter (section 3)
63:56   check       CRC-8 of bits 55:0
======= =========== ==================================================================

The check field is the CRC-8 with polynomial x^8 + x^2 + x + 1 (0x07), a
preset of zero and no final inversion, computed over bits 55:0 with bit 55
first. ``count`` advances by one, modulo 256, for every column the transmitter
sends, so the lanes of one column always carry the same number.

3.2 Alignment marker
--------------------

A marker is a lane word with the fields below.

======= =========== ==================================================================
Bits    Field       Value
======= =========== ==================================================================
3:0     type        0xF (FT_TRAIN)
15:4    pattern     0x3C9
18:16   lane        Logical lane number
55:19   reserved    0
63:56   check       CRC-8 of bits 55:0, as for a training word
======= =========== ==================================================================

The marker of logical lane 0 is 0xD100_0000_0000_3C9F, and a marker of lane n
differs from it in bits 18:16 and in the check field.

4. Transmit
===========

4.1 Striping
------------

In data mode each flit slot is sent as one, two or four columns. The table below
gives the flit word carried by logical lane k in column c of a slot.

======= ========= =========== ======================================
Width   Columns   Lanes used  Flit word on logical lane k, column c
======= ========= =========== ======================================
x8      1         0 to 7      k
x4      2         0 to 3      4c + k
x2      4         0 to 1      2c + k
======= ========= =========== ======================================

Physical lane p carries logical lane ``lane_slot[p]`` when ``lane_en[p]`` is
set, and zero otherwise. The flit is registered once on its way to the PHY, so
a flit accepted in cycle t is on ``phy_tx_data`` from cycle t+1. Its second to
fourth columns follow in the next cycles in which the PHY takes a word. A word
is held on the PHY port until ``phy_tx_valid`` and ``phy_tx_ready`` are both
high.

4.2 Flow control
----------------

``flit_ready`` is high when the unit is in data mode at a width other than
none, no later column of the current flit is pending, no marker is due, and
the output register is free (``phy_tx_valid`` low or ``phy_tx_ready`` high).
It therefore falls for the marker cycle, for the later columns of a flit at x4
and x2, and while the PHY is not ready. ``phy_tx_valid`` is low in a data-mode
cycle in which no flit was offered.

4.3 Markers
-----------

The flit slots are counted from the cycle ``active`` rises. After every
``CFG.marker_interval`` flit slots (4,096 in both builds) one marker column
is sent, holding the marker of its logical lane on every active lane. Idle
cycles with no flit do not count.

4.4 Training
------------

While ``active`` is low the output register takes the eight training words
whenever it is free, and ``train_take`` tells ``mc_train`` to advance its
column number. Every physical lane carries training, whatever the lane set in
use. A flit partly sent at x4 or x2 when ``active`` falls is completed first,
so the receiver never sees a flit cut short by a retrain.

5. Receive
==========

5.1 Input registers and deskew
------------------------------

Each lane word is registered with its valid and lock. A word is valid when
both ``phy_rx_valid`` and ``phy_rx_lock`` of its lane are high. Each lane has
its own FIFO of ``2 * CFG.deskew_words`` (32) entries of 66 bits
(``mc_lane_rx_deskew``). The entry holds the word and two flags (training
word, marker), which are decoded at the input register so that the read path
stays short. The lane field of a marker is read from the word itself.

Alignment starts when ``mc_train`` pulses ``align_start`` with a column number
some columns ahead of the training words being received. Each lane in
``lanes_used`` then discards words until a valid training word with
``count`` equal to ``align_count`` arrives, and writes from that word on. When
every used lane has started, all FIFO heads hold the same column, and from
then on one word is read from every used lane in any cycle in which every
used lane has a word. A word with valid low only delays its own lane. Lanes
outside ``lanes_used`` are held empty.

``mc_train`` must choose ``align_count`` at least 17 columns ahead of the
training word it observes, so that the latest lane has not yet passed it, and
less than 256 - 17 ahead, so that the earliest lane has not seen it wrap. It
uses 32. Skew of up to 16 words together with the valid gaps of the PHY model
is absorbed. An overflow drops the word and pulses ``align_err``, which
``mc_train`` answers with a retrain.

Each FIFO is a head of two flop entries in front of a 32 x 66 register file
(``mc_rf_1r1w`` with its held write). In the ASAP7 build the file of each lane
is placed as two ``fakeregfile_32x46`` macros, 16 in the unit. A word is
written into the head when the file holds no word and the head will have
room after this cycle's read. Otherwise it is written into the file, which
refills the head whenever the head will have room one cycle later. The head
feeds the crossbar, so the register file read is never on the path to the
flit register.

A word written into the file can be read one cycle later and reaches the head
two cycles after that. The file is used only while two words are held ahead
of it in the head or in the read in flight, so the head is never empty while
the FIFO holds a word. At its ports the FIFO therefore behaves exactly as a
flop FIFO of 32 entries, including the cycle in which it overflows.

The depth of 32 words is kept because the macro has 32 rows in any case. The
earliest lane holds up to 16 words of skew, and a valid gap on another lane
stops every read while the earliest lane keeps writing, so its fill can grow
past the skew. In flops the eight FIFOs took about 86,000 cells, and even
half the depth would have left the unit too large to lay out as one block.

5.2 Lane crossbar
-----------------

Logical lane k is read from the FIFO head of physical lane ``lane_phys[k]``.
Any permutation, reversal included, is allowed.

5.3 Column classification
-------------------------

In data mode (``flit_en`` high) each column read is classified by its
position, in the priority order below.

1. Marker slot: a stream is open, the column is the first of a flit slot, and
   ``CFG.marker_interval`` flit slots have been received since the stream
   opened or since the last marker slot. The column is removed. A lane whose
   word is not a valid marker carrying its own logical lane number counts one
   marker error. The word is removed all the same.
2. Training slot: the column is the first of a flit slot and every active
   lane holds a valid training word. Logical lane 0 then holds FT_TRAIN where a
   flit would hold its header, which no valid flit does. The column is
   dropped, ``train_col`` pulses and the stream closes.
3. Data: the column is written into the flit register, and the stream opens if
   it was closed. When the last column of a slot is written, ``rx_flit_valid``
   rises for one cycle.

A closed stream opens only on a column whose logical lane 0 word does not have
FT_TRAIN in bits 3:0. A column that fails this test while the stream is closed
is dropped. The first flit after the peer goes active never carries FT_TRAIN
in its header, while a training column damaged on the line still does, so a
damaged column cannot open the stream early and shift the marker count. Once
the stream is open, words with FT_TRAIN at any position, lane 0 included, are
data.

Any other column, including one whose words happen to carry the training or
marker pattern at a data position, passes through unchanged. Columns read
while ``flit_en`` is low are dropped, and the stream stays closed.

5.4 Marker errors
-----------------

Each logical lane has an 8-bit count of consecutive bad markers. A good marker
on the lane clears it, and so does leaving data mode. ``marker_err_evt``
pulses once for every marker slot in which some active lane was bad.
``marker_err_lane`` is registered with it and gives the physical receive lane
(``lane_phys``) of the lowest logical lane that was bad in that slot, for the
error log. It holds its value between events. ``mc_link_phy`` and
``mc_link_phy_rx`` pass it on unchanged beside their ``marker_err_evt``.
``marker_fail`` is high while some count is at or above ``marker_err_limit``
(``MARKER_ERR_LIMIT``, reset value 4), and ``mc_train`` answers it with a
retrain while active.

5.5 Latency
-----------

A column on the PHY pins in cycle t is in the input registers in cycle t+1 and
in the FIFO in cycle t+2. The FIFO read, the crossbar and the classification
feed the flit register, so ``rx_flit_valid`` and ``rx_flit`` are valid in cycle
t+3 at zero skew, counted from the last column of the flit. These are three
register stages. Skew adds the lag of the slowest lane.

6. Verification
===============

The testbench ``tb_lane`` (``make unit U=lane``) runs two directions, each a
``mc_lane_tx`` joined to a ``mc_lane_rx`` by a behavioural lane model. The
testbench plays the part of ``mc_train``. It sends training words, aligns the
receiver, checks the lane numbers it reports, sets the lane map from its own
knowledge of the permutation, and runs flits at x8, x4 (physical lanes 0, 2,
5, 7), x2 (lanes 3 and 6) and x8 again. Each phase sends 1,000 flits and then
returns to training. The marker interval is reduced to 16 so that each phase
holds about 62 markers. The table below gives the two directions.

========= ============ ========================= =================================
Direction Lane order   Skew                      Gaps
========= ============ ========================= =================================
0         Reversed     0 to 16 words, both ends  5% per lane, PHY not ready 10%
                       always present
1         Shuffled     None                      None
========= ============ ========================= =================================

The testbench encodes training words and markers with its own functions. A
monitor on the transmit lanes checks every training word, every marker and
every data word against the accepted flits, and a scoreboard checks that every
flit comes out of the receiver intact and in order. About three flits in eight
contain training words or markers: a training word or marker on one random
lane (lane 0 included), markers on all lanes, training words on lanes 1 to 7,
and training words on lanes 2 to 7. Only the first flit of each phase is given
an idle header, as the framer sends it. The word reported with each training
slot is checked against the lane map. In the x4 phase of each direction two
consecutive markers on logical lane 3 are corrupted, and the first of them
also on logical lane 1, with a marker error limit of 2. The test expects
exactly two marker error events, ``marker_fail`` raised and cleared again by
the next good marker, and no flit lost. It expects ``marker_err_lane`` to give
the receive lane of logical lane 1 with the first event and that of logical
lane 3 with the second, both taken from the lane model's own permutation.
After each phase it expects a training slot to be reported and the stream to
close. In direction
1 it checks that every flit leaves exactly three cycles after its last column
reached the PHY pins.

In direction 0 the skew and the gaps fill the register files of the early
lanes, while in direction 1 every word passes through the FIFO heads alone.
Assertions in ``mc_lane_rx_deskew`` check that the head is never empty while
the FIFO holds a word and that no read is taken from an empty FIFO.

A third instance, ``tb_lane_deskew``, drives one ``mc_lane_rx_deskew`` with
random pushes, pops and clears at rates that change every 800 cycles, and
compares it in every cycle with a flop FIFO model of 32 entries. A push is
dropped when the model holds 32 words, even with a pop in the same cycle.
The run must push into a full FIFO with and without a pop, and into an empty
one.

The test ran on seeds 1, 2 and 3, and passed on each.
