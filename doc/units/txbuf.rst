=========================
Staging Buffer (mc_txbuf)
=========================

1. Design
=========

``mc_txbuf`` takes one 512-bit AXI4-Stream beat per cycle and cuts it into one
or two 32-byte records, one per staging cell. Each record leaves on
``rec_out`` either straight from the input register (bypass) or later from the
staging RAM when the scheduler grants it. The unit holds ``CFG.tx_cells``
(1,024) cells in ``CFG.tx_banks`` (8) single-port banks of 128 x 256 bits.

The cells of a channel form a linked list. Per channel the unit keeps, in
flops, the cell count, the first two cells (head and head2), the number of
adjacent cell pairs that share a bank, the open packet flag and the quota.
The last two cells (tail and the one before it, prev) and the class of the
open packet are read only for a beat at the port, and are kept in a register
file of one word per channel. Per cell it keeps two links, to the next cell (next1) and to the cell
after that (next2), so that a burst of two can be taken from one channel in
every cycle with a single lookup. Every bank has a set of free cells, one bit
per cell, which starts full; the free cell of lowest index is handed out
next.

Reads go first. The grant arrives from a register in sched, so the banks
read in a cycle are known at the start of that cycle. Sched registers the
granted channel twice, as the index ``grant.chan`` and as one flop per channel
(``grant_onehot``). Every per-channel field that a grant reads in its own cycle
(count, head, head2, pair count and quota) is selected by an AND-OR over
``grant_onehot``, so each select flop drives only its own channel's fields.
The index serves the few compares with other channels. The write allocator then
places the cells of the beat in banks that are not being read and that have a
free cell, starting from a rotating pointer. Because a cycle reads at most two
banks, the allocator prepares its choice from the state at the start of the
cycle (the first three candidate banks for the first cell, the channel's
last bank as the fallback, and for each candidate the next three banks for
the second cell), and the banks of the grant only select among them. The first cell avoids the bank of
the channel's last cell whenever another bank is available. The two cells of
one beat always go to two banks in one cycle. When only one bank is
available, the first cell is written alone and the second follows in a later
cycle, possibly in the same bank. A beat is also written as two one-cell
appends when its channel's last two cells share a bank (see 1.2).

1.1 Cell links and the grant pipeline
--------------------------------------

The links are held per data bank in three register files of 128 entries
(``mc_txbuf_link``), so that no file takes more than one write in a cycle.
Each file is an ``mc_rf_1r1w`` with ``HOLD_WRITE`` and ``MACRO`` set. With
``MC_FAKERAM`` defined, as in synthesis, every file is one
``fakeregfile_128x64`` macro, of which it uses 1 to 11 bits. The wrapper holds
each write in a register for one cycle and applies it in the next, so the
late write enable from the allocator ends at one flop and the macro never
sees a read and a write of one entry at the same edge. A read of the held
entry takes the held word, so a read sees every write of earlier cycles, as a
plain file would. The files are listed below.

========= ======= ============================================================
File      Bits    Written
========= ======= ============================================================
cls       1       Class of the cell, when the cell is allocated
near      11      next1 and its class: when a cell is appended behind this
                  cell (it is the tail), or at allocation for the first cell
                  of a beat written as two cells
far       10      next2: when this cell is the one before the tail and cells
                  are appended, or when it is the tail and two are appended
========= ======= ============================================================

In one cycle the cls writes go to the banks of the two new cells, which
differ. The near writes go to the tail's bank and to the first new cell's
bank, which differ because the first cell of a two-cell append never joins
the tail's bank (it does so only when no other bank is available, and then
the beat is split). The far writes go to the banks of the tail and of the
cell before it, which differ because two cells are never appended behind a
same-bank pair (1.2). Each rule is an assertion in ``mc_txbuf_link``.

A grant in cycle t reads its channel's head and head2 from the list
registers, reads the data banks of the cells it takes, and reads the links of
head2 from the register files. The links arrive in cycle t+1. The grant
writes its channel's new count at once, and keeps the new head fields (head,
head2 and same-bank pair count) in a fill register, with a code telling which
of them come from the links (head from next1, head2 from next1 or next2). In
cycle t+1 the fill completes them from the register file output. The
completed fields stand in for the stored ones for every event of t+1 that
names the channel: a second grant of the channel in t+1 reads its data banks
and its links through them, and an append in t+1 links its cells behind the
stored tail. They are written back at the end of t+1 unless an append of
that cycle writes them itself.

The links read in t+1 were written in t or earlier, because a grant needs
the links of head2 only when head2 is not the tail, and the cell behind it
was then written in an earlier cycle. A register file read of the word
written in the same cycle returns the old word, and no grant depends on it.
When the grant takes the last cells and an append of the same channel writes
in the same cycle, the new head fields come from the append directly.

``head_lat`` follows the same pipeline: the class of the new head comes with
the link read (the class of head2, or of next1 when two cells were taken) and
is written in t+1, as before the rework. A cell appended to an empty list sets
the class at once.

1.2 Cells that share a bank
---------------------------

A same-bank pair is counted when a cell is appended behind a cell of its own
bank, and uncounted when the first cell of the pair is taken. The pair of
head2 and the cell after it is uncounted in t+1, when the link read tells the
bank of that cell. ``head_two_ok[c]`` is high while the count is zero. For
the granted channel it is taken from the fill register, before the link read,
so the bit can stay low one cycle longer than the pairs it covers, never the
other way. With the pair count above zero, sched grants one cell at a time
and the pair is read in two cycles.

A beat of two cells for a channel whose last two cells share a bank is
written as two one-cell appends (the second in a later cycle), so that the
two far links of the append take one write each. Such a tail pair exists
only after banks ran short.

1.3 Other state
---------------

Each cell's header is held beside its bank in a 128 x 4 register file
(``mc_rf_1r1w`` with ``HOLD_WRITE`` and ``MACRO`` set, one
``fakeregfile_128x64`` macro in synthesis): a flag for a full cell, class,
eop and sop. A cell shorter than 32 bytes keeps ``len_m1`` in its last data byte,
which is beyond the record, and the header is rebuilt from both when the cell
is read.

The channel state of a held beat (count, tail, prev, pair count, quota and
packet state) is read from the tables once, at the port, and then carried
with the beat through the skid and input registers. The carried copy takes
every write to the tables that names its channel, so it always equals the
table entry, and the input register's copy serves the allocator, the link
writes, the bypass request and the quota check without a 256-way read.

Tail, prev and the class of the open packet are held in a 256 x 21 register
file (``u_chan_word``, an ``mc_rf_1r1w`` with ``HOLD_WRITE`` set) in
``mc_txbuf_ingress``. The file is written with the carried state of the input
register whenever the beat there is placed or taken, and read at
``s_tdest`` when a beat is accepted. The word arrives one cycle later, when
the beat sits in the holding register or, behind a full holding register, in
the skid register, and it replaces the three fields of that register's copy
for that cycle only. The read does not see a write of the same cycle, so a
beat accepted while its channel is written takes the write data at once and
ignores the read. Tail and prev are used only while the channel holds cells
and the class only while its packet is open, so the file needs no reset.

