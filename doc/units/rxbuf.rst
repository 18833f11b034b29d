=========================
Receive buffer (mc_rxbuf)
=========================

1. Design
=========

The receive buffer takes the payloads of accepted data flits from
``mc_rxchk``, cuts them into records and stores each data record as one
32-byte cell. Cells of a channel are delivered on the AXI4-Stream output as
64-byte beats, at most one beat per cycle, chosen by an output arbiter that
honors the per-channel ready vector. A channel whose consumer is stalled only
holds its own cells, so it never blocks another channel.

The unit is built from the modules below.

- ``mc_rxbuf_parse`` splits a 52-byte payload into at most two complete
  records and keeps one partial record for the next flit.
- ``mc_rxbuf`` holds the check stage, which applies the credit and packet
  rules of section 4.2 and raises the credit events of every record, and a
  record FIFO of ``CFG.rx_rec_fifo_depth`` (8) entries for cells that cannot
  be placed at once and for abort entries. It also contains the eight
  single-port cell banks of 256 x 256 bits, the credit events and the drop
  report.
- ``mc_rxbuf_place`` chooses the cells for up to two records per cycle from
  the free bitmaps, pairs cells into beats and keeps each channel's waiting
  first cell. It prepares one placement for each outcome of the check, and
  the check selects one of them (section 6.3).
- ``mc_rxbuf_link`` links each finished beat behind its channel's last beat
  and keeps the tail pointers, the two link files and their selector.
- ``mc_rxbuf_arb`` picks one channel per cycle, for a beat or a flag beat,
  from a busy flag and an abort flag per channel, and keeps each channel's
  count of beats not yet picked and the class of its head beat and of the
  beat behind it.
- ``mc_rxbuf_ahead`` holds the class of each beat at the first cell of the
  beat two ahead of it, for the class registers of the arbiter.
- ``mc_rxbuf_out`` reads the picked beat, assembles it and keeps it in a
  three-entry output queue until the consumer takes it. It also builds the
  flag beats that close aborted packets.
- ``mc_rxbuf_abort`` holds the abort flag of each channel and the abort bit
  of each cell (section 5.2).
- ``mc_onehot`` decodes channel and cell numbers into the one-hot
  enables of the per-channel and per-cell registers.

The buffer is organized in beats rather than cells. A beat is either two cells
of one packet, or a single cell that ends its packet. Beat boundaries are
fixed when the cells are written, so the reader never has to look ahead. The
descriptor of every beat (its cells, length of the last cell, TLAST, class and
abort flag) is stored at the first cell of the beat before it, in two
2048-entry register files with a one-bit selector per cell, because two beats
can close in one cycle. The descriptor of each channel's head beat is held in
a per-channel register, so the reader starts a read directly from the grant.
Section 6 describes where this state is held.

2. Ports
========

The ports are listed below. ``N`` is ``CFG.channels`` (256).

================ ===== ======== ======================================================
Port             Dir   Width    Description
================ ===== ======== ======================================================
clk              in    1        Core clock
rst_n            in    1        Active-low asynchronous reset
link             in    struct   ``mc_link_ctl_t``, only ``init`` is used
acc_valid        in    1        An accepted data flit payload is present
acc_payload      in    416      Payload bytes 0 to 51, byte j at bits 8j+7:8j
room             out   1        Two more records fit behind everything accepted
unused           in    N x 11   Unused credit U of each channel (section 4.2)
evt              out   struct   ``mc_rx_evt_t`` credit events to ``mc_credgen``
m_tvalid         out   1        Beat valid, held with stable data until accepted
m_tready         in    1        Beat accepted when both are high
m_tdata          out   512      Byte k at bits 8k+7:8k
m_tkeep          out   64       Contiguous from byte 0
m_tlast          out   1        Last beat of a packet
m_tdest          out   8        Channel
m_tuser          out   2        Bit 0 class, bit 1 packet aborted (section 5)
rx_chan_ready    in    N        Channel may be picked
drop_evt         out   1        One or two records dropped in the check cycle before
drop_second      out   1        Two records dropped, only with ``drop_evt``
drop_chan        out   8        Channel of the earlier record that ``drop_evt``
                                reports
sweep_busy       out   1        Aborts of the last ``link.init`` still to be placed
================ ===== ======== ======================================================

3. Pipeline and Performance
===========================

A record moves through the stages below. Cycle a is the cycle in which
``acc_valid`` is high for the flit that completes the beat.

===== ========================================================================
Cycle Stage
===== ========================================================================
a     Parse, records and partial registered
a+1   Check, receive and release events, placement, cell write, beat counts,
      head classes
a+2   Arbiter pick among eligible channels by head class
a+3   Grant register, cell RAM and link reads
a+4   RAM data, beat assembled into the output queue, free events on ``evt``
a+5   ``m_tvalid`` with the beat on the port
===== ========================================================================

The latency from ``acc_valid`` of a packet's last flit to TLAST valid on the
port is therefore 5 cycles into an idle buffer with the consumer ready. No
bypass of the RAM is used. A beat whose two cells share a bank takes one more
cycle.

The check outcome is the late signal of cycle a+1. The placement and the
per-channel enables of the closing beats are prepared for every outcome, and
the outcome only selects among them (section 6.3). The events of the check
take only their valid bits from the outcome.

The placement stage writes two cells per cycle and closes up to two beats per
cycle, and the reader delivers one beat per cycle, also to a single channel.

4. Rules
========

4.1 Records
-----------

A record header is two bytes and never straddles two flits. A first header
byte of zero, or a single byte left at the end of a payload, ends the parse
of that payload. A record whose data continues past the payload is kept as
the partial record and completes in the next accepted flit. At most two
records end in one flit. A third end is a protocol error, is reported by the
assertion ``a_two_ends`` and is not handled.

The parser finds the record headers with a one-hot chain. Each payload
position decodes the record that a header there would start, into the
position after that record or the end of the payload. The first header
position is known from registers (zero, or the remainder of the partial
record), and two steps of the chain select the second and third headers. The
data of a complete record is cut from the payload by a byte shifter with one
stage per offset bit. The first record's offset depends on registers only.
A partial record is kept as a copy of the last 31 payload bytes, taken from
fixed positions, and its data offset among them. Its cell is joined with the first
bytes of the next payload by a second shifter on that registered offset, so
the cycle that finds the partial record only selects its header and offset.

4.2 Credit and packet checks
----------------------------

Each complete record is checked in order. A release record needs its count of
credit, which is its length field plus one, and every other record needs one
credit. The outcomes are listed below, and the first row that applies is
taken. The credit left on the channel is defined after the table.

============================================ ===================================
Record                                       Outcome
============================================ ===================================
Needs more credit than is left               Dropped, ``drop_evt``, no event,
                                             open packet aborted
Second release record of a cycle             Dropped, ``drop_evt``, no event
Release (SOP, no EOP, length field below 31) No cell, release event
SOP while the channel has an open packet     Dropped, ``drop_evt``, no event,
                                             open packet aborted
No SOP and no open packet                    Discarded, receive event with
                                             ``recv_disc``
Otherwise                                    Stored, receive event
============================================ ===================================

A payload carries at most one release record (chapter Link Formats, section
3.1), and ``evt`` has one release event per cycle. The release channel and
count on ``evt`` are taken from the headers before the check outcome is known,
so the second of two release records in one cycle is dropped, whether or not
the first one passes.

