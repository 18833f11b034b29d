===================================
Maratea-C2C Interface Specification
===================================

1. Ports of mc_top_duplex
=========================

Build A is one module, ``mc_top_duplex``, with a single clock. Every port is
synchronous to ``clk`` except ``rst_n``. The parameter ``CFG`` selects the
configuration (``mc_pkg::CFG_A``) and is not meant to be changed by the user.

1.1 Clock and reset
-------------------

The table below lists the clock and reset.

============ ===== ===== ==========================================================
Port         Dir   Width Description
============ ===== ===== ==========================================================
clk          in    1     Core clock, 333 MHz, also the PHY word clock
rst_n        in    1     Active-low reset, asserted asynchronously, released
                         through a two-stage synchronizer
============ ===== ===== ==========================================================

While the internal reset is asserted, and for the two cycles it takes to leave
it, ``s_axis_tready`` is low, ``m_axis_tvalid`` and ``phy_tx_valid`` are low,
``pready`` is low and ``irq`` is low. The first APB transfer or AXI beat may be
presented in the first cycle after ``rst_n`` rises; it is held (not lost) until
the block leaves reset. All registers return to their reset values. A reset of
one instance is seen by its peer as training words arriving while active, and
both sides then go through initialization (section 3.3).

1.2 AXI4-Stream input
---------------------

The input accepts one 64-byte beat per cycle. The table below lists its ports.

================ ===== ===== ======================================================
Port             Dir   Width Description
================ ===== ===== ======================================================
s_axis_tvalid    in    1     Beat valid
s_axis_tready    out   1     Beat accepted when both are high; never depends
                             combinationally on ``s_axis_tvalid``
s_axis_tdata     in    512   Byte k at bits 8k+7:8k
s_axis_tkeep     in    64    Byte enables of the final beat
s_axis_tlast     in    1     Final beat of a packet
s_axis_tdest     in    8     Channel
s_axis_tuser     in    1     Latency class, sampled on the first beat of a packet
tx_chan_ready    out   256   Bit c high: a full beat for channel c will find room
================ ===== ===== ======================================================

A packet is the sequence of beats with one TDEST up to and including TLAST.
Beats of different channels may interleave; the beats of one channel form its
packets in order. Packets of one channel are delivered at the peer in the
order they were accepted here.

A non-final beat carries 64 bytes whatever its TKEEP. The length of a final beat
is the index of its highest set TKEEP bit plus one, and a final beat with TKEEP
zero carries one byte. A beat whose TKEEP is not contiguous from byte 0, or a
non-final beat whose TKEEP is not all ones, is still accepted with that length
and counted as a TKEEP error (event ``tkeep_err``).

Each channel has two staging cells (one beat) of its own and may use up to its
quota (register ``CHAN_QUOTA``) of the shared staging cells, and no more than
the share, which is the free shared staging space shifted right by
``TX_SHARE_SHIFT``. Channels whose packets are not sent therefore leave part
of the shared space to the others, and no channel ever takes a cell reserved
for another. ``tx_chan_ready`` is registered. Bit c is high when a full beat
of channel c fits its quota and share and the shared space still holds one
more beat after it, or when channel c holds no staging cell and has credit
for a full beat. A beat presented for channel c while bit c is high, or in
the cycle after bit c was high, is accepted and can wait only briefly when
no staging bank is free. A second beat presented behind the first on the
bit of an empty, credited channel may wait until that channel's first cells
are sent. A channel without credit therefore never holds the input. A beat
presented later than that on a channel without room may pass the quota by
one beat and then waits at ``s_axis_tready``, which blocks every other
channel behind it. The rules are given in the Staging Buffer chapter,
section 5.

1.3 AXI4-Stream output
----------------------

The output delivers one beat per cycle. The table below lists its ports.

================ ===== ===== ======================================================
Port             Dir   Width Description
================ ===== ===== ======================================================
m_axis_tvalid    out   1     Beat valid; held with stable data until accepted
m_axis_tready    in    1     Beat accepted when both are high
m_axis_tdata     out   512   Byte k at bits 8k+7:8k
m_axis_tkeep     out   64    Contiguous from byte 0; all ones on non-final beats;
                             zero only on the null beat that closes an aborted
                             packet