Per channel, the quota unit keeps three flags telling that a full beat fits
the channel's quota with the cells it holds, with one more and with two
more. The flags are recomputed for the channels named by the events of a
cycle (grant, append and table write), with events of one channel merged,
and written back by channel. Channels with a beat in the skid or input
register are checked in full from the carried values. Every other channel is
checked from its flags and its count, and the channel of a beat at the port
takes the flag for the beat's cells, so that ``tx_chan_ready`` needs no read
of the channel tables indexed by ``s_tdest``. The shared increase of the beat
at the port depends only on how many of its two reserved cells its channel
already uses. That number (0 to 2) is formed from each channel's count,
read as two bits through the one-hot port channel and added to the held
cells of the same channel, and the resulting increase of 0 to 2 cells picks among
compares of the free shared space made ahead of it. The share of section 5
is formed once per cycle from the registered shared use and the registered
shift, and every channel compares its own count with it, for 0, 1 and 2
extra cells, so the share needs no read by channel either. The placement
check adds to the quota compare the shared increase of the beat in the
holding register, formed from its carried count and cells, which picks among
compares of the registered shared use.

1.4 Modules
-----------

The unit is split by function into the modules listed below, one per file.

===================== =========================================================
Module                Function
===================== =========================================================
``mc_txbuf``          Wiring between the modules, bypass request
``mc_txbuf_ingress``  Skid and input registers, TKEEP check, beat decode, the
                      channel state carried with each held beat, packet state,
                      tail and prev register file
``mc_txbuf_list``     Channel lists, grant read and fill register, shared use,
                      stage events, ``head_lat`` and ``head_two_ok``
``mc_txbuf_alloc``    Bank and cell choice of the write, placement, bypass hold
``mc_txbuf_link``     Cell links in three register files per bank
``mc_txbuf_bank``     One data bank with its header file and free set
``mc_txbuf_free``     Free set of one bank
``mc_txbuf_out``      Read pipeline and ``rec_out`` register
``mc_txbuf_quota``    Quota table, placement check and ``tx_chan_ready``
===================== =========================================================

2. Ports
========

The unit has the ports below. The type of each struct port is a type
parameter that defaults to the ``mc_pkg`` type named.

================ ===== ===================== =================================================
Port             Dir   Type or width         Description
================ ===== ===================== =================================================
clk              in    1                     Core clock
rst_n            in    1                     Asynchronous reset, active low
link             in    ``mc_link_ctl_t``     Only ``init`` is used
ctrl             in    ``mc_ctrl_t``         Only ``tx_share_shift`` is used
s_tvalid         in    1                     Beat valid
s_tready         out   1                     Beat accepted when both are high
s_tdata          in    512                   Byte k at bits 8k+7:8k
s_tkeep          in    64                    Byte enables
s_tlast          in    1                     Last beat of a packet
s_tdest          in    8                     Channel
s_tuser          in    1                     Class of the packet, taken from its first beat
tx_chan_ready    out   256                   Bit c high: a full beat for channel c has room
credit_two       in    256                   Bit c high: channel c has two credits or more
stage_valid      out   1                     Cells of ``stage_chan`` became readable
stage_chan       out   8                     Channel of the stage event
stage_two        out   1                     Two cells staged, else one
head_lat         out   256                   Class of each channel's head staged record
head_two_ok      out   256                   A burst of two may be granted to the channel
byp_valid        out   1                     Bypass request for the beat in the holding register
byp_req          out   ``mc_bypass_req_t``   Channel, two records, class
byp_gnt          in    1                     Bypass granted in the same cycle
grant_valid      in    1                     Grant from sched, registered there
grant            in    ``mc_grant_t``        Channel, burst of two, queue, release
grant_onehot     in    256                   Bit ``grant.chan`` set, from the same register
rec_out          out   ``mc_rec_pair_t``     Up to two records for the packer, registered
tbl_req          in    ``mc_tbl_req_t``      Table access, TBL_QUOTA only
tbl_rdata        out   16                    Quota read data
tkeep_err        out   1                     Malformed TKEEP pulse
================ ===== ===================== =================================================

3. Records
==========

A beat is accepted in the cycle where ``s_tvalid`` and ``s_tready`` are both
high. A non-final beat carries 64 bytes. A final beat carries n bytes, where n
is the index of its highest set TKEEP bit plus one, or one byte when TKEEP is
zero. A beat of more than 32 bytes makes two records, and any other beat makes
one. Data byte 0 of the first record is beat byte 0, and data byte 0 of the
second record is beat byte 32. Bytes beyond a record's length are undefined
(a staged record shorter than 32 bytes carries its length in byte 31).

The header fields of each record are set as in the table below, where n is the
byte count of the beat.

========== ======================================== ========================================
Field      First record                             Second record
========== ======================================== ========================================
sop        Set on the first beat of a packet        Clear
eop        Set on a final beat of 32 bytes or less  Set on a final beat
cls        ``s_tuser`` of the packet's first beat   Same as the first record
len_m1     31 when n > 32, else n - 1               n - 33
chan       ``s_tdest``                              ``s_tdest``
========== ======================================== ========================================

Beats of different channels may interleave. Each channel keeps its own
packet state, so sop and cls follow that channel's beats only.

A malformed TKEEP never stops a beat. The outcomes are listed below, and
``tkeep_err`` pulses for one cycle in the cycle after the beat is accepted.

==================================================== ================== ===========
TKEEP                                                Bytes taken        tkeep_err
==================================================== ================== ===========
Non-final beat, all ones                             64                 0
Non-final beat, anything else                        64                 1
Final beat, contiguous from byte 0                   n                  0
Final beat, zero                                     1                  1
Final beat, not contiguous from byte 0               highest set + 1    1
==================================================== ================== ===========

A release grant produces one release record with sop set, eop and cls clear,
len_m1 equal to ``grant.rel_m1``, the granted channel and zero data. It reads no
cell.

4. Timing
=========

Cycle numbers in the table below count from the event in the first column.
The bypass path meets the latency share of two register stages from
acceptance to ``rec_out``.

====================================== ================================================
Event in cycle t                       Result
====================================== ================================================
Beat accepted                          Beat in the holding register in t+1
Beat in the holding register, bypass   ``byp_valid`` in t, records on ``rec_out`` in t+1
granted in t                           (two cycles after acceptance at the earliest)
Beat written to the banks              ``stage_valid`` in t+1, grant may name it in t+2
RAM grant (``grant_valid``)            Banks read in t, records on ``rec_out`` in t+2
Release grant                          Release record on ``rec_out`` in t+2
Grant changes a channel's head         ``head_lat`` updated in t+2
Cell appended to an empty list         ``head_lat`` updated in t+1
Beat accepted with a bad TKEEP         ``tkeep_err`` high in t+1
``tbl_req.rd`` with TBL_QUOTA          Value on ``tbl_rdata`` in t+1, held until the next read
``tbl_req.wr`` with TBL_QUOTA          New quota used from t+1
``ctrl.tx_share_shift`` changes        New shift used by the share in t+1, seen on
                                       ``tx_chan_ready`` in t+2
``credit_two`` changes                 Seen on ``tx_chan_ready`` in t+1
====================================== ================================================

``byp_valid`` is raised for the beat in the holding register when its channel
has no cell in the buffer and ``link.init`` is low. The request names the
records still to be sent, so the second half of a split beat is requested as
one record. When the bypass is not granted, the beat is written in the same
cycle if it can be placed. The exception is a latency-class beat refused while
a RAM grant was presented in this or the previous cycle. It stays in the
holding register for up to two cycles, because mc_sched holds off its picks to
free the ``rec_out`` slot for it within that time. A table read and write of one channel in one cycle
returns the old value.

``head_two_ok[c]`` is high while no two adjacent cells of channel c's list sit
in one bank, counting every cell written before the current cycle. Any two
cells that sched can name in a burst are then in different banks, whatever
grants it has issued since it last sampled the bit. The bit is low only after
a bank ran short, and it rises again once that pair has been read.

The unit relies on the scheduler rules below and checks them with assertions.