A packet is open from a stored SOP record to its stored EOP record. A dropped
release record leaves the channel state unchanged. A dropped data record on a
channel with an open packet closes that packet as aborted (section 5.3), so
the consumer never takes a packet with a hole as good. The later records of
that packet carry no SOP and find no open packet, so they are discarded, or
dropped when they exceed the credit, until the next SOP record. The drops of a
check cycle are reported together in the next cycle. ``drop_evt`` is high when
one or two records were dropped, ``drop_second`` is high as well when both
were, and ``drop_chan`` holds the channel of the earlier dropped record. No
drop waits for a later cycle, so a burst of any length is reported in full.
The statistics count both records of a cycle and log the channel on
``drop_chan`` (chapter mc_csr Registers, section 5).

``mc_credgen`` drives ``unused`` from its U registers, and U in cycle t
includes every event on ``evt`` up to cycle t-2. The unit registers the input
to keep the lookup by channel out of the event path, so the check in cycle t
reads U as of the events up to cycle t-3. The credit left for a record is that
value less the credit taken by the items below, all on the record's channel:

- the records stored or released in cycles t-2 and t-1, one credit for a
  stored record and ``rel_count`` for a release;
- the first record of the same cycle, when it is stored or released.

A discarded record takes nothing from U, because ``mc_credgen`` applies it as
a receive and a free at once, so it is not among the items. It still needs one
credit at its own check.

A release lowers U only by the cells that it returns to the pool and raises L
by the rest (chapter Credit Rules, section 3.3). The check takes its whole
count until U shows it, because the peer has given up the whole count.
Increases of U reach the check up to three cycles after their event. A legal
record cannot depend on them that early, because a raised limit first has to
reach the peer in a header. The check therefore keeps every record that the
peer sends within its credit, and it never keeps a record beyond U, so no
channel receives more than its limit whatever the peer sends.

The four items of cycles t-2 and t-1 and the record's own need are summed
from registers by a balanced adder tree of five terms while U is looked up by
the registered channel, and only the compare follows the lookup. The
second record is compared both with and without the first record's credit,
and the first record's outcome selects the result.

4.3 Cell placement
------------------

Reads take their banks first. The grant is registered one cycle ahead of its
RAM read, so the writer sees the banks being read at the start of the cycle
and places its cells in other banks that have a free cell. Each bank has a
free bitmap, and a cell takes the lowest free address of its bank. The first
bank tried rotates every cycle.

The second cell of a beat goes to a bank other than the first cell's bank.
It shares the first cell's bank only when no other bank has a free cell, and
the reader then takes two cycles for that beat. A cell that finds no allowed
bank waits in the record FIFO.

4.4 Beats
---------

A cell that ends its packet while no first cell is waiting forms a beat of
one cell. Any other first cell waits for the next cell of its channel. The
output fields of a beat are listed below.

============ =================================================================
Field        Value
============ =================================================================
TDATA        First cell in bytes 0 to 31, second cell in bytes 32 to 63
TKEEP        Bytes of the record data, from byte 0, or zero for a flag beat
TLAST        The beat holds the EOP record, or closes an aborted packet
TDEST        Channel
TUSER[0]     Class bit of the records
TUSER[1]     The beat closes a packet aborted by initialization or by a
             lost record
============ =================================================================

Bytes of TDATA outside TKEEP are zero.

4.5 Output arbiter
------------------

A channel is eligible when its ``rx_chan_ready`` bit is set and it holds at
least one complete beat that has not been picked. Channels whose head beat is
of the latency class are served first. Within each class the channels are
served round robin, starting above the last channel served. Beats of different
channels interleave freely, and one channel can be picked in every cycle.

Each channel has a 12-bit count of beats not yet picked and a busy flag that
is set exactly when the count is not zero. The pick reads only the busy
flags. In every cycle a channel's count moves by its new beats, at most two,
less one when it is picked. The four possible counts and flags are formed from
registers and the new beats, and the pick only selects among them, so the
count update adds no carry chain to the pick path. The pick finds the lowest
request above the round-robin mask with a parallel prefix OR over the 256
requests, and the same prefix gives the mask for the next pick.

The pick reads the class of each channel's head beat from a register of the
arbiter, which holds the class of the beat behind the head as well. The head
descriptor register cannot serve the pick, because it follows the pick by
two cycles, the time of the link read. The class registers are kept as
listed below, where a beat's position counts the beats of its channel not
yet picked ahead of it when it closes.

=============================== ==============================================
Event                           Update
=============================== ==============================================
Beat closes at position 0       Its class is the head class
Beat closes at position 1       Its class is the class behind the head
Beat closes further back        Its class is written to a bit of the beat
                                two ahead, at that beat's first cell
Grant of a channel              The bit of the granted beat is read and
                                becomes the class behind the head
Pick of a channel               The class behind the head becomes the head
                                class, or the bit read by a grant of the same
                                channel in that cycle when there is one
=============================== ==============================================

A closing beat takes precedence over the bit read by a grant in the same
cycle, and a beat that closes at position 1 in the cycle of a pick of its
channel becomes the head class directly. The bits are written one cycle
after the beat closes, by the link address of the channel's previous beat,
and a read in that cycle is forwarded, so the lookup and the 2,048-way
decoder start from registers. The arbiter therefore acts on the true class
of every head beat, also when one channel is picked in consecutive cycles.

``rx_chan_ready`` is sampled in the pick cycle. No more than 3 beats are picked
and not yet accepted over all channels, because the output queue holds three
beats, so after the cycle in which a channel's ready bit is sampled low, at
most 3 beats of that channel leave the port, whatever ``m_tready`` does.

A channel with its abort flag set (section 5.2) holds a flag beat ahead of
all of its beats. Its beats are not eligible while the flag is set, and the
channel is eligible for the flag beat when its ready bit is set. The flag
beat takes part in the pick with the class of the flag (TUSER[0] of the flag
beat), so the latency rule and the round robin above apply to flag beats
exactly as to other beats. A flag pick does not move the beat count or the
class registers of its channel. It takes the grant slot of the next cycle
but reads no cell, and it counts against the three beats of the output
queue like any other beat. The flag is cleared in the cycle of its pick, so
the channel's own beats can be picked in the next cycle. The assertion
``a_flag_class`` requires the class of each flag beat to equal the class on
which the arbiter picked it.

4.6 Credit events
-----------------

Every record that passes the check raises its event on ``evt`` in the check
cycle. The events of each outcome are listed below.

========== ================================================================
Outcome    Event in the check cycle
========== ================================================================
Stored     ``recv_valid`` and ``recv_chan``
Discarded  ``recv_valid``, ``recv_chan`` and ``recv_disc``
Released   ``rel_valid``, ``rel_chan`` and ``rel_count`` (length field plus
           one)
Dropped    None, the drop is reported on ``drop_evt`` in the next cycle
========== ================================================================

``mc_credgen`` applies a discard as a receive and a free of the same record
at once (chapter Credit Rules, section 3.3). A discard therefore never enters
the record FIFO and needs no free slot. Free events come from the reader only,
one for every cell read from the RAM, in the cycle after the read. A flag
beat raises no event, because it holds no cell.

``mc_credgen`` looks up its channel state by ``recv_chan``, ``free_chan`` and
``rel_chan`` in the cycle it receives them, and reads the valid bits and
``recv_disc`` behind its input register. ``recv_chan``, ``rel_chan`` and
``rel_count`` are therefore taken from the parsed record registers, and only
the valid bits and ``recv_disc`` wait for the check outcome. The free events
are registered before ``evt``, so the grant and the read stage stay off that
path.

