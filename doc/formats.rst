========================
Maratea-C2C Link Formats
========================

1. Flit
=======

A flit is 64 bytes. In the 512-bit flit vector, byte k occupies bits 8k+7 to
8k. At x8, logical lane n carries bits 64n+63 to 64n, so lane 0 carries the link
header. The table below gives the fields.

=========== ============= =========================================================
Bytes       Bits          Field
=========== ============= =========================================================
0 to 7      63:0          Link header (section 2)
8 to 59     479:64        Payload, 52 bytes of records or padding (section 3)
60 to 63    511:480       CRC-32
=========== ============= =========================================================

The CRC is the IEEE 802.3 CRC-32 of bytes 0 to 59, equal to zlib's ``crc32``
of those bytes. Bit i of the CRC value is placed at flit bit 480+i, so byte 60
holds its least significant byte.

2. Link Header
==============

Every flit carries a complete header. The table below gives its fields.

======== ====== ================================================================
Bits     Field  Contents
======== ====== ================================================================
3:0      type   Flit type (section 2.1)
13:4     seq    Data flit: its sequence number. Idle flit: the sequence number
                of the next data flit the transmitter will send
23:14    ack    Next sequence number the sender's receiver expects (E)
31:24    chan0  Channel of the first credit update
43:32    limit0 Low 12 bits of that channel's cumulative limit
51:44    chan1  Channel of the second credit update
63:52    limit1 Low 12 bits of that channel's cumulative limit
======== ====== ================================================================

Both credit updates are always present. A repeated or stale update is
harmless, because a receiver of credit accepts only a limit that moves forward.
In build B the forward headers carry zero in ``ack``, ``chan0``, ``limit0``,
``chan1`` and ``limit1`` and the receiver ignores them.

2.1 Flit types
--------------

The type values are listed below. Bit 1 marks data and bit 2 marks a NAK. A NAK
asks the peer to resend from the sequence number in ``ack``.

===== ========== ==============================================================
Value Name       Meaning
===== ========== ==============================================================
0x1   IDLE       No records, not stored for replay
0x2   DATA       Records, sequenced and replayable
0x5   IDLE_NAK   Idle flit carrying a NAK
0x6   DATA_NAK   Data flit carrying a NAK
0xF   TRAIN      Reserved for training words and alignment markers
===== ========== ==============================================================

A flit with a good CRC and any other type is treated as a flit with a bad
CRC. The type 0xF never appears in a flit with a good CRC, so a training word
cannot be taken for the header of a flit.

3. Records
==========

The payloads of consecutive data flits form one byte stream of records. A
record is one receive-buffer cell and one credit. It is a two-byte header
followed by 1 to 32 data bytes. The table below gives the header.

====== ====== ===================================================================
Byte   Bits   Field
====== ====== ===================================================================
0      0      SOP, first record of a packet
0      1      EOP, last record of a packet
0      2      Class, 1 for the latency class
0      7:3    Length of the data minus one
1      7:0    Channel
====== ====== ===================================================================

The packing rules are these:

- A record that is not the last of its packet carries 32 data bytes.
- A record header never straddles two flits. Record data may continue into the
  next data flit.
- At most two records end in one flit. A record ends in the flit that holds its
  last data byte.
- A header byte 0 of zero would describe a one-byte record without EOP, which
  cannot occur. It marks padding to the end of the payload.

A 256-byte packet is eight 34-byte records, so a full stream of such packets
uses 94.1% of the payload capacity.

3.1 Release record
------------------

A release record returns unused credit. It is a bare header with SOP set, EOP
clear and a length field below 31, and it has no data bytes. It returns the
length field plus one credits (1 to 31) of its channel. It is sequenced,
ordered and replayed like data, and it ends in the flit that holds its header.

A payload carries at most one release record. A receiver drops a second
release record of a payload and counts it.

4. Byte Order of the User Data
==============================

An input beat of 64 bytes is split into two records of 32 bytes. Beat byte k
becomes data byte k of the first record for k below 32 and data byte k-32 of the
second record otherwise. The output reassembles beats the same way, and the last
beat of a packet carries the remaining bytes from byte 0 upward.