- ``grant_valid`` and ``byp_gnt`` are never high in one cycle.
- ``byp_gnt`` is never high in the cycle after ``grant_valid``, release grants
  included, because both would load ``rec_out`` in the same cycle.
- A grant names only cells already announced by stage events, and a burst of
  two only when ``head_two_ok`` was high.
- ``grant.rel_m1`` of a release grant is below 31.
- While ``grant_valid`` is high, ``grant_onehot`` has exactly the bit of
  ``grant.chan`` set. In other cycles it is not used.

5. Reservation, Share, Quota and Channel Ready
==============================================

Every channel owns ``CFG.tx_resv_cells`` (2) cells. The remaining cells, 512
with the default configuration, are shared. A channel holding u cells uses
max(0, u - 2) shared cells. Two limits apply to that shared use: the
channel's entry of TBL_QUOTA, 16 bits, reset to ``DefQuotaCells`` (512),
and the share. The share in cycle t is F >> s, where F is the shared space
less the shared use of the cells in the buffer at the start of cycle t (zero
when that use exceeds the shared space), and s is the value of
``TX_SHARE_SHIFT`` in cycle t - 1 (reset 2). A channel stops taking shared
cells once its use reaches the share, and the share falls as the free space
falls, so channels that are not granted leave part of the shared space to
the channels that are served.

5.1 Channel ready
-----------------

``tx_chan_ready[c]`` is a register. In cycle t+1 it is high when a beat of
two cells for channel c meets all three conditions below. Here u is the
cells of channel c in the buffer at the start of cycle t plus the cells of
its beats in the holding and skid registers and of a beat accepted in cycle
t, and S is the shared use of all channels counted the same way, each held
beat adding its exact increase of its channel's shared use.

=========== =================================================================
Condition   Rule
=========== =================================================================
Quota       max(0, u + 2 - 2) is at most the channel's quota
Space       S + inc + 2 is at most the shared space, where inc =
            max(0, u + 2 - 2) - max(0, u - 2) is the increase of the
            channel's shared use by the beat
Share       u + 2 is at most 2 (the beat fits the reservation), or
            max(0, u + 4 - 2) is at most the share
=========== =================================================================

At most one beat is accepted per cycle, and the bit of cycle t+1 counts
every beat accepted up to cycle t. A beat sent on the bit of the cycle before
is therefore unseen by at most one accepted beat, of at most two shared
cells, which the 2 of the space condition covers. The share is compared with
the shared use after this beat and one more for the same reason. An empty
channel needs 2 free shared cells by this rule (inc is 0), except under the
credit rule of section 5.3. ``tx_chan_ready`` is low during reset and in the
first cycle after it.

5.2 Placement
-------------

A beat in the holding register is written once a bank has room, its k
cells keep max(0, u + k - 2) at most the channel's quota plus 2, and the
registered shared use of the cells in the buffer plus the increase
max(0, u + k - 2) - max(0, u - 2) is at most the shared space, with u the
cells the channel holds. Otherwise the beat waits. No beat can therefore take
a cell reserved for another channel, and every channel with fewer than 2
cells always finds its missing reserved cells free.

A beat presented while its channel's bit is high by the rule of section 5.1,
or in the cycle after, never waits for quota or shared space (unless
software lowers a quota in between), and can wait only briefly when no bank
is free for its cells. Such a late beat may pass the quota by its own two
cells. A second beat admitted on the credit rule of section 5.3 may wait for
shared space until the cells of its channel's first beat are read. An
initialization removes all transmit credit, so such a beat admitted before
it waits until credit returns after the link comes up. A source that ignores
the bit may pass its quota by one beat, after which its beat waits at
``s_tready`` until the channel's cells drain and blocks every channel behind
it.

5.3 Space given to a served channel
-----------------------------------

A channel that holds no cell and has no beat held, and whose transmit credit
covers a full beat (``credit_two``, at least 2 credits in mc_txcred), is
always ready, whatever the other channels hold. Its first beat takes its own
reserved cells. A second beat presented on the bit of the cycle before may
wait in the holding register, but only for the cells of the first, which its
credit lets sched read. A channel without credit therefore never holds the
port, and a credited channel holds it only until its own cells are read.
The flag is one gate per channel ahead of the ``tx_chan_ready`` register.

A channel holding u cells is ready whenever its quota allows the beat, its
shared use after two beats, max(0, u + 4 - 2), is at most the share, and the
shared space holds the beat and one more. Channels without grants therefore
hold together at most what the share rule leaves them, and the rest of the
shared space stays free for the channels that are granted.

Release of idle credit (mc_txcred) skips channels marked busy, which mc_sched
does from the first stage event of a channel's cells until they are read,
and always leaves an idle channel at least two credits, whatever
``RELEASE_FLOOR`` holds. The credit that made an empty channel ready
therefore stays until the channel sends, including the cycles between its
ready bit and the stage event of its first beat. Only an initialization can
remove it, as section 5.2 describes.

When K channels without grants fill an empty buffer together, each stops at
about Shared / (K + 2^s) shared cells, and the free shared space settles at
about F = Shared x 2^s / (K + 2^s). A served channel is then ready while its
shared use after two beats is at most F >> s. The values for the default
configuration and shift are listed below. Each admission sees the state of
up to two beats before, so the free space can end up to 4 x 2^s x K / (K +
2^s) cells below F, which is the floor that the unit test checks.

=========================== ========== ========== ========== ==========
Figure                      K = 1      K = 2      K = 8      K = 64
=========================== ========== ========== ========== ==========
Shared cells per channel    102        85         43         8
Free shared space F         410        341        170        30
Floor checked (K >= 2)      \-         336        160        15
=========================== ========== ========== ========== ==========

Channels that stall one after another, each after the earlier ones have
settled, leave less, because each takes its share of what the others left.
After K such stalls the free shared space is about Shared x (2^s / (2^s +
1))^K, for example 86 cells after eight stalls at the default shift. A
larger shift keeps more space free against many stalled channels, at the
cost of the cells one channel may stage alone (Shared / (2^s + 1)).

5.4 Stalled consumers
---------------------

Channels whose consumers stall at the peer run out of credit while their
packets still arrive at the port, and the default quota is the whole shared
space. Three rules keep such channels from stopping the others. The share
stops their shared use at what section 5.3 leaves them. The space condition
of section 5.1 holds room for one beat more than the ready bit counts, so a
beat sent on the bit of the cycle before always finds its shared cells, and
no placement waits for shared space that only channels without credit could
free. An empty channel with credit for a full beat is ready by the credit rule
of section 5.3 even when channels without credit hold the whole shared space.
A beat sent on the ready bit therefore waits at ``s_tready`` only for a bank,
or, behind a first beat admitted on the credit rule, for cells that the
credit of its own channel lets sched read.

In build A, with the backlog of each stalled channel raised to 700 packets
(``+stall_packets=700``), ``top.throughput_stalled`` seed 1 measured 94.0%,
as with the default backlog. The unit test of section 8 drives stalled
channels that are never granted with a source that uses the bit of the cycle
before.

6. Reset and Initialization
===========================

During reset ``s_tready``, ``tx_chan_ready``, ``byp_valid`` and ``rec_out``
are low, and a grant or table write has no effect. Every list is empty, every
free list is full and every quota returns to its reset value. The first beat
can be accepted in the second cycle after reset, because ``s_tready`` is a
register. A table write in the first cycle after reset takes effect.

On a ``link.init`` pulse in cycle i, records of grants issued in cycles i - 1
and i are dropped, and ``rec_out`` is empty in cycles i + 1 and i + 2. The
cells of those grants are freed as usual. No bypass is requested in cycle i.
Staged cells, packet state and quotas are kept.

