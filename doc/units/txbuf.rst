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
flops, the cell count, the first two cells (head and head2), the last two
cells (tail and the one before it) and the number of adjacent cell pairs that
share a bank. Per cell it keeps two links, to the next cell and to the cell
after that, so that a burst of two can be taken from one channel in every
cycle with a single lookup. The record header without its channel (8 bits) is
held per bank in a 128 x 8 register file beside the data RAM. Every bank has
its own free list, a FIFO of free cell indices that starts full.

Reads go first. The grant arrives from a register in sched, so the banks
read in a cycle are known at the start of that cycle. The write allocator then
places the cells of the beat in banks that are not being read and that have a
free cell, starting from a rotating pointer. The first cell avoids the bank of
the channel's last cell whenever another bank is available. The two cells of
one beat always go to two banks in one cycle. When only one bank is
available, the first cell is written alone and the second follows in a later
cycle, possibly in the same bank.

The input has a holding register and a skid register. ``s_tready`` is the
registered inverse of "skid register full", so it never depends on
``s_tvalid`` in the same cycle. A beat that cannot be placed or bypassed waits
in the holding register, and ``s_tready`` falls once the skid register is full
as well.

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
s_tvalid         in    1                     Beat valid
s_tready         out   1                     Beat accepted when both are high
s_tdata          in    512                   Byte k at bits 8k+7:8k
s_tkeep          in    64                    Byte enables
s_tlast          in    1                     Last beat of a packet
s_tdest          in    8                     Channel
s_tuser          in    1                     Class of the packet, taken from its first beat
tx_chan_ready    out   256                   Bit c high: a full beat for channel c has room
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
second record is beat byte 32. Bytes beyond a record's length are undefined.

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

5. Reservation, Quota and Channel Ready
=======================================

Every channel owns ``CFG.tx_resv_cells`` (2) cells. The remaining cells, 512
with the default configuration, are shared. A channel holding u cells uses
max(0, u - 2) shared cells, and its shared use may not exceed its entry of
TBL_QUOTA. The table has one 16-bit entry per channel, reset to
``DefQuotaCells`` (512).

A beat of k cells for a channel holding u cells is placed only when both
conditions below hold, where S is the sum of the shared use of all channels.
The beat otherwise waits in the holding register, and ``s_tready`` falls
behind it.

- max(0, u + k - 2) is at most the channel's quota.
- S plus the increase of the channel's shared use is at most the shared space.

``tx_chan_ready[c]`` is a register. In cycle t+1 it is high when a beat of two
cells would pass both conditions for channel c, taking as the cells of each
channel its cells in the buffer at the start of cycle t plus the cells of its
beats in the holding and skid registers and of a beat accepted in cycle t. A
beat accepted while its channel's bit is high therefore never waits for
quota, unless software lowers a quota in between. It can still wait briefly
when no bank is free for its cells. A source that ignores the bit is still
served in order, and its beat waits at ``s_tready`` until the channel's cells
drain. ``tx_chan_ready`` is low during reset and in the first cycle after it.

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
a_grant_or_bypass          No grant and bypass grant in one cycle
a_no_bypass_after_grant    No bypass grant in the cycle after a grant
a_bypass_requested         A bypass grant answers a request
a_grant_staged             A grant names no more cells than the channel holds
a_two_banks                The two cells of a burst are in different banks
a_release_len              A release count is at most 31
a_bank_port                No bank is read and written in one cycle
a_cells_conserved          Free cells plus listed cells equal ``CFG.tx_cells``
a_skid_order               The skid register is used only behind a full holding register
a_tvalid_held              ``s_tvalid`` stays high until the beat is accepted
a_out_one_source           A RAM read and a bypass never load ``rec_out`` together
a_shared_bound             Shared use never exceeds the shared space
a_reserve_ready            An empty channel with no held beat is ready
a_no_underflow             No pop from an empty free list
a_no_overflow              No push into a full free list
a_nonempty                 The free list's empty flag matches its count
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
grants for up to 300 cycles to fill the buffer. Quotas are written with random
values and read back. ``link.init`` is pulsed at random, and reset is applied
twice, once at the start and once in mid-traffic, each followed by a beat and
a quota write in the first cycle after reset.

The model is written from the rules in this chapter. It checks, in every
cycle, every record on ``rec_out`` (header, data bytes, queue bit and slot) in
the expected per-channel order, ``tkeep_err``, ``tbl_rdata``, every bit of
``tx_chan_ready`` against the charged-cell rule, ``head_lat`` for channels not
granted in the last two cycles, that writes respect the quota rule, and that a
bypass is requested only for a channel with no staged cells. After the traffic
the buffer is drained, and the test fails if any record is missing, repeated
or left behind. Four single beats on an idle buffer must then appear on
``rec_out`` exactly two cycles after acceptance.

The results below are from the Verilator 5.052 build with the flags of
``make unit`` (assertions on, random initial state). Because the field
``release`` of ``mc_grant_t`` is a reserved word, ``rtl/mc_pkg.sv`` does not
compile as it stands, and these runs used a copy of the package with only that
field renamed. ``make unit U=txbuf`` itself stops at the package until it is
fixed.

====== ====== ===================== ===================== ======================
Seed   Result Records (cfg_a)       Split beats           Bypasses in two
                                    (cfg_small)           cycles (cfg_a)
====== ====== ===================== ===================== ======================
1      Pass   15,059                12                    59
2      Pass   13,738                5                     43
3      Pass   14,024                14                    39
4      Pass   12,650                4                     45
5      Pass   12,681                7                     32
====== ====== ===================== ===================== ======================

In ``cfg_a`` no beat was split and ``head_two_ok`` never fell, because 1,024
cells in eight banks never ran short under this traffic. Those paths are
covered by ``cfg_small`` and ``cfg_formal`` only.

Timing at 333 MHz has not been checked by synthesis. The longest paths are
expected from ``grant`` through the head lookup and the link lookup into the
list registers, and from ``byp_gnt`` through the write enables into the banks
and the list registers.
