===========================================
Packer and Framer (mc_pack, mc_pack_framer)
===========================================

1. Design
=========

``mc_pack`` turns the records from the staging buffer into 52-byte flit
payloads, and ``mc_pack_framer`` turns the flits from ``mc_replay`` into
64-byte link flits with a filled header and a CRC-32. The two modules sit on
either side of ``mc_replay``, so a replayed flit gets a fresh header and CRC.

The packer holds two input queues of ``CFG.pack_queue_depth`` records each, one
for the latency class and one for bulk, built as rings in ``mc_pack_queue``
(section 3). Each queue shows its first three records to the packer,
counting records that arrive on ``rec_in`` in the same cycle, so a record can
be packed in the cycle it arrives. Every cycle in which the payload register is
free, the packer fills one payload from up to three records and loads it into
the payload register. A record stays at the head of its queue until its last
byte has been packed, and a record that runs past the end of a payload is
finished at byte 0 of the next one.

The framer fills the header when it accepts a flit from ``mc_replay`` and
computes the CRC in two register stages (``mc_crc32``). The flit body and the
CRC leave together after the second stage.

2. Ports
========

2.1 mc_pack
-----------

The packer has the ports below, besides ``clk`` and ``rst_n``.

============ ===== ======== ========================================================
Port         Dir   Width    Description
============ ===== ======== ========================================================
link         in    struct   Link control; only ``init`` is used
rec_in       in    struct   Up to two records (``mc_rec_pair_t``) for the queue
                            named by ``rec_in.lat``; no ready
lat_pop      out   2        Records that left the latency queue at the last edge
bulk_pop     out   2        Records that left the bulk queue at the last edge
bulk_busy    out   256      Channel c has a record in the bulk queue or on
                            ``rec_in`` for the bulk queue
pay_valid    out   1        Payload valid, held with stable data until taken
pay_ready    in    1        Payload taken when both are high
pay_data     out   416      Payload, byte j at bits 8j+7:8j
============ ===== ======== ========================================================

The sender of ``rec_in`` must never offer more records than a queue has room
for. The scheduler keeps one credit per queue entry, takes credits at the grant
and returns them from ``lat_pop`` and ``bulk_pop``. The pop counts are
registered, so a credit returns one cycle after its entry is free. The sum of
``lat_pop`` and ``bulk_pop`` is at most 2. ``bulk_busy`` is combinational from
the queue registers and ``rec_in``.

2.2 mc_pack_framer
------------------

The framer has the ports below, besides ``clk`` and ``rst_n``.

============== ===== ======== ======================================================
Port           Dir   Width    Description
============== ===== ======== ======================================================
link           in    struct   Link control; ``active`` and ``init`` are used
txf_valid      in    1        Flit from ``mc_replay`` (``mc_txflit_t``)
txf_ready      out   1        Flit accepted and header committed when both are high
txf            in    struct   Data or idle, sequence number, payload
exp_seq        in    10       Acknowledge (E) placed in the header
nak_req        in    1        A NAK is wanted
nak_sent       out   1        Pulse, the header committed this cycle carries the NAK
hdr_cred       in    2 x 20   Two credit updates for the header
hdr_cred_take  out   1        Pulse, ``hdr_cred`` was committed this cycle
flit_valid     out   1        Flit to the lanes
flit_ready     in    1        Flit taken when both are high
flit           out   512      Flit with header and CRC
flit_evt       out   1        Pulse, a flit went to the lanes
data_evt       out   1        Pulse, that flit was a data flit
nak_evt        out   1        Pulse, that flit carried a NAK
============== ===== ======== ======================================================

``txf_ready``, ``nak_sent`` and ``hdr_cred_take`` are combinational from
``flit_ready`` and the link state.

3. Input Queues
===============

Each queue is a ring of ``CFG.pack_queue_depth`` entries, which must be an
even number. An entry holds one record, trimmed to its length
in ``mc_pack``, and its size in bytes. Records are written at the tail and
never move. The head and tail pointers are one-hot rings, and a valid bit per
entry marks the stored records. ``rec_in.rec[0]`` is written at the tail and
``rec_in.rec[1]`` at the entry after it, so the two always land in entries of
opposite parity and the write data is chosen once for the even entries and
once for the odd ones. A record that is packed in the cycle it arrives is
still written, and the head moves past it.

Each head view is an AND-OR select. View h takes the entry at head + h when h
is below the stored count, ``rec_in.rec[0]`` when h equals the count and
``rec_in.rec[1]`` when h is one above it. The selects come from registers
only, so only record data passes through the views in the packing cycle.

The packer's three slots read only the views they can take, as listed below.
Slot 0 is the partly sent record or the first record of the flit.

====== ============== ==========
Slot   Latency views  Bulk views
====== ============== ==========
0      0              0
1      0, 1           0, 1
2      1, 2           0, 1, 2
====== ============== ==========

The bulk queue also decodes the channel of every stored and arriving record
into ``bulk_busy``. The latency queue leaves this decode out, because no port
needs its channel occupancy.

Arriving records are written before the pops of the same cycle free their
entries. The stored count plus the records on ``rec_in`` must therefore never
exceed the depth, which the scheduler's credits ensure (section 2.1).

4. Packing Rules
================

Records are packed into the payload in the order below. Each rule holds in
every payload.

1. A record that ran past the end of the previous payload is finished first,
   from byte 0.
2. Whenever a new record starts, the head of the latency queue is taken if
   there is one, otherwise the head of the bulk queue. Records of one queue
   leave in the order they arrived.