7. Assertions
=============

The concurrent assertions at the end of each module are listed below.

========================== ===========================================================
Assertion                  Property
========================== ===========================================================
a_grant_onehot             ``grant_onehot`` names ``grant.chan`` with a grant
a_grant_or_bypass          No grant and bypass grant in one cycle
a_no_bypass_after_grant    No bypass grant in the cycle after a grant
a_bypass_requested         A bypass grant answers a request
a_grant_staged             A grant names no more cells than the channel holds
a_two_banks                The two cells of a burst are in different banks
a_release_len              A release count is at most 31
a_bank_port                No bank is read and written in one cycle
a_pick_ref                 The prepared bank choice equals the rotating pick of the
                           banks free of reads
a_write_onehot             Each new cell is written to one bank
a_shared_sum               The shared use formed per append size equals the update
a_cells_conserved          Free cells plus listed cells equal ``CFG.tx_cells``
a_skid_order               The skid register is used only behind a full holding register
a_half_held                The split-beat flag is set only with a beat in the holding register
a_tvalid_held              ``s_tvalid`` stays high until the beat is accepted
a_out_one_source           A RAM read and a bypass never load ``rec_out`` together
a_data_select              The registered data selects of ``rec_out`` match the
                           registered grant
a_share_ready              A channel past the share with no held beat is not ready
a_reserve_ready            An empty channel with no held beat is ready when it has two
                           credits or 2 free shared cells
a_shared_space             The shared use of the cells in the buffer is at most the shared
                           space
a_room                     The stored quota flags of every channel match its count and quota
a_port_cells               A beat at the port carries one or two cells
a_no_underflow             No pop from an empty free set
a_no_overflow              No push into a full free set
a_nonempty                 The free set's empty flag matches its count
a_depth_pow2               The bank depth is a power of two
a_head_free                The cell handed out next is free
a_push_used                A freed cell was in use
a_count                    The free count equals the number of free bits
a_near_one_write           The tail and the first cell of a two-cell append differ in bank
a_far_one_write            The tail and the cell before it differ in bank on a two-cell append
a_cls_one_write            The two cells of a beat differ in bank
a_link_distinct            The tail and the cell before it are different cells
a_new_cells                The bank masks of the new cells match their addresses
a_held_known               A held register file write has a known address
========================== ===========================================================

8. Verification
===============

The unit testbench ``tb_txbuf`` runs three environments at once, each with its
own device, traffic and model. They differ in configuration, as listed below.

============ ========== ======= ======= =============== ============================
Environment  Channels   Cells   Banks   Active channels Purpose
============ ========== ======= ======= =============== ============================
cfg_a        256        1,024   8       24              Build A size
cfg_small    8          32      4       6               Banks run short, beats split
cfg_formal   4          16      2       4               Two banks, reads block writes
============ ========== ======= ======= =============== ============================

Each environment drives random beats on its active channels, with random
TLAST, TUSER and TKEEP (contiguous, zero and random patterns on final beats,
occasional bad TKEEP on non-final beats), and prefers channels whose ready bit
is high. A model scheduler issues registered grants of one or two records,
release grants and bypass grants under the rules of section 4, and holds back
grants for up to 300 cycles to fill the buffer. It drives ``grant_onehot``
with all bits set in cycles without a grant, so that a read through the select
outside a grant would corrupt a record. Quotas are written with random
values and read back, and the share shift is changed at random to 0 to 3 or
15. ``link.init`` is pulsed at random, and reset is applied
twice, once at the start and once in mid-traffic, each followed by a beat and
a quota write in the first cycle after reset.

The model is written from the rules in this chapter. It checks, in every
cycle, every record on ``rec_out`` (header, data bytes, queue bit and slot) in
the expected per-channel order, ``tkeep_err``, ``tbl_rdata``, every bit of
``tx_chan_ready`` against the three conditions of section 5.1, ``head_lat``
for channels not granted in the last two cycles, that no write passes the
quota by more than one beat, that the cells of all channels, with every
unused reservation counted as 2 cells, never pass ``CFG.tx_cells``, that a
beat accepted while its bit was high by the rule of section 5.1 or in the
cycle after never waits for quota or shared space (a bit high by the credit
rule of section 5.3 promises only the first beat of an empty channel), and
that a bypass is requested only for a channel with no staged cells. The
``credit_two`` flags are driven at random, and the scripted runs below set
them for the granted channels only. After the traffic
the buffer is drained, and the test fails if any record is missing, repeated
or left behind. Four single beats on an idle buffer must then appear on
``rec_out`` exactly two cycles after acceptance. A watchdog fails the test if
the three environments are not done within 200,000 cycles (a passing run
takes about 23,000).

A bank shadow in the model records the bank each of its records was written
to (from the cells written in each cycle) and keeps its own count of cells
per bank and per channel. From these it checks the allocation rules: no cell
is written to a bank read in the same cycle or to a full bank, the two cells
of a beat go to two banks, a cell joins the bank of its channel's last cell
only when every other bank is read or full, a beat with two cells left is
split only when no second bank is free or behind a same-bank pair, and two
cells are never appended behind a same-bank pair. It also checks that
``head_two_ok[c]``, when high, never covers two head records of one bank, and
that a two-cell grant never names two records of one bank.

Before the idle-buffer check, scripted scenarios drive each reworked
structure, with the grants, beats and bypass answers chosen by the script and
every check of the model in force. Each scenario fails the test if the
situation it drives did not occur, as counted by the model:

================================= ============================================================
Scenario                          Situation counted by the model
================================= ============================================================
Back-to-back grants               Grants of one channel in consecutive cycles while the
                                  channel held three cells or more, so the second grant reads
                                  the head fields and links completed by the first
Append and grant in one cycle     A grant of a channel and a write of its cells in one cycle
Link written in the last cycle    A grant whose link read returns a link written in the
                                  previous cycle (two cells staged, one written, the grant
                                  presented zero to four cycles later)
Cells that share a bank           One-cell grants of one channel read a bank in every cycle
                                  while one-cell beats of another are written every other
                                  cycle; with two banks a cell must join the bank of the cell
                                  before it. Full beats follow behind the same-bank pair, and
                                  the channel is then granted two cells at a time where
                                  allowed: two-cell grants held back by the pair, two-cell
                                  grants once it is read, and beats split behind it are all
                                  counted (required in cfg_formal, where there are two banks)
================================= ============================================================

In ``cfg_a`` a stalled fill follows the scenarios, four times: with 2, 8 and
64 channels that are never granted and a shift of 2, and with 2 channels and
a shift of 0. Eight further channels are granted whenever they hold cells,
two cells at a time. For 4,000 cycles the source offers a full single-beat
packet on each of these channels in turn, choosing from the bit of the cycle
before as the top-level source does, and with the bypass refused. The test
fails if a beat waits at the port for more than 8 cycles, if the free shared
space at the end is below the floor of section 5.3, if the share never held
a ready bit low, or if the served channels took fewer than 1,000 beats. The
buffer is then drained. The results of seed 1 are listed below.

========= ====== ================= ============ ====== ============ ============
Channels  Shift  Shared cells of   Free shared  Floor  Served beats Longest port
without                            space                            wait
grants           those channels                                     (cycles)
========= ====== ================= ============ ====== ============ ============
2         2      168               344          336    3,913        0
8         2      336               176          160    3,821        2
64        2      480               32           15     3,695        0
2         0      340               172          168    3,827        0
========= ====== ================= ============ ====== ============ ============