m_axis_tlast     out   1     Final beat of a packet
m_axis_tdest     out   8     Channel
m_axis_tuser     out   2     Bit 0: latency class. Bit 1: packet aborted because
                             the peer was reset
rx_chan_ready    in    256   Bit c high: the consumer of channel c can take beats
================ ===== ===== ======================================================

Beats of different channels interleave. Within a channel, beats arrive in order
and every packet ends with TLAST. A channel whose ``rx_chan_ready`` bit is low
is not picked, so it never blocks another channel. The ready vector is sampled
when a beat is picked, and at most three beats of a channel appear after the
cycle in which its bit is sampled low.

A packet cut by a reset of the peer ends with a beat that carries TUSER bit 1
and TLAST, and the rest of that packet is never delivered. When every beat of
the packet held so far has already been delivered, that closing beat is a null
beat with TKEEP zero. Otherwise TUSER bit 1 and TLAST ride the last beat held.

1.4 PHY
-------

The PHY side has eight lanes of 64-bit words in each direction. The table below
lists its ports.

================ ===== ===== ======================================================
Port             Dir   Width Description
================ ===== ===== ======================================================
phy_tx_data      out   512   Physical lane n at bits 64n+63:64n
phy_tx_valid     out   1     Words valid
phy_tx_ready     in    1     PHY ready; while low, no word is sent
phy_rx_data      in    512   Physical lane n at bits 64n+63:64n
phy_rx_valid     in    8     Per-lane word valid; a low bit delays that lane only
phy_rx_lock      in    8     Per-lane block lock
phy_rx_ready     in    1     Receive PHY ready
================ ===== ===== ======================================================

Lanes may be connected in any order, reversal included, and with up to 16 words
of skew. The lanes chapter gives the training word and marker formats.

1.5 APB4 and interrupt
----------------------

Registers are reached through an APB4 slave on ``clk``. The table below lists
its ports.

================ ===== ===== ======================================================
Port             Dir   Width Description
================ ===== ===== ======================================================
psel             in    1     Select
penable          in    1     Access phase
pwrite           in    1     Write
paddr            in    12    Byte address; bits 1:0 are ignored
pwdata           in    32    Write data
pstrb            in    4     Byte lane strobes of a write
pprot            in    3     Ignored
prdata           out   32    Read data
pready           out   1     Transfer complete
pslverr          out   1     Error response, with ``pready``
irq              out   1     Level interrupt: any enabled bit of ``INT_STATUS``
================ ===== ===== ======================================================

A transfer to an unmapped address completes with ``pslverr`` and read data of
zero, and changes nothing. Writes take effect per byte lane as ``pstrb``
selects. Accesses to the channel table registers and reads of ``STAT_LO``
insert wait states. Other accesses complete without wait states.

2. Registers
============

The table below lists the registers of ``mc_top_duplex``. Access types are RW
(read and write), RO (read only, writes ignored), W1C (write one to clear), WC
(any write clears), WO (write only, reads zero) and RS (read only, a read has
the side effect stated in section 2.3).

======== ================= ====== ============ =============================================
Offset   Name              Access Reset        Fields
======== ================= ====== ============ =============================================
0x000    ID                RO     0x4D433243   Block identifier
0x004    VERSION           RO     0x00010000   Major 31:16, minor 15:0
0x008    CTRL              RW     0x00000001   0: LINK_EN. 1: RETRAIN, write 1 to request a
                                               retrain, reads 0
0x00C    STATUS            RO     0            2:0 STATE, 5:4 TX_WIDTH, 7:6 RX_WIDTH,
                                               15:8 TX_LANES, 23:16 RX_LANES
0x010    LANE_MAP          RO     0            23:0, logical lane of physical lane i at 3i+2:3i
0x014    INT_STATUS        W1C    0            10:0, bit k set by interrupt source k
                                               (section 2.2)
0x018    INT_ENABLE        RW     0            10:0, bit k enables INT_STATUS bit k onto
                                               ``irq``
0x01C    ERR_LOG           WC     0            31: VALID. 26:24 KIND of the first logged
                                               error since the last clear. 15:0 MORE,
                                               logged errors after the first, saturating
                                               at 0xFFFF