4.7 Room
--------

``room`` is high when the records already in the FIFO, those in the parse
register, two for a flit in the parse stage and two more still fit into the
record FIFO. It is computed from registers and ``acc_valid``. A flit may
follow only a cycle in which ``room`` was high.

5. Initialization and Aborted Packets
=====================================

5.1 Initialization
------------------

A ``link.init`` pulse flushes the parse stage, so the partial record and
records not yet checked are discarded without credit events. Every open packet
is closed and marked for abort. Records checked before the pulse are still
placed. After them, the placement stage closes one aborted packet per cycle as
section 5.2 describes. Cells and abort entries of records that arrive after
the pulse wait in the record FIFO until every abort is placed. Complete
packets held in the buffer are delivered normally. The aborts take one cycle
per open channel, at most 256 cycles after the records ahead of them, and
never wait for a free cell.

``sweep_busy`` tells the training state machine that aborts are still to be
placed. It is a register that follows the internal abort bits one cycle
late. It rises in the second cycle after a ``link.init`` pulse that finds an
open packet, and it falls in the second cycle after the cycle in which the
last abort is placed. While it is high the state machine holds an owed
initialization in the exchange (chapter Link Training, section 6.4), so the
next ``link.init`` pulse always finds every abort placed. The records that
waited behind the sweep are then placed ahead of the aborts of the new pulse,
as any record checked before a pulse. A pulse that arrives while aborts are
pending is a protocol error, reported by the assertion
``a_init_after_sweep``.

``mc_credgen`` applies every event on ``evt`` from the cycle after the pulse
to the new limits. A release of the closed epoch there would lower U below
the limit just sent to the peer, which would then lose records it sends within
that limit. Releases and discards raise their events in their check cycle,
and the pulse empties the parse register, so no event of a record checked
before the pulse follows it. The assertion ``a_init_no_release`` checks this
for releases. Cells checked before the pulse keep their free events, because
the initialization leaves their cells charged to the channel.

After initialization a record without SOP on a channel with no open packet
is discarded and its credit returned, as in section 4.2.

5.2 Closing an aborted packet
-----------------------------

An aborted packet is closed without taking a cell, so every occupied cell
stays charged to the credit of its channel. The close takes the first of the
forms below that applies, judged in the close cycle. No record is placed in
that cycle.

================================== ==========================================
Channel state at the close         Close
================================== ==========================================
First cell of the packet waiting   The cell becomes a one-cell beat with TLAST
                                   and TUSER[1]
Beats not yet picked               The last beat, which holds the packet's
                                   last cell, leaves with TLAST and TUSER[1]
No beat left to pick               The abort flag of the channel is set, and
                                   a flag beat with TKEEP zero, TLAST and
                                   TUSER[1] is sent
================================== ==========================================

A beat that is not yet picked is marked through the abort bit of its first
cell, set at the tail pointer of the channel. The reader looks the bit up in
the cycle after the grant and ORs it into TLAST and TUSER[1]. The bit is
cleared when its cell is taken again, which is never earlier than the cycle
after the read, so a read never misses it. A beat that was picked before the
close, but has not left the port, is followed by a flag beat instead. The
flag beat goes ahead of every later beat of its channel, because the channel
is not eligible for beats while its flag is set (section 4.5). A channel
needs a flag only when it has no beat to pick, and its next close needs a
placed cell, which cannot be picked while the flag waits, so a channel never
holds two flags. The assertion ``a_one_flag`` checks this. TUSER[0] of a flag
beat is the class of the channel's last waiting first cell, which belongs to
the aborted packet.

5.3 Lost records
----------------

A data record dropped by the check on a channel with an open packet closes
that packet (section 4.2). The record is replaced by an abort entry in the
record FIFO, in its own place, so the close follows the records of the packet
ahead of it and precedes the records behind it. ``room`` needs no change
because the entry takes the slot that the record would have taken. A check
cycle that makes an abort entry places only records already in the FIFO,
and its stored records join the FIFO behind the entries ahead of them. An
abort entry at the head of the FIFO closes its packet as in section 5.2,
and no record is placed beside it. The drop itself is reported on
``drop_evt`` and counted as any other drop.

5.4 Buffer bound
----------------

The assertion ``a_cells_within_buffer`` checks in every cycle that the cells
taken in the banks, plus the cells waiting in the record FIFO, plus the
credit that the check would still grant over all channels, never exceed the
2,048 cells. The credit is that of section 4.2, the registered U less the
takes it does not show yet. The taken cells are a running count of the
writes and read frees. U is an input that can move on every channel in one
cycle, at an initialization, so the assertion sums it over all channels. It
is in ``mc_rxbuf`` and runs in every simulation that contains the unit, and
synthesis leaves it out.

6. Storage
==========

6.1 Arrays
----------

The cell data and the beat links are held in memory macros, and the state
that a cycle reads or writes at several places is held in flip-flops. The
arrays are listed below. The macro column applies when ``MC_FAKERAM`` is
defined, as in synthesis.

================== ================== ============ ====================================
Array              Entries x bits     Wrapper      Macros (ASAP7)
================== ================== ============ ====================================
Cell banks         8 x 256 x 256      mc_ram_sp    8 ``fakeram7_256x256``
Link files         2 x 2,048 x 32     mc_rf_1r1w   32 ``fakeregfile_128x64``, 16 rows
                                                   per file, 32 of 64 bits used
Link selector      2,048 x 1          flip-flops
Free bitmap        2,048 x 1          flip-flops
Per-channel state  256 x 28           flip-flops   open, abort, half, class, pending
                                                   first cell, tail cell, abort flag
                                                   and its class
Cell abort bits    2,048 x 1          flip-flops   last beat of an aborted packet
Head descriptors   256 x 32           flip-flops   descriptor of each channel's head
                                                   beat
Head classes       256 x 2            flip-flops   class of each channel's head beat
                                                   and of the beat behind it
Class ahead        2,048 x 1          flip-flops   class of the beat two behind the
                                                   beat at each first cell
Previous links     256 x 11           flip-flops   link address of each channel's
                                                   last beat
Record FIFO        8 x 273            flip-flops
================== ================== ============ ====================================

A link file stores one descriptor per macro row. Two descriptors per row
under the write mask would halve the macro count, but a read and a write of
the two halves of one row would then meet in the macro, which the wrapper
cannot resolve.

6.2 Wrapper contracts
---------------------

Both wrappers have the behaviour below, with the behavioural model and with
the macros alike.

============= =================================================================
Wrapper       Contract
============= =================================================================
mc_rf_1r1w    Read data is registered and valid in the cycle after ``re``, and
              holds until the next read. A read of the address written in the
              same cycle returns the old word. A read one cycle after the
              write returns the new word.
mc_ram_sp     Read data is valid in the cycle after a read (``ce`` high,
              ``we`` low) and is undefined in any other cycle.
============= =================================================================

Arrays of more than 4,096 bits are mapped to macros. ``mc_rf_1r1w`` tiles
``fakeregfile_128x64`` from a depth of 128, ``fakeregfile_64x64`` from a
depth of 64 and ``fakeregfile_32x46`` below, in rows selected by the upper
address bits and columns across the width. The macro views give no order
between a read and a write of one entry at the same edge. The wrapper
therefore holds each write in a register for one cycle and applies it to the
macro in the next, and a read of the held entry returns the held word. Each
write costs one register of the word and its address, and the write pins of
the macros are driven from flip-flops. The held write has no reset because it
is a one-cycle copy of the write port. An unknown held write at the first
clock edge can only reach an entry that no write has reached yet.
``mc_ram_sp`` tiles
``fakeram7_256x256`` when the depth is a multiple of 256 and
``fakeram7_64x256`` otherwise.