Two credit wedge runs follow in ``cfg_a``, with 255 and with 192 channels
that have no credit and are never granted, and one further channel that has
its ``credit_two`` flag set and is granted whenever it holds cells. For
4,000 cycles the source offers three packets of 64 to 256 bytes on each
channel without credit. It presents a beat of a channel only on the bit of
the cycle before, and goes on with the same channel while that bit stays
high, so that a second beat often follows the first on a bit that did not
count it. The source then offers ten packets of 200 bytes on the credited
channel, which holds no cell. The test fails if those 40 beats do not enter
within 320 cycles (8 cycles each, the port wait limit of the stalled fill),
or if any beat waits at the port for more than 8 cycles. ``+TEST=credit_wedge``
runs these two cases alone from reset. On seed 1 the credited channel took
its 40 beats in 156 cycles behind 255 channels and in 174 cycles behind 192,
with no port wait. The previous RTL fails this case.

The test is built with ``MC_FAKERAM`` defined, so the bank RAMs and register
files run on the simulation models of the ASAP7 macros in ``dv/macros``, as
in synthesis. These models return a scrambled word for a register file read
of an entry written at the same edge, and after a RAM write. The top-level
tests run the behavioural models of the same wrappers.

The results below are from the Verilator 5.052 build with the flags of
``make unit U=txbuf`` (assertions on, random initial state). The counts are
for the whole run of cfg_formal, random traffic and scenarios together.

====== ====== ================ ============== ============ ========== ===========
Seed   Result Records (cfg_a)  Back-to-back   Append with  Links of   Same-bank
                               grants         grant        last cycle cells
====== ====== ================ ============== ============ ========== ===========
1      Pass   48,449           1,433          1,774        715        1,010
2      Pass   46,522           790            734          424        570
3      Pass   48,403           1,088          1,004        462        746
4      Pass   48,026           1,083          1,021        503        777
5      Pass   48,009           836            699          343        599
====== ====== ================ ============== ============ ========== ===========

The records of ``cfg_a`` include those of the stalled fills and the credit
wedge runs. The rule of
section 5 changes the traffic, so the counts differ from those of the
previous rule (12,788 records and 928 back-to-back grants on seed 1). The
previous ``mc_txbuf_quota``, with only the ``ctrl`` port added, was run
against this testbench on a copy of the RTL outside the repository. It
fails every seed at cycle 7 of ``cfg_formal``, with a ready bit high beyond
the share. With the share also removed from the model, it fails every seed
between cycles 27 and 104 of ``cfg_formal`` or ``cfg_small``, because a beat
sent in the cycle after its bit was high waits in the holding register for
quota or shared space, which section 5.4 rules out. With the check of
such late beats removed as well, it passes the random traffic and fails the
first stalled fill on every seed, where the two channels without grants
hold all 512 shared cells against the floor of 336 free cells.

In ``cfg_a`` no cell joined the bank of the cell before it, because 1,024
cells in eight banks never ran short under this traffic. Those paths are
covered by ``cfg_formal`` (and rarely ``cfg_small``).

9. Synthesis
============

9.1 Structure and its choice
----------------------------

The unit before the rework kept next1, next2 and the class of all 1,024 cells
as flip-flop arrays written through per-entry address compares and read
through 1,024-way multiplexers behind the 256-way read of the channel lists,
all in one cycle, and repeated the quota arithmetic for each of the 256
channels in every cycle. Before technology mapping it came to 423,862 generic
cells with 59,910 flip-flops, and ABC mapping did not finish within the
2,400 s limit of ``make synth``.

The rework keeps every feature and rate, with the choices below, each made
from the synthesis figures of the unit and its modules:

================================ ============================================ =======================
Structure                        Choice                                       Effect measured
================================ ============================================ =======================
Cell links (1,024 cells)         Three register files per bank (cls, near,    Links: 22 bits per cell
                                 far), read in the cycle after the grant      instead of 21 bits of
                                 (1.1); a two-cell append behind a same-bank  flops with 1,024-way
                                 pair is split so the far file takes one      muxes; a first layout
                                 write                                        with 33 bits per cell
                                                                              was cut to 22
Cell header                      4 flag bits per cell in a register file per  4,096 flip-flops less
                                 bank; the length of a short cell in its      than 8 bits per cell
                                 last data byte
Free cells                       One bit per cell and a tree pick of the      1.4 k generic cells per
                                 lowest free cell                             bank instead of a FIFO
                                                                              of 128 x 7 flops
Channel lists                    Flip-flops (read by the grant in its own     One write source less
                                 cycle); the grant's head fields written      for the head fields and
                                 once, a cycle later, through the fill        no 256-way read by the
                                 register                                     fill channel
Held beats                       Channel state carried with the beat from     One 256-way read at the
                                 the port through the skid and input          port instead of three
                                 registers                                    (port, skid, input)
Quota and channel ready          A quota flag per channel recomputed only     mc_txbuf_quota: 57 k to
                                 for the channels named by each cycle's       37 k generic cells;
                                 events; the held channels checked in full;   per-channel compares
                                 per-channel reads of constants only          only against constants
================================ ============================================ =======================

Per-channel flip-flops remain where a 256-wide output or pick reads the state
in every cycle: the list count (``tx_chan_ready`` and the bypass rule), the
same-bank pair count (``head_two_ok``), ``head_lat``, the quota flag and the
packet state.

9.2 Timing
----------


Measured with ``make synth SYN_TOP=mc_txbuf SYN_UNIT=txbuf SYN_CORES=1`` (ASAP7,
3,000 ps, slow corner, ``syn/timing.tcl``) on a shared machine:

========================== =============== ========= ======= ================ =========== =============
Run                        Cells (mapped)  Flops     Macros  Area (um^2)      Worst slack Internal
========================== =============== ========= ======= ================ =========== =============
Before, flat (as issued)   not mapped      \-        \-      \-                \-          \-
After, flat (as issued)    not mapped      \-        \-      \-                \-          \-
After, per module ABC      362,550         51,140    16      70,626           -557.2 ps   +525.6 ps
One-hot reads, per module  320,352         51,140    16      67,966           -657.9 ps   +742.9 ps
One-hot grant register,    350,464         51,140    16      69,585           -187.8 ps   +760.8 ps
per module
========================== =============== ========= ======= ================ =========== =============

The two flat runs were stopped in ABC by the 2,400 s limit. Before mapping
the first held 423,862 generic cells and 59,910 flops, and the second, stopped
after 35 CPU minutes, held 198,490 generic cells and 50,595 flops.

The per-module runs add ``SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0`` to
the same command, so ABC maps each module on its own (18 to 30 minutes for the
whole unit). The committed design is the last row. The "One-hot grant
register" row is the unit as in section 1, with ``grant_onehot`` as one input
port per channel. In the runs above it the failing paths all started at
``grant.chan`` (TNS -4.38 ns x 1,000) and ran through the 256-way reads of the
list registers and the quota table into the bank, register file and free-set
addresses. Each channel bit drove one level of those reads, several thousand
loads, and ABC's buffering (``buffer -c`` of the flow's script) built it as a
chain of 27 two-drive buffers (1.3 ns) rather than a tree. Decoding the index
into a one-hot select inside the unit (the "One-hot reads" row, not kept) only
moved that chain onto the predecoded lines. With the select registered in
sched, one flop per channel, each select net drives the 58 AND terms of its
own channel, and the read of the granted channel's head takes 270 ps (one
AND-OR level and four OR gates) instead of the buffer chain.