0x020    REPLAY_TIMER      RW     640          15:0, cycles without progress before a replay
0x024    NAK_TIMER         RW     512          15:0, cycles before a NAK may be repeated
0x028    REPLAY_LIMIT      RW     8            7:0, replays without progress before a retrain
0x02C    TRAIN_TIMEOUT     RW     65536        23:0, cycles per training attempt
0x030    SHARE_SHIFT       RW     0            3:0, borrow share is pool_free >> SHARE_SHIFT
0x034    RELEASE_IDLE      RW     1024         15:0, idle cycles before surplus credit is released
0x038    RELEASE_FLOOR     RW     16           11:0, credits an idle channel keeps.
                                               A value below 2 acts as 2 and reads
                                               back as written
0x03C    MARKER_ERR_LIMIT  RW     4            7:0, marker errors that force a retrain
0x040+4i COUNT[i]          WC     0            Bits 31:0 of link counter i, i = 0 to 15
                                               (section 2.1)
0x080    CHAN_SEL          RW     0            7:0, channel of the table registers below
0x084    CHAN_RESV         RW     4            11:0, receive reservation in cells
0x088    CHAN_CAP          RW     512          11:0, receive borrow cap in cells
0x08C    CHAN_QUANTUM      RW     256          15:0, DRR quantum in bytes. A value
                                               below 68 is stored and read as 68
0x090    CHAN_QUOTA        RW     512          9:0, shared staging cells at most
0x094    ERR_INFO          RO     0            7:0 CHANNEL, 8 CHANNEL_VALID, 25:16 SEQ,
                                               31 SEQ_VALID, of the error in ERR_LOG
0x098    COUNT_HI          RO     0            15:0, bits 47:32 of the link counter whose
                                               low word was read last
0x09C    TX_SHARE_SHIFT    RW     2            3:0, staging share is the free shared
                                               staging cells >> TX_SHARE_SHIFT
0x0A0    COUNT[16]         WC     0            Bits 31:0 of link counter 16
0x0A4    COUNT[17]         WC     0            Bits 31:0 of link counter 17
0x0C0    STAT_SEL          RW     0            7:0 CHANNEL, 10:8 COUNTER, 16 CLEAR_ON_READ
0x0C4    STAT_LO           RS     0            Bits 31:0 of the selected channel counter
0x0C8    STAT_HI           RO     0            Bits 63:32 of the value last read through
                                               STAT_LO
0x0CC    STAT_CLEAR        WO     0            7:0 CHANNEL, 8 ALL. A write clears the five
                                               counters of CHANNEL, or of every channel
                                               when ALL is set
======== ================= ====== ============ =============================================

STATE encodes reset (0), waiting for the PHY (1), discovery (2), exchange (3),
active (4), retrain (5) and down (6). The widths encode none (0), x2 (1), x4 (2)
and x8 (3), and they are the current lane width of each direction. Bit i of
RX_LANES is set while physical receive lane i is healthy and identified.

The four channel table registers read and write the entry of the channel in
``CHAN_SEL``. The reset values apply to every channel. ``CHAN_RESV`` may be
written only while STATE is not active. A write while active completes with
``pslverr`` and changes nothing, because a reservation changed under traffic
would break the sum of windows. A write while the link is not active moves the
channel's reservation toward the new value by one cell per cycle, as the credit
rules chapter states, and a raise stops where the free pool runs out, so the
register can read back lower than written. The sum of all reservations must
not exceed 2,048 cells.

2.1 Link counters
-----------------

The link counters are listed below. A traffic counter (T) is 48 bits wide and
wraps to zero. Every other counter is 32 bits wide and saturates at
0xFFFFFFFF. Each counter counts at most one per cycle, except rec_drop, which
counts both records when two are dropped in one cycle. A read of ``COUNT[i]``
returns bits 31:0 and loads bits 47:32 of the same counter into ``COUNT_HI``
in the same cycle, so the two reads form one 48-bit value. ``COUNT_HI`` reads
zero after a read of a 32-bit counter.