6.3 Update logic
----------------

The lowest free address of a bank is found by a binary tree of 2:1 choices
over its 256 bitmap bits, and the lowest channel with an abort pending by the
same tree over 256 bits. Allocations, frees and the per-channel bits are
applied as decoded masks, the second slot after the first, and each
per-channel pointer register has its own decoded enable. The head descriptor
of a channel has one decoded enable for each of its three writers (the
reader's advance and the two beats closed directly into an empty channel),
and at most one of them is set in a cycle. Each mask is the
AND of two predecoded halves of the number, because a shift of a constant one
would be mapped as a barrel shifter.

The link selector is looked up in the cycle of the link read, by the read
address, in the value that the selector takes at the next clock edge. The
selected bit is registered with the read. In the next cycle the link data
then passes only a 2:1 choice between the two files before it reaches the
reader, and the 2,048-way multiplexer is not between the files and the
placement. The two link writes of a cycle are registered and reach the
selector in the next cycle, so its 2,048-output decoder is not behind the
placement either. A write in cycle t is seen by lookups from cycle t+1 and
therefore reaches the registered bit of a read in cycle t+1. A link written in
the read cycle itself is forwarded by the reader, so the selector bit that
this write changes is never used for that read.

The check result of the two parsed records is known late in the check cycle,
because it waits for the lookup of the unused credit by
channel. The placement does not wait for it. The two candidates of a cycle
come from four sources: the two oldest record FIFO entries and the two parsed
records. For each of the four outcomes (each parsed record kept or not), a
plan places the candidates that this outcome gives, starting from registers
only. The check result then selects one plan, and the plans differ only in
which records they place. The per-channel state that a plan reads (the
waiting first cell, the tail of the last beat) is looked up once per source,
by registered channel numbers, and the channel of an abort close
(section 5.2) is a fifth source for the tail lookup.

The parse register holds, beside its two records, four copies of their
channel numbers, one for each group of lookups by channel. The copies serve
the lookup of the unused credit in the check, the channels on ``evt`` and
``drop_chan``, which ``mc_credgen`` decodes for its tables, the per-channel
state of the placement plans, and the tail, beat count and grant lookups of
``mc_rxbuf_link`` and ``mc_rxbuf_out``. The channel field of each record
serves the channel compares and the open bits. Each copy therefore drives a
quarter of the loads, and the copies are kept apart in synthesis.

The per-channel enables of a closing beat do not wait for the chosen plan
either. The channel of every source is decoded from its registered number.
Each plan states for both slots whether the slot closes a beat and from which
source, and the check result selects one set of these source flags, which
then gate the decoded channels. The head descriptors, the beat counts and
class registers of the arbiter and the forward hit of the reader are enabled
in this way, so the check reaches them through a few gates instead of
through the chosen channel, a channel compare and a decoder.

The banks of the two slots are also prepared ahead of the plans. For each
source, the allowed banks (free, not being read, and other than the bank of a
waiting first cell) give the first and the next allowed bank in rotation
order, with the address of each. A second cell that continues the first
slot's packet uses the same pair taken over every free bank not being read.
A plan's first slot takes the first bank of its source. Its second slot takes
the first bank of its own pair, or the next one when the first slot took that
bank, so no bank search follows the first slot.

The record FIFO is a shift register with its oldest record in entry 0. The
two FIFO sources are therefore read from registers, and no head pointer
selects among the entries. The entries that a cycle takes from the FIFO do
not depend on the check. Slot 0 takes entry 0 in every plan when the FIFO is
not empty, slot 1 takes entry 1 in every plan when it holds two, and slot 1
is taken only with slot 0, so the pop count is read from the plan that places
no parsed record, plus an abort entry closed at the head. With P entries
popped from C, entry e below C - P takes entry e + P, entry C - P takes the
first pushed record and the next entry the second one. The first pushed
record is parsed record 0 when it enters and is not placed directly, and
every plan states ahead of the check whether it places record 0 directly.
The check outcome therefore drives one 2:1 multiplexer of one entry width and
the kind bit, whose output fans out to the entries. Entries beyond the new
count are written with values that are never read. Only the count register takes the
push count, which waits for the check.

The forward hit of the reader is decided without the link address. A beat
that closes on the channel being read is linked behind that channel's last
beat, so its link is the one being read exactly when the beat being read is
the channel's last one. The hit is therefore a channel compare of each
closing beat with the grant, and the busy flag of the granted channel in the
arbiter. The beat being read is the channel's last one exactly when that flag
is clear, because the count behind the flag holds every beat closed before
the read cycle that has not been picked. The test needs neither the tail
registers nor the read address.

6.4 Synthesis
-------------

``make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf SYN_CORES=1`` elaborates the
unit with 40 macros (8 ``fakeram7_256x256`` and 32 ``fakeregfile_128x64``)
and 28,424 register bits, counted with the Yosys ``stat -width`` command on
the flow's canonicalized netlist. With the link files in flip-flops the unit
held about 160,000 register bits. ABC mapping of the flattened netlist
(268,036 gates) was stopped after 30 minutes on a shared machine.

After the placement, link and decoder logic was moved out of ``mc_rxbuf``,
the unit was run again with one ABC run per module:

.. code-block:: text

   make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf SYN_CORES=1 \
        SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0

The results of that run are listed below.

==================== ==========================================================
Step                 Result
==================== ==========================================================
Memory wrappers      Mapped (8 ``mc_ram_sp`` and 2 ``mc_rf_1r1w`` instances)
``mc_rxbuf``         Mapped within 10 minutes (it did not finish in 30 minutes
                     before the split)
``mc_rxbuf_arb``     Mapped after about 30 minutes
``mc_rxbuf_link``    Mapped, with its two decoders
``mc_onehot``        Mapped, the decoders of ``mc_rxbuf`` and ``mc_rxbuf_place``
``mc_rxbuf_out``     Mapped
``mc_rxbuf_parse``   ABC running when the one-hour limit stopped the run
``mc_rxbuf_place``   Not reached
Timing               Not reached
==================== ==========================================================

The machine was shared with several other runs, so these times are long.

The parser and the output arbiter were then restructured as described in
sections 4.1 and 4.5. The parser keeps a partial record at fixed payload
positions and no longer shifts its data in the cycle that finds it, and the
arbiter has no table read by channel number and no 256-bit carry chain. The
same unit synthesis run on the restructured design finished in 31 minutes:
289,909 cells, 28,285 flops and 40 macros. It failed 3,000 ps by 685.4 ps
register to register, from the record register of ``mc_rxbuf_parse`` to the
forward hit register of ``mc_rxbuf_out`` (78 cells), and by 1,691.2 ps from the
``avail_ge1`` port to the same register. Note that the unit constraints give
every input 40% of the period as input delay, so the parse of ``acc_payload``
has about 1,750 ps in the unit run, less than it has behind the registered
outputs of ``mc_rxchk``.

Every failing endpoint of that run lay behind the avail lookup of the check
stage. The worst slack per endpoint group, read from the netlist of that run
with an OpenSTA query outside the make targets, is listed below. Each of these
paths starts at ``avail_ge1``. The path crossed the check, the candidate multiplexers,
both placement slots with their per-channel lookups by the chosen channel,
the tail lookup of the link writer and the 11-bit address compare of the
forward hit.

============================== ==========
Endpoint group                 Slack ps
============================== ==========
Forward hit and forwarded beat -1,691.2
Link selector bits             -1,637.8
Link file write register       -1,482.4
Head descriptors               -1,393.3
``evt`` outputs                -1,392.4
Beat counts of the arbiter     -1,251.1
Cell bank pins                 -1,219.8
Free bitmap                    -1,216.5
Tail registers                 -1,031.2
Record FIFO                    -1,030.6
============================== ==========

The placement plans and the forward hit of section 6.3 remove the placement
and the link address from behind the avail lookup, and the receive latency of
section 3 is unchanged. The same unit synthesis of this revision, under
``timeout 3600``, finished in 32 minutes. Its results are compared with the
run before in the table below.

=================================== ================ =================
Result                              Before           Planned placement
=================================== ================ =================
Cells                               289,909          314,689
Flops                               28,285           28,286
Macros                              40               40
Worst slack, all paths              -1,691.2 ps      -532.5 ps
Worst slack, register to register   -685.4 ps        -411.9 ps
=================================== ================ =================

The unit still fails 3,000 ps. The worst path now runs from ``avail_ge1`` to
the ``evt`` outputs through 26 cells (the avail lookup, the check, the plan
choice and the slots of the free events). Both of its ends are ports, so the
unit constraints leave it 550 ps between the input and the output budget.
The worst register-to-register path, 71 cells, runs from the head pointer of
the record FIFO through the candidate sources, a placement plan, the link
write address and the link selector decoder to a link selector bit.

The failing endpoint groups of this run, read with the same OpenSTA query,
are listed below. The forward hit register, the tails and the record FIFO no
longer fail. Apart from the ``evt`` outputs, every group now starts at the
head pointer of the record FIFO rather than at ``avail_ge1``.

============================== ==========
Endpoint group                 Slack ps
============================== ==========
``evt`` outputs                -532.5
Link selector bits             -411.9
Head descriptors               -278.0
Link file write register       -257.1
Beat counts of the arbiter     -146.4
Free bitmap                    -120.9
Cell bank pins                 -97.4
============================== ==========

The delayed selector writes, the bank choices of the second slot, free and
release events formed for every plan (since replaced by the events of section
4.6) and the shifting record FIFO of section 6.3 were then added, and after
them the lookup of the selector bit in the read cycle. None of them changes
the cycle behaviour. The unit was synthesized with the first three, with all
four and with the selector lookup, by the command below.

.. code-block:: text

   make synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf SYN_CORES=2 \
        SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0

The results are compared with the planned placement in the table below.

=================================== ============ ============ ============ ============
Result                              Planned      Three        Four         Selector
                                    placement    changes      changes      lookup
=================================== ============ ============ ============ ============
Cells                               314,689      322,923      321,721      315,197
Flops                               28,286       28,310       28,307       28,297
Macros                              40           40           40           40
Worst slack, all paths              -532.5 ps    -379.7 ps    -269.0 ps    -199.7 ps
Worst slack, register to register   -411.9 ps    -162.4 ps    -113.3 ps    -114.2 ps
=================================== ============ ============ ============ ============

The unit still fails 3,000 ps. With four changes the worst path, 45 cells,
started at the registered link read address and crossed the link selector
lookup, the read stage, the bank choices and plans of the placement and the
slots of the free events to the ``evt`` outputs. The selector lookup in the
read cycle removes that path. The worst path is now the one from
``avail_ge1`` to the ``evt`` outputs (16 cells), which must settle 1,750 ps
after the clock edge. The worst register-to-register path, 66 cells, starts
at the grant channel register of ``mc_rxbuf_arb`` and runs through the head
descriptor read of the granted channel, the bank mask of the read stage and
the placement plans into the head registers of ``mc_rxbuf_out``.

The check and the read stage were then taken off the failing paths. The
credit input is registered at the unit boundary and read by the registered
channel of each parsed record, so no path runs from an input port to ``evt``.
The credit that the registered input does not show yet is taken off as
section 4.2 describes, so the check is exact for every record.

Three changes shorten the path from the grant register into the head
registers. The bank mask of the read stage no longer waits for the compare of
a shared-bank pair, because both cells of such a pair lie in one bank. The
first and the second allowed bank of every source are found by one parallel
prefix over the 16 places of the rotation order, instead of two searches in
series, and the second slot compares the one-hot banks of the first. Each
source that can close a beat looks up the busy flag and the grant match of its
channel by its registered number, so the head write only selects one of these
flags by the beat source. The beat channel no longer waits for the placement
either.

The unit test on seeds 1 to 8 printed the same output as the design before
these changes, cycle counts included, and ``make unit U=rxbuf`` passed.

With these changes the unit met every register-to-register path with 428.2 ps,
but missed 3,000 ps by 57.7 ps from the grant channel register of
``mc_rxbuf_arb`` to the ``evt`` outputs (40 cells, charged the output budget
of 1,200 ps). At the top, ``evt`` feeds the event lookups of ``mc_credgen``,
so that path crosses two units. The free and release events were therefore
registered before ``evt``, and the last-beat test of the forward hit reads the
busy flag of the granted channel (section 6.3). Of these registered events
only the free events remain (section 4.6). The unit was synthesized again with
the command above and ``SYN_CORES=1``. The results are compared in the table
below.

=================================== ================ ================
Result                              Before           Registered events
=================================== ================ ================
Cells                               328,195          334,314
Flops                               28,704           28,738
Macros                              40               40
Worst slack, all paths              -57.7 ps         +118.1 ps
Worst slack, register to register   +428.2 ps        +393.5 ps
=================================== ================ ================

No endpoint fails, and no ``evt`` output is among the worst paths. The
worst path, 33 cells, runs from the ``init`` bit of the ``link`` input
through the check and the plan choice into the beat counts of the arbiter.
The worst register-to-register path, 60 cells, runs from the grant channel
register through the head descriptor read, the bank mask of the read stage
and the placement plans into the record FIFO. The cells of each module are
listed below. The budget of 250,000 cells per unit is not met.

======================== ========
Module                   Cells
======================== ========
``mc_rxbuf_out``         110,898
``mc_rxbuf_place``       66,589
``mc_rxbuf_link``        50,880
``mc_rxbuf_arb``         30,569
``mc_rxbuf``             28,430
``mc_rxbuf_parse``       23,755
``mc_onehot`` (six)      20,359
``mc_rf_1r1w`` (two)     2,826
Cell banks               8
======================== ========

The head descriptors in ``mc_rxbuf_out`` are 8,192 of its 10,317 flops. They
have three writers per cycle, and their writes are indexed by channel number
instead of the decoded enables from ``mc_onehot`` that the other per-channel
registers use.

The head descriptors are now written through one ``mc_onehot`` decoder of
three sources, the reader's channel and the two beat channels, which gives
each channel register one enable per writer (section 6.3). The read by the
grant channel is unchanged. A register file would need three write ports, or
three files and a selector as for the links, and a read address one cycle
ahead of the grant, which is the late pick of the arbiter, so the descriptors
stay in flip-flops. The unit test on seeds 1 to 3 (``make unit U=rxbuf``)
printed the same cycle and case counts as before the change, and the build A
tests ``latency_idle``, ``throughput``, ``reset_mid_a`` (seeds 1 and 2) and
``random_traffic`` (seeds 1 to 3) passed with 12 cycles from the first lane
word to TLAST and 94.1% of payload. The unit has not been synthesized with
this change, so the figures above are for the indexed writes.

The run took 109 minutes on a shared machine with a peak of 2.1 GB.

The head class registers of section 4.5 and the enables of section 6.3 that
the plan choice gates were synthesized with the command above and
``SYN_CORES=2``. The run gave 404,485 cells, 36,769 flops and 40 macros, with
no failing endpoint. The worst register-to-register path, +470.4 ps over 49
cells, runs from the grant channel register into a beat count of the
arbiter. The path from the parsed record into the head registers, the worst
one before at +418.6 ps, is no longer the worst. The worst path overall is
+218.6 ps, from the ``link`` input to ``evt``.

The design was then changed so that every record raises its events in its
check cycle and the record FIFO holds only cells and abort entries (sections
4.6 and 6.3). The adder tree of the check has five terms instead of sixteen,
and the FIFO entries no longer wait for the check through the FIFO count.
The unit was synthesized with the command above and ``SYN_CORES=2``. The
results are listed below.

=================================== ==========================================
Result                              Events at the check
=================================== ==========================================
Cells                               432,128
Flops                               39,300
Macros                              40
Failing endpoints                   0
Worst slack, all paths              +163.3 ps, 9 cells, from the ``init`` bit
                                    of ``link`` to ``rel_valid`` on ``evt``
Worst slack, register to register   +532.4 ps, 53 cells, from a read data pin
                                    of a link file macro to a beat count of
                                    the arbiter
=================================== ==========================================

The worst path overall runs between two ports and uses the boundary budgets
of the unit constraints. At the top, ``mc_credgen`` registers the valid bits
of ``evt`` before it uses them.

An OpenSTA query on the same netlist gives +945.8 ps (43 cells) from the
record register of ``mc_rxbuf_parse`` into the record FIFO entries, and
+749.8 ps (47 cells) as the worst path into those entries, which starts at
the grant channel register of the arbiter and runs through the placement.

7. Verification
===============

The testbench ``tb_rxbuf`` packs records into payloads as the transmitter
does, with interleaving at record boundaries, at most two record ends per
flit, at most one release record per payload, headers that never straddle,
random padding and release records. A reference model written from these
rules predicts every beat per channel, the release events and the drops. The
model expects each release event in the check cycle of its record, so none
may be left when ``link.init`` is pulsed. A model of ``mc_credgen`` applies
the receive, discard, free and release events one cycle after ``evt`` and
drives ``unused`` at the next edge, as section 4.2 states. A discard is a
receive and a free at once. The sender takes back freed, discarded and
released credit in the same cycle, which is the earliest cycle in which the
check can show it, and sends a release only within its credit. On the channels of the
credit and overrun phases a release returns borrowed cells, so it lowers the
window by its count, and the sender ignores its credit there. The model then
drops each record that takes more than the credit left in arrival order, and
a dropped data record on a channel with an open packet closes that packet as
section 5.2 gives. Where the last beat of an aborted packet may have been
picked before the close, the model accepts that beat either with TLAST and
TUSER[1], or unchanged and followed at once by a flag beat. The test is built with
``MC_FAKERAM`` defined, so the cell banks and link files run on the
simulation models of the ASAP7 macros in ``dv/macros``, as in synthesis. The
top-level tests run the behavioural models of the same wrappers. The phases
run on seeds 1, 2 and 3 (``make unit U=rxbuf``) are listed below, and all
passed.

====================== ========================================================
Phase                  Checks
====================== ========================================================
Latency                64-byte latency packet into an idle buffer, 5 cycles
Rate                   256-byte packets over 32 channels, a flit every cycle,
                       no flit refused for room
Random                 2,500 packets of 1 to 600 bytes on 256 channels, random
                       ``rx_chan_ready`` and ``m_tready``, releases of 1 to 7
                       credits, padding, four channels without credit (every
                       record dropped)
Credit                 Two records of one channel in one flit with one credit
                       left, the second is dropped
Overrun                Eleven shapes of one-cell records and releases on
                       stalled channels, sent in back-to-back flits of two
                       record ends, listed in the table below
Drop                   Records of two channels without credit end in one flit
                       and are both dropped, eight times
Release pair           Two releases in one payload on eight pairs of channels,
                       the second of each dropped and reported, then a packet
                       on each channel delivered whole
Burst                  Bursts of 40 and 200 records of 20 bytes on eight
                       channels without credit, two dropped in most cycles.
                       Every drop reported, the first on the burst's first
                       channel
Stall                  255 stalled channels hold 2,040 cells, the remaining
                       channel delivers 60 packets and the others do not move,
                       then all are released and 1,000 beats leave within
                       1,010 cycles
Lost record            Three stalled or ready channels lose the rest of a
                       packet for lack of credit: with a first cell waiting
                       (window 3, five records), with its last beat held
                       (window 2, four records) and with every beat already
                       delivered (two records delivered, then the window set
                       to zero). Each packet ends with one aborted beat, the
                       orphaned records sent within new credit are discarded,
                       and the next packet is delivered whole
Shared bank            Full buffer, two freed cells in one bank take a pair,
                       which is read in two cycles
Initialization         Open packets on 40 channels and a partial record at
                       ``link.init``, orphaned tails discarded, new packets
                       delivered
Second initialization  Open packets on 200 channels at ``link.init``. During
                       the sweep, a complete two-cell packet, a complete
                       one-cell packet and an open packet on channels 197 to
                       199, which are swept last. Before them, a release of
                       3 and four records on a channel with 5 credits, checked
                       behind the release, of which two are stored. A second ``link.init`` is
                       requested at once and waits for ``sweep_busy`` to
                       fall. Each packet open at either pulse ends with one
                       aborted beat, the complete packets are delivered whole,
                       orphaned tails are discarded and new packets delivered
Stale release          Open packets on 200 channels at ``link.init``. During
                       the sweep, four one-cell packets, a release of 1, a
                       one-cell packet and a release of 1 on a stalled
                       channel with 8 credits. The next ``link.init`` follows
                       in the cycle after ``sweep_busy`` falls. The releases
                       raise their events at their checks during the sweep
                       and lower the window to 6, no release event follows
                       the pulse, and the record of the new limit (6 less 5
                       held cells) is stored and delivered
Initialization offsets ``link.init`` in each of the first 16 cycles of a busy
                       stream of packets and releases, so that it meets
                       records in the parse register and in the check, and in
                       each of the first 8 cycles after a sweep of 32 open
                       packets, behind which a stream of packets started, so
                       that it meets cells in the record FIFO. The model
                       discards the records of the flits whose acc_valid or
                       check cycle is the pulse cycle
Reset                  Reset in mid-traffic with no output or event while it
                       is held, then a packet whose flit arrives in the first
                       cycle after it
====================== ========================================================

The shapes of the overrun phase are listed below. R is a 20-byte record that
is a whole packet, and Ln a release of n credits. The stored count is worked
out from section 4.2 by hand and checked against both the model and the
output.

===== ======= ==================== ======= ======================================
Shape Credits Records in order     Stored  Case
===== ======= ==================== ======= ======================================
0     2       R R R R              2       Third and fourth credit in two cycles
1     3       R R R R              3       Fourth credit in two cycles
2     4       R R R R              4       Within credit
3     5       L3 R R R R           2       Records behind a release
4     7       L3 R R R R           4       Within credit
5     5       R R L2 R R           3       Release between records
6     6       R R L2 R R           4       Within credit
7     3       L4 R R R R           3       Release beyond credit, dropped
8     33      L31 R R R R          2       Largest release
9     8       L2 R L3 R R R        3       Releases in two consecutive flits
10    9       L2 R L3 R R R        4       Within credit
===== ======= ==================== ======= ======================================

Every phase checks each beat's data, TKEEP, TLAST, TDEST and TUSER in order
and exactly once, the ready bound of section 4.5, that no channel receives
beyond its window, and that every received cell is freed by the end. Every
``drop_evt`` pulse takes one of the model's dropped records in arrival order,
or two with ``drop_second``, and ``drop_chan`` must name the first of them. At
the end of every phase no dropped record may be left unreported and
``sweep_busy`` must be low. The testbench also requires that the cases below
were reached:

- a beat whose two cells share a bank, read in two cycles;
- a beat closed on a channel whose last beat is read in the same cycle, with
  the link forwarded to the reader;
- back-to-back reads of one channel;
- a link read in the cycle after it was written, served by the held write of
  the register file wrapper;
- flag beats, aborted last beats, aborted half beats, closes for a lost
  record and discards;
- a cycle in which records of two channels are dropped;
- a record checked behind two stored records or releases of its channel that
  ``unused`` does not show yet, and behind a release event of its channel.

The initialization offsets phase fails when the check ignores ``link.init``
(a copy of the design with ``!link.init`` removed from the check). The phases
before it pass on that copy, because each of their pulses follows eight quiet
cycles.

The named test ``marker_hold`` (``+TEST=marker_hold``, listed in
``dv/unit/rxbuf/tests``) fills the buffer with windows. Every window is 8
cells, nine stalled channels hold open packets of 8 cells each at
``link.init``, 245 stalled channels hold 8 cells each, and channels 9 (stalled)
and 255 (ready) hold none, so 16 cells are free before the sweep. The test
requires that the sweep takes no cell, so 16 are free after it as well.
Channel 9 then sends its 8 credits, and the 8 one-cell packets of channel 255
must all be delivered within 2,000 cycles. It passes on seed 1, where the
packets are delivered in 14 cycles. On the earlier design each of the nine
aborts took a marker cell that no credit covered, 7 cells were free after the
sweep, and none of the packets of channel 255 was delivered in 2,000 cycles.
The expectations of the test changed only in that the sweep may no longer
take a cell.

The named tests ``orphan_stream`` and ``release_stream`` run on seeds 1 and
2. Both first fill 128 channels with two-cell beats behind low ready bits,
then raise every ready bit, so the reader takes both free slots in most
cycles, and send 600 back-to-back flits. In ``orphan_stream`` every flit ends
two records without SOP on channels with no open packet, and in
``release_stream`` one release of 1 credit and one such record. No flit may be
refused for ``room``, and the stream must meet the reader's two frees in a
cycle with a discard checked. Both pass with 600 flits in 600 cycles and no
flit refused. The named test ``release_pair`` sends eight payloads with two
releases each, on channels with credit for both, and requires exactly eight
drops, the release events of the first releases only, and a packet delivered
whole on each of the 16 channels behind them.

The named test ``latency_head`` runs on seeds 1 and 2. Channels 100 to 131
hold three bulk beats each and channel 140 a bulk beat followed by a latency
beat, all behind low ready bits, which are then raised together. The latency
beat of channel 140 must be the next beat on the port after its bulk beat
(section 4.5). It passes on both seeds. On the design before the class
registers of section 4.5, which took the class from the head descriptor
register, two bulk beats of other channels came first on both seeds. In every
phase the assertion ``a_pick_class`` requires the class of each granted beat
to equal the class on which the arbiter picked its channel.

Two copies of the design outside the repository were run with the unit test
to check the class registers. In the first, a pick in the cycle after a pick
of the same channel took the class behind the head instead of the bit of the
grant. In the second, the bits written in the read cycle were not forwarded.
``a_pick_class`` fired in the rate phase of seed 1 in the first copy and on
seeds 1 to 3 in the second. ``latency_head`` passed on the first copy,
because it picks no channel in consecutive cycles.

The enables of section 6.3 that the plan choice gates are checked by the
assertion ``a_done_src``, which requires the source flags of each slot to
name exactly the beat that the placement closes.

The named test ``latency_flag`` runs on seeds 1 and 2. Channel 140 closes an
open bulk packet and channel 141 an open latency packet at ``link.init``,
each with a flag beat because its only beat was already delivered. Channels
100 to 131 hold two latency beats each and channels 150 to 181 two bulk
beats each. All ready bits are low until the flag beats wait, and are then
raised together. The latency flag beat must leave ahead of every bulk beat,
and the bulk flag beat behind every latency beat (section 4.5). It passes on
both seeds, with the latency flag beat 33rd and the bulk flag beat 98th of
the 132 beats. On a copy of the design outside the repository in which
flag beats took the grant slot ahead of every pick, lowest channel first,
both flag beats left first on seed 1 and the test failed. In every phase the
assertion ``a_flag_class`` requires the class of each flag beat to equal the
class on which the arbiter picked it.

The lost record phase fails on the design before the close of section 5.3,
run with this testbench (a copy of the design outside the repository, with the
coverage counts of the new design taken out). On seed 1 none of the three
packets ended with an aborted beat. The held beat of channel 243 left without
TLAST, channel 244 got no flag beat, and the waiting first cell of channel
242 stayed waiting until the cells of the next packet joined it. The phases
before it passed on that design. The named test ``marker_hold`` failed on it
too, with 16 free cells before the sweep and 7 after it and none of the 8
packets of channel 255 delivered.

The overrun phase fails on the design before the exact check, which read two
registered bits per channel (at least one and at least two credits left) and
ignored releases. In that run the testbench model drove the two bits with the
timing of the earlier ``mc_credgen``, and random releases were kept off the
channels without credit, because that design keeps such a release. On seeds 1
to 3 none of the 11 drops of the phase was made. The channels of shapes 0, 1,
3, 5, 7, 8 and 9 received beyond their window, and the release of shape 7
raised an event. The shapes within credit were stored on both designs.

The burst phase fails on the earlier drop report, which held up to 15 drops
in a shift register and sent one pulse per cycle. On seed 1, 28 of the 40
drops of the first burst were reported by its end, and the pulses after it
named the wrong channels.

The second initialization phase also fails when the second ``link.init`` is
pulsed without waiting (``+skip_init_hold``). With the assertion
``a_init_after_sweep`` in place it fires at that pulse. With the assertion
removed, seed 1 delivers the packets of channels 197 to 199 wrongly. Their
cells join the packets that the first pulse aborted, so the aborted beats
carry data and the complete packets arrive split or marked aborted.

The split of the write side into ``mc_rxbuf_place``, ``mc_rxbuf_link`` and
``mc_onehot`` was checked against the design before it. The unit test
on seeds 1 to 3 and the build A tests ``throughput``, ``throughput_one``,
``throughput_stalled``, ``latency_idle``, ``latency_bulk``, ``credit_return``
and ``random_traffic`` on seed 1 (``make top``) printed the same output,
cycle counts and measured figures included.

The restructured parser and arbiter were checked the same way. The unit test
on seeds 1 to 3 (``make unit U=rxbuf``) printed the same output as the design
before them, cycle counts included. The top-level tests were not run on them.

The planned placement and the forward hit of section 6.3 were checked against
the design before them in lockstep. A testbench outside the repository ran
both designs side by side on the stimulus of ``tb_rxbuf`` and compared
``room``, ``evt``, ``drop_evt``, ``drop_chan`` and ``m_tvalid`` in every cycle,
and the beat fields, event channels and release count whenever they were
valid. In the noise runs each ``avail_ge1`` and ``avail_ge2`` bit was also
inverted with a small probability in every cycle, so that records were
dropped that the reference model of ``tb_rxbuf`` did not expect. Those runs
then failed the test's own checks, stalled once the sender's credit view was
wrong and ended at the watchdog, so only their first 3,000 to 16,000 cycles
carried traffic. The runs are listed below.

=============================== ============ ========= ==========
Stimulus                        Seeds        Cycles    Mismatches
=============================== ============ ========= ==========
``tb_rxbuf`` phases             1 to 8       182,890   0
Same, 0.3% of bits inverted     21, 22, 24   1,440,000 0
Same, 0.1% of bits inverted     23           480,000   0
=============================== ============ ========= ==========

The unit test on seeds 1 to 3 (``make unit U=rxbuf``) passed. The build A
tests ``latency_idle``, ``latency_bulk``, ``credit_return``, ``throughput``,
``throughput_one``, ``throughput_stalled``, ``throughput_after_burst``,
``pool_exhaust``, ``reset_stalled``, ``random_traffic``, ``mixed_class`` and
``stress`` passed on seed 1 (``make top``), and their measured figures equal
the earlier ones: 12 cycles from the first lane word to TLAST, 2 extra cycles
behind bulk, 5 cycles of credit return and 94.0% to 94.1% of payload. The
mutant rows of this unit (M19, M20 and M21, run one at a time as
``dv/mutants/run.sh`` runs them) were all killed on seed 1. Yosys read
``mc_top_rx`` with the checks of ``make elab`` and found no latch, loop or
undriven net.

The four timing changes of section 6.3 were checked against the design before
them. With the first three, the unit test on seeds 1 to 3 printed the same
output, cycle counts included. With the shifting record FIFO, seeds 1 and 2
printed other counts. Their stimulus already differed at the first clock
edge, while reset was still asserted, by the eight random draws that the RAM
model makes for one write. The RAM models share the random stream of the
testbench, so the random start values of the registers changed the stimulus.
With every register started at zero (``+verilator+rand+reset+0``), a trace of
every port of ``mc_rxbuf`` in every cycle matched the design before the
changes on seeds 1 to 4, and every run passed. On this revision the unit test
passed on seeds 1 to 3, and the top-level tests in the table below passed on
seed 1. The build A tests ran the same number of cycles on the design with
the first three changes and on this revision, and ``throughput_stalled``
measured 94.0% in both directions.

======= ======================= ===========
Build   Test                    Cycles
======= ======================= ===========
A       ``random_traffic``      9,362
A       ``stress``              88,168
A       ``pool_exhaust``        10,730
A       ``throughput_stalled``  34,782
B       ``random_traffic``      23,743
B       ``rx_sb_reset_crc``     25,505
======= ======================= ===========

Verilator lint of ``mc_top_rx`` and ``mc_top_duplex``, slang, ``make elab``
and ``python3 dv/mutants/mutate.py check`` passed. The mutants were not run.

The macro models return a scrambled word for a read of a register file entry
written at the same edge, and after a write to a RAM, so a design that relied
on either would fail these tests. The wrapper test ``tb_mem``
(``make unit U=mem``, seeds 1 and 2) runs every wrapper shape used in the
design, and uneven tilings in depth and width, with 20,000 cycles of random
reads and writes against a reference model of the contracts in section 6.2.
It requires reads of an entry written in the same cycle and in the cycle
before, and checks that read data of ``mc_rf_1r1w`` holds between reads.

The registered events and the last-beat test from the busy flag were checked
with the unit test on seeds 1 to 3 (``make unit U=rxbuf``), which passed.
The unit test printed the same output with the registered events alone and
with both changes, cycle and case counts included, so the last-beat test
changes no cycle. The latency phase still measures 5 cycles.

The cell-less close of section 5 was checked with the unit test on seeds 1
to 3 and the named test ``marker_hold`` on seed 1 (``make unit U=rxbuf``),
which passed. The latency phase still measures 5 cycles, the rate phase
takes a flit in every cycle (6,696 flits in 6,696 cycles on seed 1) and the
read rate phase moves 1,000 beats in 1,008 cycles, within its bound of
1,010. The figures differ slightly from a run of the earlier design, because
the random stimulus differs. On seed 1 the
main sequence closed 218 packets with a flag beat, 9 through their last beat
and 254 through a waiting first cell. The assertion ``a_cells_within_buffer``
was also added to a copy of the earlier design outside the repository, where
it fails in ``marker_hold`` at the sweep. Verilator and slang lint of the
three tops and their reduced wrappers and ``make elab`` passed. The unit was
not synthesized after this change, which adds the 2,048 cell abort bits, the
256 flags and their decoders, all behind registers.

The build A tests ``latency_idle``, ``latency_bulk``, ``credit_return``,
``throughput``, ``throughput_stalled``, ``overrun_peer``, ``pool_exhaust``,
``random_traffic``, ``mixed_class``, ``reset_stalled``, ``reset_mid_a``,
``reset_mid_b``, ``reinit_lane_loss`` and ``stress`` passed on seed 1
(``make top``), and ``overrun_peer`` and ``random_traffic`` on seed 2 as well.
They measured 12 cycles from the first lane word to TLAST, 2 extra cycles
behind bulk, 6 cycles of credit return and 94.1% of payload. The tests
``reinit_sweep`` and ``reinit_stalled_release`` failed on seed 1 at their own
check that the sweep of B is still busy when B owes its second
initialization. The sweep ended after 205 and 199 cycles, because it no
longer waits for a free cell while the consumers are stalled, so these tests
no longer reach the hold that they were written for. The build B tests
``latency_idle`` (12 cycles from the first lane word to TLAST),
``throughput`` (94.1%), ``window_full``, ``reset_tx_core`` and
``random_traffic`` passed on seed 1 (``make top_b``).

The flag beats were then moved into the pick of the arbiter, beside the head
class registers of section 4.5. With that design the unit test on seeds 1 to
8 and the named tests ``marker_hold``, ``latency_head`` and ``latency_flag``
on their seeds passed (``make unit U=rxbuf``), and so did
``make unit U=credgen``. On seed 1 the main sequence closed 219 packets with
a flag beat, 10 through their last beat and 240 through a waiting first
cell. It measured 5 cycles of latency, 6,696 flits in 6,696 cycles and 1,000
beats in 1,004 cycles. The build A tests ``latency_idle``, ``latency_bulk``,
``throughput``, ``credit_return``, ``overrun_peer`` and ``stress`` and the
build B tests ``latency_idle``, ``latency_bulk``, ``throughput``,
``window_full`` and ``reset_tx_core`` passed on seed 1. Both builds measured
12 cycles from the first lane word to TLAST, 2 extra cycles behind bulk and
94.1% of payload, and build A 6 cycles of credit return. ``reinit_sweep`` on
seeds 1 and 2 and ``reinit_stalled_release`` on seeds 1 to 3 failed at the
check described above. Lint, ``make elab`` and
``python3 dv/mutants/mutate.py check`` passed. The two tests were then
reworked to time the second reset of A from the start of B's sweep, as the
Top-Level Testbench chapter describes, and pass on their seeds. The unit
was not synthesized with this change, which adds the flag requests to the
pick and the flag match of the picked channel to the grant register.