The grant paths still fail, by less. The worst path from ``grant_onehot``
(-144.2 ps, 42 cells) reads the head, forms the read bank mask, and runs
through the write allocator (banks free of reads, the pick of the first bank
and the new cell's index) into the write enable of a flop of the ``cls``
register file of ``mc_txbuf_link``. It is logic depth, about 1.6 ns after the
read, with no net above ten loads. The worst path from the fields of
``grant`` ends at the same flop with -121.7 ps. Closing them needs a shorter
allocator after the read, which this revision does not have.

The ten worst paths of the unit (TNS -1.14 ns x 1,000 over all failing
paths) start at ``s_tdest``, which selects the channel
state of the beat at the port (count, tail, prev, pair count, packet state
and quota, 60 bits) through 256-way reads. The worst path (-187.8 ps, 42
cells) continues from that read through the held-beat charge of
``mc_txbuf_quota`` into the shared-space compare of every channel's
``tx_chan_ready`` flop, and spends about 220 ps in the buffer chain of
``s_tdest[0]``. ``s_tdest`` comes from the user side, so no register of
another unit can stand in for it.

9.3 Changes for the failing paths
---------------------------------

The unit was then split into the modules of section 1.4 and changed as
below for the two failing groups of paths. Both changes keep the port timing
of section 4 and the ``tx_chan_ready`` cycle of section 5.

============================== =================================================
Path                           Change
============================== =================================================
``s_tdest`` to                 The beat at the port is charged to the shared
``tx_chan_ready``              space with its full cell count, and its
                               channel's bit is taken from three quota flags
                               per channel (section 1.3). The 256-way read by
                               ``s_tdest`` now feeds only the carried state in
                               the skid and input registers.
Grant to the write enables     The allocator prepares three candidate banks
                               for the first cell, the fallback bank and three
                               candidates after each for the second cell from
                               the registers of the cycle. The grant's banks
                               only pick among them. The write enables are
                               one-hot per bank, and every register file of a
                               bank writes the cell that bank hands out next
                               (``free_head``), so no address is muxed after
                               the pick.
============================== =================================================

The unit synthesis of this revision (``make synth SYN_TOP=mc_txbuf
SYN_UNIT=txbuf SYN_CORES=1 SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0``
under ``timeout 3600``) was started and stopped by the 3,600 s limit during
ABC mapping of ``mc_txbuf_quota``, on a shared machine with a load average
near 50. It therefore gave no cell count and no timing, and the figures of
section 9.2 are those of the revision before the split. A second run of the
same target finished on a quieter machine: 363,217 cells, 51,675 flops, 16
macros, worst slack -364.2 ps from the ``grant_onehot`` port through the list
update into the link files, and 458.6 ps of register-to-register slack. The
``s_tdest`` path no longer appears among the worst paths.

The allocation choices are unchanged, and ``make unit U=txbuf`` passes seeds 1
to 5 with the record counts of section 8. With the build B top built by
``make top_b``, ``top_b.throughput`` seed 1 measured 94.1 % (target 92 %),
``top_b.latency_idle`` seed 1 measured 8.0 and 12.0 cycles (targets 8 and
12), and ``top_b.random_traffic`` seed 1 passed. The mutants of the unit
(M01, M02, M03, M40, M41 and M42) build and are killed by seed 1.

9.4 Grant paths
---------------

The netlist of the run above was timed again with one worst path per
endpoint group from the grant ports (``grant_onehot``, ``grant`` and
``grant_valid``), a report that ``syn/timing.tcl`` does not print. Every
failing group, listed below, runs from the 256-way read of the granted
channel through the bank mask and the allocator, and then through the append
into wide fanouts or adders.

============================== ========== =========================================
Endpoint group                 Slack ps   Last logic before the endpoint
============================== ========== =========================================
Far and near link files        -364.2     Link write enables, decoded per entry
Carried state of the holding   -263.0     11-bit increment of the pair count by
register (``in_st``)                      the append
Carried state of the skid      -226.7     The same
register (``skid_st``)
Pair counts (``chan_bad``)     -164.5     The same
Quota flags (``room``)         -148.7     Room bit index formed from the append
List counts (``chan_count``)   -133.8     Count plus the append
Fill register pair count       -52.3      Pair count plus the append
Cell count (``cells_used``)    -49.5      Count plus the append
List tails (``chan_tail``)     -5.7       Append fanout
============================== ========== =========================================

The changes below remove logic from those paths without moving any cycle at
the ports.

================================ ==============================================
Change                           Effect on the grant paths
================================ ==============================================
Held write of the register       The write enable, address and data end at the
files (``HOLD_WRITE``)           held-write register, not at the enables of
                                 128 entries
Second-cell check from the       ``pick1_valid`` is formed from the candidate
candidates                       checks instead of from the one-hot pick
Link writes from the allocator   ``link_tail`` and ``link_prev`` are formed in
                                 ``mc_txbuf`` from the append and the kept
                                 tail flags of the list, away from the fanout
                                 of the append inside the list module
Counts formed per append size    Counts, pair counts and quota flags are formed
                                 for each value of the append and of the pair
                                 increment, which only pick the result
================================ ==============================================

The unit of this revision was synthesized with the same command (``make
synth SYN_TOP=mc_txbuf SYN_UNIT=txbuf SYN_CORES=1 SYNTH_HIERARCHICAL=1
SYNTH_MINIMUM_KEEP_SIZE=0`` under ``timeout 3600``) in 15 minutes, with 873 MB
at its peak. The result is compared with the previous run below.

=================== ============ ============ ======== ======== ========== ===========
Run                 Cells        Flops        Area um2 Slack ps TNS ns     Internal ps
=================== ============ ============ ======== ======== ========== ===========
Previous revision   363,217      51,675       69,585   -364.2   -5,071.5   458.6
This revision       367,780      52,379       71,596   -249.9   -116.5     653.8
=================== ============ ============ ======== ======== ========== ===========

The worst path per endpoint group from the grant ports, taken from the new
netlist with the same query as above, is listed below. The link files now
end at the held-write registers of ``mc_rf_1r1w``.

=================================== ========== ==========
Endpoint group                      Before ps  After ps
=================================== ========== ==========
Link files (held write registers)   -364.2     -3.7
``in_st``                           -263.0     -249.9
``skid_st``                         -226.7     -141.0
``chan_bad``                        -164.5     -92.2
``cells_used``                      -49.5      -90.0
``chan_count``                      -133.8     -78.2
Free counts of the banks            over 116.9 -32.1
``chan_prev``                       -2.9       -29.2
=================================== ========== ==========

The grant paths therefore still fail the unit budget by up to 249.9 ps, and
the paths through the first cell of the allocator (free counts, ``chan_prev``
and ``cells_used``) fail by more than before, because that choice was not
shortened and the synthesis of the wide fanouts after it differs from run to
run. The
worst one runs from the 256-way read (about 450 ps) through the bank mask
and the allocator, which now gives its first cell at about 2,390 ps, then
forms ``link_inc`` and adds it to the pair count, and fans out into the
pair count of the carried state of the holding register. The pair count is
written in the RTL as a pick between the count and the count plus one, but
synthesis folds the pick back into an adder with ``link_inc`` as its carry
in (the netlist has a carry chain after the ``link_inc`` gates). Forming
the incremented count from each source of the pair count before their
multiplexer, so that no pick stands between one value and that value plus
one, is the next step. The held-state update of ``mc_txbuf_ingress`` adds
about 200 ps after the fanout. The ``cells_used`` count serves only an
assertion, but it is a port of ``mc_txbuf_list`` and is kept. The
``s_tdest`` paths meet with 658.6 ps (to ``tx_chan_ready``), the ``link``
paths with 450.1 ps, and ``byp_gnt`` with 691.9 ps. At the top
``grant_onehot`` comes from one register per channel in ``mc_sched``, so the
1,200 ps input budget of the unit run overstates these paths, but no top
timing shows it.

The same revision charges the beat at the port with its exact shared increase
(sections 1.3 and 5) instead of its full cell count. This adds a read of two
bits per channel through the one-hot ``s_tdest`` decode, and the increase of
0 to 2 cells then only picks among compares of the free shared space, so the
``s_tdest`` path to ``tx_chan_ready`` gains a 256-way AND-OR of two bits and
a small add.

The build A top of this revision, with the scheduler of the same revision,
was built with ``make JOBS=2 top`` and run with ``build/top/Vtb
+TEST=<name> +seed=<n>``. Every figure equals the one measured before, as
listed below, and no cycle at the ports of either unit moved.

========================== ==== ===================================== ========
Test                       Seed Figure                                Result
========================== ==== ===================================== ========
``latency_idle``           1    TVALID to last lane word, lane word   8, 12
                                to TLAST (cycles)
``latency_bulk``           1    Extra wait behind bulk (cycles)       2
``credit_return``          1    Freed cell to header, 8 pending, and  5, 5
                                after a NAK (cycles)
``throughput``             1    Payload each way                      94.1 %
``throughput_one``         1    Payload each way                      94.1 %
``throughput_after_burst`` 1    Payload each way                      94.1 %
``throughput_stalled``     1    Payload each way                      94.0 %
``random_traffic``         1, 2 Scoreboard                            pass
========================== ==== ===================================== ========


9.5 Flip-flops by register
--------------------------

The flip-flops of the unit are counted by register below. The count is taken
with Yosys after ``proc`` on the unit's file list, with ``MC_FAKERAM`` set and
the macros as black boxes. It gives 47,040 flip-flops. The revision before
the tail and prev register file of section 1.3 gave 52,362 in the same count,
against 52,379 in the synthesis of section 9.4. The last column tells whether
the register is per-channel list state, another per-channel table, a per-cell
table or part of the data path.

=================================== ================================ ========= ==============
Group                               Registers                        Flops     Kind
=================================== ================================ ========= ==============
Cell links, near file               ``u_link`` ``u_near``, 8 x 128   11,264    Per-cell
                                    x 11
Cell links, far file                ``u_link`` ``u_far``, 8 x 128    10,240    Per-cell
                                    x 10
Cell links, class file              ``u_link`` ``u_cls``, 8 x 128    1,024     Per-cell
                                    x 1
Cell headers                        ``u_hdr``, 8 x 128 x 4           4,096     Per-cell
Register file pipelines             ``mc_rf_1r1w`` held writes and   915       Per-cell
                                    read data, 32 files
Tail word file pipeline             ``u_chan_word`` held write and   53        Per-channel
                                    read data
List heads                          ``chan_head``, ``chan_head2``    5,120     List state
List counts                         ``chan_count``                   2,816     List state
Same-bank pair counts               ``chan_bad``                     2,816     List state
Class of the head                   ``head_lat``                     256       List state
Quota table                         ``quota``, 256 x 16              4,096     Per-channel
Quota flags                         ``room``, 256 x 3                768       Per-channel
Packet state                        ``open``                         256       Per-channel
Channel ready                       ``tx_chan_ready``                256       Per-channel
Free sets of the banks              ``free_q``, counts and flags     1,096     Per-cell
Skid and holding registers          ``skid_beat``, ``in_beat``       1,176     Data path
Carried channel state               ``skid_st``, ``in_st``           120       Data path
Read pipeline and output            ``u_out``, ``rec_out``           579       Data path
Fill register                       ``fill_*``                       49        Data path
Other                               Stage event, shared use, table   44        Other
                                    read data, allocator, tail word
                                    read flag
Total                                                                47,040
=================================== ================================ ========= ==============

The per-cell tables (28,635 flip-flops with their held writes and free sets)
are the largest group. Their register files are already ``mc_rf_1r1w``
instances, but each file holds 128 entries of 1 to 11 bits, at most 1,408
bits, and ``mc_rf_1r1w`` places a file in a fakeregfile macro only above
4,096 bits. They are therefore built from flip-flops with a 128-way read
multiplexer per bit. The files of one bank cannot be merged into one wider
file, because in one cycle a bank can take a class write at its free cell, a
near write at the tail and a far write at the cell before the tail. A
fakeregfile_128x64 macro (281 um2) is smaller than the 1,408 flip-flops of a
near file alone, so placing the near and far files in macros at low width
use would remove 21,504 flip-flops and their multiplexers.

The class file holds the same bit as the class flag of the header file,
written at the same cell in the same cycle. It is kept because the link read
of a one-cell grant reads head2 while the header file of a same-bank pair is
busy with the data read of head.

Tail, prev and the class of the open packet are now in the register file of
section 1.3, which removes 5,376 flip-flops and the 256-way read of 21 bits at
the port, for 54 flip-flops of file pipeline and read flag. The quota table
stays in flip-flops for two reasons. The grant's quota flag update reads the
granted channel's quota in the grant cycle, so the flags of the next cycle
need it without a cycle of read ahead. The table also resets every entry to
``DefQuotaCells``, which a register file cannot do. The open packet flag is
kept for the same reset reason, and the heads, counts and pair counts are
read in the grant cycle or by a 256-wide output in every cycle.

9.6 Synthesis with the tail register file
-----------------------------------------

The unit with the register file of section 1.3 was synthesized with ``make
synth SYN_TOP=mc_txbuf SYN_UNIT=txbuf SYNTH_HIERARCHICAL=1
SYNTH_MINIMUM_KEEP_SIZE=0 SYN_CORES=1`` on a shared machine. The results are
listed below against the figures of section 9.4.

================= ============ ============
Figure            Before       After
================= ============ ============
Cells (mapped)    367,780      333,233
Flops             52,379       47,059
Macros            16           18
Area (um^2)       \-           68,071
Worst slack       -249.9 ps    -279.3 ps
Internal slack    +653.8 ps    +502.8 ps
================= ============ ============

The two new macros are the fakeregfile_128x64 pair of ``u_chan_word``. The
worst path still starts at ``grant_onehot`` and ends at the carried pair count
of the holding register (``in_st``), with a logic depth of 49, and the total
negative slack is -112.4 ns. The worst internal path now starts at the read
data of ``u_chan_word``, because the macro output arrives about 160 ps later
than a flip-flop output. It passes through the allocator into the carried
count of the holding register. The unit remains above the budget of 250,000
cells. The link and header files of the banks (26,624 flip-flops with their
read multiplexers) are the largest remaining group, and moving them into
fakeregfile macros requires ``mc_rf_1r1w`` to accept a macro below its
4,096-bit limit.

9.7 Register file macros
------------------------

Every register file of the unit is now placed in a fakeregfile macro whatever
its size, through the ``MACRO`` parameter of ``mc_rf_1r1w``. Each cls, near,
far and header file takes one ``fakeregfile_128x64``, 32 macros in all, and
the channel word file of section 1.3 takes two ``fakeregfile_128x64`` at the
full size and one ``fakeregfile_32x46`` at ``CFG_REDUCED``. These files
already held their writes for one cycle, so no cycle at the ports moves.

Two changes around the RAMs go with them. A bank of 128 cells takes one
``fakeram7_256x256``, of which it uses half, instead of two
``fakeram7_64x256``, because the larger macro has less area (2,751.9 against
3,034.8 um^2 in the liberty views) and needs no row select on its 256 read
bits. ``mc_rf_1r1w`` and ``mc_ram_sp`` are listed in the table below as they
now map. The record data of ``rec_out`` is an AND-OR of the eight bank outputs
and the bypass data. One select per bank and record, and one for the bypass,
is registered with the grant, so no bank number is decoded after the RAM read.
A release selects no bank for the first record and holds the second.

==================== ================ =========================================
Wrapper              Shape            Macros
==================== ================ =========================================
``mc_ram_sp``        Depth 65 to 255  One ``fakeram7_256x256`` per 256 bits of
                                      width
``mc_ram_sp``        Other depths     ``fakeram7_256x256`` for a multiple of
                                      256, else ``fakeram7_64x256``, in rows
``mc_rf_1r1w``       ``MACRO`` set or ``fakeregfile_128x64``, ``_64x64`` or
                     over 4,096 bits  ``_32x46`` by depth, in rows and columns
==================== ================ =========================================

The reduced wrapper was synthesized with ``make synth
SYN_TOP=mc_txbuf_reduced SYN_UNIT=txbuf SYN_CORES=2`` after the first change
alone and after all three. At ``CFG_REDUCED`` the unit keeps all 1,024 cells
and 8 banks at 16 channels. The results are listed below.

=============================== ======= ====== ====== ======== ===========
Revision                        Cells   Flops  Macros Slack ps Internal ps
=============================== ======= ====== ====== ======== ===========
Link and header files in macros 54,597  5,154  48     +300.5   +988.4
All three changes               41,772  4,800  41     +218.4   +901.8
=============================== ======= ====== ====== ======== ===========

The second run took 10 minutes at a peak of 0.55 GB. Its worst path, 35
cells, runs from the ``grant_onehot`` input into the carried state of the
holding register, and its worst register-to-register path, 37 cells, from the
read data of the channel word macro into the free count of a bank. The unit
is still 1,772 cells above the 40,000 cells that a layout run can take.

The same wrapper synthesized with ``SYNTH_HIERARCHICAL=1
SYNTH_MINIMUM_KEEP_SIZE=0`` added gives 44,113 cells, shared among the
modules as listed below. In that run the path from ``grant_onehot`` to the
holding register fails by 80.7 ps, which is the unit budget of that input
port, as in section 9.4.

======================================= ======== =========================================
Group                                   Cells    Content
======================================= ======== =========================================
``mc_txbuf_ingress``                    8,070    Skid and holding registers of 588 bits
                                                 with their enables and selects
``mc_txbuf_free`` (eight)               7,416    Free bits, lowest-cell tree and decoders
``mc_txbuf_list``                       6,343    Lists of 16 channels, fill and shared use
``mc_txbuf_quota``                      5,476    Quota table, flags and placement check
``mc_txbuf_bank`` (eight)               4,928    Write data select of 256 bits per bank
``mc_txbuf_out``                        4,350    Output register and record data select
``mc_txbuf_alloc``                      2,787    Bank and cell choice
Register file pipelines (33)            3,330    Held writes, forwards and read data
``mc_txbuf_link`` and the rest          1,413
======================================= ======== =========================================

The full-size unit (``make synth SYN_TOP=mc_txbuf SYN_UNIT=txbuf
SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 SYN_CORES=1``) has not been
synthesized with this revision, so its cell count and timing are still those
of section 9.6. At the full size, the count of section 9.5 (Yosys after ``proc`` with
``MC_FAKERAM`` set and the macros as black boxes) gives 20,258 flip-flops and
42 macros, 8 ``fakeram7_256x256`` and 34 ``fakeregfile_128x64``, against
47,040 flip-flops and 18 macros before.

``make unit U=txbuf`` passes seeds 1 to 5 with the counts of section 8, and
``make unit U=mem`` passes seeds 1 and 2 with shapes forced into macros. The
build A top of this revision (``make top``) gives the results below.

====================== ======== ===================================== ========
Test                   Seeds    Figure                                Result
====================== ======== ===================================== ========
``latency_idle``       1        TVALID to last lane word, lane word   8, 12
                                to TLAST (cycles)
``throughput``         1        Payload each way                      94.1 %
``reset_mid_a``        1, 2     Scoreboard                            Pass
``random_traffic``     1, 2, 3  Scoreboard                            Pass
====================== ======== ===================================== ========

9.8 Staging share
-----------------

The share of section 5 adds to ``mc_txbuf_quota`` a 4-bit shift register,
one subtract and shift of the registered shared use, and for each channel a
subtract of its count from the share with three compares (0, 1 and 2 extra
cells). The compares gate the existing ready terms of each channel, so the
path runs from the ``shared_used`` register through the share and one
channel's compare into its ``tx_chan_ready`` flop. The placement check of
that revision compared only the carried count and quota. The physical
reservations of section 5.2 add to it the shared increase of the held beat,
which picks among compares of the registered shared use (section 1.3), and
the credit rule of section 5.3 adds one gate per channel ahead of the
``tx_chan_ready`` register. The figures of this section are for the
revision before those two additions.

The full-size unit of this revision was synthesized with ``make synth
SYN_TOP=mc_txbuf SYN_UNIT=txbuf SYNTH_HIERARCHICAL=1
SYNTH_MINIMUM_KEEP_SIZE=0 SYN_CORES=2``. The results are listed below
against the previous full-size run, of revision 46c4f59 with the register
file macros of section 9.7 (Implementation Notes, section 4).

================= ============ ============
Figure            Before       After
================= ============ ============
Cells (mapped)    176,709      191,653
Flops             20,261       20,265
Macros            42           42
Worst slack       -276.7 ps    -276.7 ps
Internal slack    +466.9 ps    +468.2 ps
================= ============ ============

The worst path still runs from the ``grant_onehot`` port into the carried
state of the holding register, and the worst register-to-register path from
the read data of ``u_chan_word`` into the cell count of ``mc_txbuf_list``.

The build A top of this revision was built with ``make top`` and run with
``build/top/Vtb +TEST=<name> +seed=1``, with the results below.

============================================ ===================================== ========
Test                                         Figure                                Result
============================================ ===================================== ========
``throughput``                               Payload each way                      94.1 %
``throughput_one``                           Payload each way                      94.1 %
``throughput_after_burst``                   Payload each way                      94.1 %
``throughput_stalled``                       Payload each way                      94.0 %
``throughput_stalled`` with                  Payload each way (10.2 % before)      94.0 %
``+stall_packets=700``
``latency_idle``                             TVALID to last lane word, lane word   8, 12
                                             to TLAST (cycles)
``latency_bulk``                             Extra wait behind bulk (cycles)       2
``stress``                                   Scoreboard                            Pass
``quota_change``, seeds 1 and 2              Staging cells held at each quota      Fail on
                                                                                   seed 1
============================================ ===================================== ========

On seed 1 the share stopped channel 43 at 68 shared cells under its raised
quota of 74, as section 5 intends, while the expected value of
``quota_change`` at that revision followed the quota alone. The test now
allows for the share and passes on seeds 1 and 2 (Top-Level Testbench
chapter, sections 3 and 8.3).

The build B tops of the same revision (``make top_b``, ``build/top_b/Vtb``)
give the results below on seed 1. ``throughput_stalled`` is limited by the
credit window of the receive buffer (Build B chapter, section 6).

============================================ ===================================== ========
Test                                         Figure                                Result
============================================ ===================================== ========
``throughput``                               Payload                               94.1 %
``throughput_one``                           Payload                               94.1 %
``throughput_after_burst``                   Payload                               94.1 %
``throughput_stalled``                       Payload (65.6 % before)               69.5 %
``latency_idle``                             TVALID to last lane word, lane word   8, 12
                                             to TLAST (cycles)
``latency_bulk``                             Extra wait behind bulk (cycles)       2
``stress``                                   Scoreboard                            Pass
============================================ ===================================== ========