=== ============== == =============================================================
i   Counter        T  Counts
=== ============== == =============================================================
0   flit_tx        T  Flits sent, counted when the flit passes to the lanes, so a
                      flit held while ``phy_tx_ready`` is low is already counted
1   data_tx        T  Data flits sent, new or replayed, counted as flit_tx
2   flit_rx        T  Flits received, good or bad
3   crc_err           Flits received with a bad CRC or type
4   seq_err           Data flits received out of sequence while the link is active
5   nak_tx            NAKs sent
6   nak_rx            NAKs received
7   replay            Go-back-N replays that resend at least one flit, after a NAK,
                      the replay timer or a resume
8   replay_limit      Replay limits reached, each requesting a retrain
9   retrain           Retrains entered
10  rec_drop          Records dropped for lack of credit, for an SOP inside an
                      open packet, or as the second release record of a payload
11  marker_err        Alignment markers missing or corrupt
12  tkeep_err         Input beats with a malformed TKEEP
13  train_timeout     Training attempts timed out
14  link_up           Entries to the active state
15  link_down         Exits from the active state
16  data_rx        T  Data flits accepted in sequence
17  degrade           Entries to the active state at a narrower width than the
                      previous active period in either direction (x8 after reset)
=== ============== == =============================================================

An event in cycle t is counted at the end of cycle t+1 and is seen by a read
whose setup cycle is t+2 or later.

2.2 Interrupt and error log
---------------------------

``irq`` is high while any bit of ``INT_STATUS`` and the same bit of
``INT_ENABLE`` are both set. The interrupt sources are listed below. Sources 0
to 5 are the logged errors, and their index is also the KIND of ``ERR_LOG``.
Every other event is counted only.

=== ============== ===============================================================
k   Source         Set by
=== ============== ===============================================================
0   CRC_ERR        Counter 3, ERR_INFO.SEQ holds the expected sequence
1   SEQ_ERR        Counter 4, ERR_INFO.SEQ holds the expected sequence
2   REC_DROP       Counter 10, ERR_INFO.CHANNEL holds the record's channel
3   MARKER_ERR     Counter 11, ERR_INFO.CHANNEL holds the physical lane
4   TKEEP_ERR      Counter 12, ERR_INFO.CHANNEL holds the beat's TDEST
5   TRAIN_TIMEOUT  Counter 13
6   LINK_UP        Counter 14
7   LINK_DOWN      Counter 15
8   RETRAIN        Counter 9
9   DEGRADE        Counter 17
10  REPLAY_LIMIT   Counter 8
=== ============== ===============================================================

``ERR_LOG`` holds the first logged error after reset or after the last write to
it. When several logged errors occur in one cycle, the lowest KIND is recorded
and the others are counted in MORE. Every logged error after the first adds one
to MORE. ``ERR_INFO`` describes the recorded error and is cleared with
``ERR_LOG``. The expected sequence is the receiver's next expected sequence in
the cycle the error was counted. For a marker error, ERR_INFO.CHANNEL holds the
physical lane of the lowest logical lane whose marker failed. Every dropped
record is counted and is a logged error, however long a burst of drops lasts.
When two records are dropped in one cycle, ERR_INFO.CHANNEL holds the channel
of the earlier one, and the other adds one to MORE.

2.3 Channel statistics
----------------------

Every channel has the five counters below, selected by ``STAT_SEL.COUNTER``.
They count at the ports of the block, whatever happens to the packet inside it.

======= ============ ====== ====================================================
COUNTER Name         Width  Counts
======= ============ ====== ====================================================
0       TX_PACKETS   48     Input beats accepted with TLAST
1       TX_BYTES     56     Bytes of accepted input beats: 64 for a non-final
                            beat, the final-beat length of section 1.2 otherwise
2       RX_PACKETS   48     Output beats delivered with TLAST, aborted or not
3       RX_BYTES     56     Bytes of delivered output beats, the number of set
                            TKEEP bits
4       RX_ABORTS    48     Output beats delivered with TLAST and TUSER bit 1
======= ============ ====== ====================================================