3. A record header is never split. With one byte left, the payload is padded.
4. At most two records end in one payload. A third record is started only when
   it runs past the end of the payload.
5. At most one release record is placed in a payload. A release record that
   would follow another one waits for the next payload.
6. When no further record is ready, or rule 3, 4 or 5 stops the next one, the
   rest of the payload is padding. Padding is all zero, and its first byte is
   zero.

A record is ready in the cycle it appears on ``rec_in``. The packer never
waits for more records, so a lone packet leaves in the next cycle. A record is
2 bytes of header plus its data bytes, or 2 bytes for a release record. Data
bytes beyond the record length in ``mc_record_t.data`` are ignored.

A release record is the only record of 2 bytes and never runs past the end of
a payload, so only slots 0 and 1 can both hold one, and rule 5 compares their
sizes. When both are release records, slot 1 is left for the next payload, and
so is slot 2, which would start at byte 4 and could not run past the end.

A full stream of 34-byte records fills every payload without padding, because
record starts fall on even byte positions. The user data rate is then 32/34 of
the payload, 94.1%.

5. Header Fill
==============

The framer commits a header in each cycle in which ``txf_valid`` and
``txf_ready`` are both high. The fields are taken from the inputs of that
cycle as listed below.

======= ===================================================================
Field   Value
======= ===================================================================
type    DATA or IDLE from ``txf.data``, with the NAK bit when ``nak_req``
        is high (DATA_NAK or IDLE_NAK)
seq     ``txf.seq``
ack     ``exp_seq``, zero in build B
cred0   ``hdr_cred[0]``, zero in build B
cred1   ``hdr_cred[1]``, zero in build B
======= ===================================================================

``nak_sent`` is high in exactly the cycles in which a header is committed while
``nak_req`` is high. ``hdr_cred_take`` is high in every commit cycle of build A
and never in build B.

6. Pipeline and Latency
=======================

The latencies on an idle link with no stall are given below.

=============================================== ========
Path                                            Cycles
=============================================== ========
``rec_in`` valid to ``pay_valid``               1
``txf`` accepted to ``flit_valid``              2
=============================================== ========

The packer has one register stage, the payload register. Its combinational
path runs from the ``rec_in`` register through the head views and slot
selects, two position adders and three byte shifters, and from the
placement decision through the pop counts to the head rings,
the stored counts and the entry valid bits. The shifters are sized to the
positions that the packing rules allow. The first record is shifted down by
at most 33 bytes and the second up by at most 34. A third record runs past the
end of the payload, so it starts between bytes 19 and 50 and only its first 33
bytes are shifted. The size and timing of the packer after synthesis are given in the
Implementation Notes.

The framer stages move together. When the lanes stall with ``flit_ready``
low and the output stage is full, both stages and the CRC hold and
``txf_ready`` is low. A stalled output flit is held stable.

7. Initialization and Link Loss
===============================

On ``link.init`` the packer empties both queues, drops the records on
``rec_in`` in that cycle, forgets a partly packed record and clears
``pay_valid``. It reports no pops for the ``init`` cycle.

While ``link.active`` is low or ``link.init`` is high, the framer holds
``flit_valid`` and ``txf_ready`` low, commits no header and empties both
stages. Flits in the stages are lost, and replay resends them.

8. Verification
===============

``tb_pack`` in the unit tests drives the packer and framer together, with a
stand-in for ``mc_replay`` that numbers payloads in order and sends idle flits
when it has none or when told to hold. The testbench feeds both queues with
random records under the scheduler's credit and ordering rules, two cycles
after each grant, and checks the following:

- every record arrives once and in order per channel, parsed back from the
  payload bytes, with bytes beyond its length ignored;
- the packing rules of section 4, including that no payload ends more than one
  release record, that padding only appears when no record could have been
  placed, and that a payload appears whenever a record was ready and the
  payload register was free;
- ``lat_pop``, ``bulk_pop`` and ``bulk_busy`` against the model's queue
  contents;
- every flit's CRC against zlib ``crc32`` over DPI-C, every header field
  against the values at commit, and that each NAK request is sent in exactly
  one header;
- stable outputs while stalled, and the latencies of section 6.

The run must also place a record header in the last two bytes of a payload
and pad the last byte alone while a record is ready, at least once each. Seeds
1 to 3 gave 630 to 645 of the first and 112 to 121 of the second. The release
stream must hold a release record back for the next payload at least once.

The phases are a latency probe, a full stream of 34-byte bulk records on 32
channels, a release stream, random mixed records on 16 channels, small and
release records on 8 channels (the two-end rule), all 256 channels with
``link.init`` pulses and ``link.active`` drops, and 34-byte records on 4
channels with ``init`` pulses. The release stream grants one release record
in every cycle, as back-to-back release grants of the scheduler do, while the
lanes take a flit in 60% of cycles and the replay stand-in holds in 10%, so
release records queue behind each other. It is followed by 4,000 cycles of
release grants among mixed records on 16 channels. The results are given
below.

=================================== ======================================
Check                               Result
=================================== ======================================
Seeds 1, 2 and 3                    Pass
``rec_in`` to ``pay_valid``         1 cycle
Accepted flit to ``flit_valid``     2 cycles
Full stream, 2,000 cycles           2,000 payloads, no padding, 94.12%
Release stream, 400 cycles          216 to 229 release records, 214 to
                                    222 of them held for the next payload
=================================== ======================================

Five single-line faults were also applied to copies of the packer and framer
and run on seed 1: the latency-first choice removed, a header allowed in the
last payload byte, a third record allowed to end, one byte too many kept from
a record, and ``hdr_cred_take`` raised without a commit. All five were caught.