Counters wrap to zero at their width. A read of ``STAT_LO`` returns bits 31:0
of the counter that ``STAT_SEL`` selects, loads bits 63:32 into ``STAT_HI``
and, when CLEAR_ON_READ is set, clears that one counter. Its transfer has wait
states (three or four). If it completes in cycle P, its value counts every beat
accepted or delivered in cycle P-6 or earlier and no later beat. An access to
``STAT_LO`` with a COUNTER of 5 to 7 completes without wait states, with
``pslverr`` and read data zero, and changes nothing. A write to ``STAT_LO`` with
a valid COUNTER completes without wait states and changes nothing.

A write to ``STAT_CLEAR`` with access cycle A clears the selected counters of
every beat accepted or delivered in cycle A-2 or earlier. Later beats are
counted from zero. A clear of every channel takes effect at once.

2.4 Registers of the build B tops
---------------------------------

Each build B top has the register block of build A with the registers of its
own half only. An access to a register that its top lacks is an access to an
unmapped address. The registers and counters that differ are listed below.
Every other register is present in both tops.

=================================================== ========== ==========
Registers and counters                              mc_top_tx  mc_top_rx
=================================================== ========== ==========
REPLAY_TIMER, REPLAY_LIMIT, RELEASE_IDLE,           yes        no
RELEASE_FLOOR, CHAN_QUANTUM, CHAN_QUOTA,
TX_SHARE_SHIFT
NAK_TIMER, SHARE_SHIFT, MARKER_ERR_LIMIT,           no         yes
CHAN_RESV, CHAN_CAP
COUNT[0, 1, 6, 7, 8, 12]                            yes        no
COUNT[2, 4, 5, 10, 11, 16]                          no         yes
Channel statistics COUNTER 0 and 1                  yes        no
Channel statistics COUNTER 2, 3 and 4               no         yes
=================================================== ========== ==========

COUNT[3] is present in both tops. At ``mc_top_tx`` it counts sideband frames
dropped for a bad CRC-8 or type, as the build B chapter states. A ``STAT_LO``
read of a counter that the top lacks answers like a COUNTER of
5 to 7. The interrupt sources of absent counters never set. ``STATUS`` shows
the fields of the top's own direction and reads zero in the others, and
DEGRADE compares the width of that direction only.

3. Outcomes of simultaneous requests
====================================

3.1 Registers
-------------

The outcomes below are fixed. The cycle of a write is its access cycle, the
cycle with ``pready`` high.

- A W1C write to ``INT_STATUS`` in the cycle a source sets the same bit leaves
  the bit set.
- A write to ``COUNT[i]`` in the cycle event i is counted leaves the counter at
  one.
- A write to ``ERR_LOG`` in the cycle a logged error is counted leaves that
  error recorded, with MORE counting the other logged errors of that cycle.
- A write to a timer register takes effect for the next time the timer is
  started, and a running timer is not restarted.
- A ``STAT_LO`` read of a channel that the statistics engine is adding into
  its RAM in the same cycles returns the exact count. The engine forwards the
  pending sum, so no increment is lost or counted twice.
- A clear (``STAT_CLEAR`` or CLEAR_ON_READ) that meets an increment or a flush
  of the same counter keeps the increments of beats after the cycle stated in
  section 2.3 and discards every earlier one, including those in flight to
  the RAM.

3.2 Channels
------------

The following outcomes are fixed.

- A credit update and a grant for one channel in one cycle both take effect.
  The available credit after that cycle is the old value plus the accepted
  increase less the records granted, and the grant is decided on the old value.
- A beat for a channel at its quota waits at ``s_axis_tready`` until a cell of
  that channel is sent. It is never dropped.
- A channel whose ``rx_chan_ready`` bit falls can still receive the beats
  already picked, at most the number stated in the receive buffer chapter.
- Beats of different channels at the input and at the output are served in an
  order that is free, within the priority rules of the scheduler and the
  output arbiter. The order within one channel is fixed.

3.3 Link events
---------------

A retrain keeps sequence, acknowledge, replay and credit state, and no packet is
lost, duplicated or reordered. A reset of one instance initializes both. The
instance that was not reset keeps every complete packet it holds and delivers
it, and aborts packets it holds only in part (TUSER bit 1). Packets that it had
sent in part or in full, but that the reset instance had not yet delivered, are
lost. Packets not yet started are sent after initialization.

An instance closes the packets cut by an initialization one channel per
cycle, once a free cell is available. If a second initialization is owed
before that is done, for example after a second reset of the peer, the
instance completes the handshake only when every packet cut by the first one
is closed. Each packet that was open at either initialization then ends with
exactly one beat that carries TUSER bit 1, and each packet that completed
between the two is delivered whole. A retrain that keeps protocol state is
never held this way.

4. Ports of the build B tops
============================

Build B is two modules. ``mc_top_tx`` sends data lanes and receives the
sideband, and ``mc_top_rx`` receives the data lanes and drives the sideband.
Both take ``CFG = mc_pkg::CFG_B``. The core ports of each top (clock and reset,
AXI4-Stream, PHY, APB4 and interrupt) have the names, widths and behaviour of
section 1, less the groups listed as absent below.

4.1 mc_top_tx
-------------

``mc_top_tx`` has the clock and reset, the AXI4-Stream input with
``tx_chan_ready``, the PHY transmit ports, and APB4 with ``irq``. It has no
AXI4-Stream output and no PHY receive ports. Its sideband receive ports are
listed in the table below.

============== ===== ===== ========================================================
Port           Dir   Width Description
============== ===== ===== ========================================================
sb_rx_clk      in    1     Forwarded sideband clock, 125 MHz
sb_rx_rst_n    in    1     Active-low reset of the sideband receive domain,
                           asserted asynchronously
sb_rx_sync     in    1     High in the first clock cycle of each frame
sb_rx_data     in    4     DDR data, sampled on both edges of ``sb_rx_clk``
============== ===== ===== ========================================================

4.2 mc_top_rx
-------------

``mc_top_rx`` has the clock and reset, the AXI4-Stream output with
``rx_chan_ready``, the PHY receive ports, and APB4 with ``irq``. It has no
AXI4-Stream input and no PHY transmit ports. Its sideband transmit ports are
listed in the table below.

============== ===== ===== ========================================================
Port           Dir   Width Description
============== ===== ===== ========================================================
sb_clk         in    1     Sideband source clock, 125 MHz, unrelated to ``clk``
sb_rst_n       in    1     Active-low reset of the sideband transmit domain,
                           asserted asynchronously
sb_tx_clk      out   1     Forwarded clock, ``sb_clk`` through the DDR output
                           wrapper, edge aligned with the data
sb_tx_sync     out   1     High in the first clock cycle of each frame
sb_tx_data     out   4     DDR data, changing on both edges of ``sb_tx_clk``
============== ===== ===== ========================================================

The forwarded clock leaves edge aligned with the data. The board, or the
sideband model of the testbench, delays it by a quarter period (2 ns) so that
each edge samples the middle of a data half cycle.

4.3 Sideband frame
------------------

A frame is 64 bits sent in eight ``sb_tx_clk`` cycles, four bits per edge.
Edge k of the frame (the rising edge of cycle k/2 for even k, the falling edge
for odd k) carries frame bits 4k+3:4k on data wires 3:0. ``sb_tx_sync`` is high
for the first cycle of each frame and low for the other seven. Frames follow
each other without gaps. The fields are listed in the table below.

====== ======= =======================================================================
Bits   Field   Contents
====== ======= =======================================================================
3:0    type    0x1 acknowledge only, 0x2 with one credit update, 0x3 with two,
               0x8 training; other values are dropped as bad frames
4      nak     Go-back-N from ``ack`` (normal frames)
14:5   ack     Next expected sequence of the receiver
34:15  cred0   Credit update: channel at 22:15, limit at 34:23
54:35  cred1   Credit update: channel at 42:35, limit at 54:43
55     rsvd    Zero
63:56  crc     CRC-8 of bits 55:0
====== ======= =======================================================================

The CRC-8 uses the polynomial x^8 + x^2 + x + 1 (0x07) with an initial value of
zero, no reflection and no final inversion, over the seven bytes of bits 55:0
taken from byte 0 (bits 7:0) up, each byte most significant bit first. A frame
with a bad CRC or an unknown type is dropped, and the transmit side keeps the
last good values. The training frame reuses bits 55:4 for the exchange message
given in the training chapter.
