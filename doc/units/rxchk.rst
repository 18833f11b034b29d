========================
Receive check (mc_rxchk)
========================

1. Design
=========

The receive check takes one flit per cycle from ``mc_lane_rx``, checks its
CRC and type, passes the header fields of every good flit to the transmit
side and decides whether a data flit is accepted. It holds the expected
sequence number E and the NAK state of the link. The flit stream has no
backpressure, so the CRC pipeline (``mc_crc32``) advances every cycle and the
flit is carried beside it in two registers. The decision is made in the cycle
the CRC is ready, and every output is registered.

2. Ports
========

The ports are listed below.

============ ===== ======== ========================================================
Port         Dir   Width    Description
============ ===== ======== ========================================================
clk          in    1        Core clock
rst_n        in    1        Active-low asynchronous reset
link         in    struct   ``mc_link_ctl_t``, ``active`` and ``init`` are used
ctrl         in    struct   ``mc_ctrl_t``, only ``nak_timer`` is used
flit_valid   in    1        A flit is present, no ready
flit         in    512      Flit, byte k at bits 8k+7:8k
room         in    1        The receive buffer can take two more records
acc_valid    out   1        The payload of an accepted data flit
acc_payload  out   416      Flit bytes 8 to 59
ret          out   struct   ``mc_ret_t`` from every good flit
exp_seq      out   10       E, the next expected sequence number
nak_req      out   1        A NAK is waiting for a header
nak_sent     in    1        The framer committed the NAK into a header
flit_evt     out   1        Pulse per flit received
crc_evt      out   1        Pulse per bad flit (CRC or type)
seq_evt      out   1        Pulse per sequence gap or lost tail
nak_evt      out   1        Pulse per good flit carrying a NAK from the peer
============ ===== ======== ========================================================

3. Pipeline
===========

A flit presented in cycle f is checked as shown below.

===== =====================================================================
Cycle Stage
===== =====================================================================
f     Flit input, CRC first stage
f+1   CRC second stage, flit register
f+2   CRC compared, type and sequence decision, ``room`` sampled
f+3   ``acc_valid``, ``ret`` and events registered
===== =====================================================================

The latency from ``flit_valid`` to ``acc_valid`` is 3 cycles.

4. Rules
========

4.1 Good flits
--------------

A flit is good when its CRC field equals the CRC-32 of bytes 0 to 59 and its
type is FT_IDLE, FT_DATA, FT_IDLE_NAK or FT_DATA_NAK. Any other flit is bad,
raises ``crc_evt`` and is otherwise ignored. Every good flit, in or out of
sequence, drives ``ret`` for one cycle with the fields below.

============= ============================================================
Field         Value
============= ============================================================
valid         1
nak           Type bit 2
ack           Header acknowledge
cred_valid    2'b11
cred          Header credit updates, ``cred[0]`` from bits 43:24
============= ============================================================

4.2 Sequence
------------

The distance D is (S - E) mod 1024, where S is the header sequence. The
outcomes of a good flit are listed below.

========== ================ ===============================================
Type       Distance         Outcome
========== ================ ===============================================
Data       D = 0, room high Accepted, ``acc_valid``, E advances by one
Data       D = 0, room low  Refused, NAK raised
Data       1 to 511         Gap, ``seq_evt``, NAK raised
Data       512 to 1023      Duplicate, discarded silently
Idle       1 to 511         Lost tail, ``seq_evt``, NAK raised
Idle       0 or 512 to 1023 No action
========== ================ ===============================================

A bad flit also raises a NAK. The table applies while ``link.active`` is high
in the decision cycle. The flits decided after it falls are covered in
section 4.4.

4.3 NAK state
-------------

The NAK state has three values. A raised NAK has an effect only in the first.

======== ===================================================================
State    Behavior
======== ===================================================================
NONE     A raised NAK moves to PEND
PEND     ``nak_req`` is high. ``nak_sent`` moves to SENT and loads the timer
         with ``ctrl.nak_timer``. An accepted flit in the same cycle moves
         to NONE instead
SENT     An accepted flit moves to NONE. The timer counts down by one per
         cycle, and in the cycle it reaches one the state returns to NONE,
         or to PEND if a NAK is raised in that cycle
======== ===================================================================

A NAK carries E, read by the framer when it commits the header. After
``nak_sent`` in cycle t, a new NAK can be raised from cycle t + ``nak_timer``
on. A timer value of zero never expires. A NAK that is requested but not yet
sent is kept when the expected flit arrives, because a NAK carrying the
current E is harmless.

While ``link.active`` is low the state is held at NONE and E is kept. The
replay at resume already resends from E, so a NAK held across a retrain would
only cost a second replay.

4.4 Leaving the active state
----------------------------

The lanes stop delivering flits when the link leaves the active state, but up
to two flits already in the pipeline reach their decision cycle (f+2) after
``link.active`` has fallen. None of them is accepted, and none raises a NAK.
E does not advance while the link is down, and the peer resends from E at
resume, so no payload is lost. Accepting one would deliver its payload twice to
``mc_rxbuf``.

These flits are still checked for a gap, so a flit lost on the wire just before
the link leaves the active state is logged even when only one of them reveals
it. Their distance is taken from a second sequence L instead of E. L equals E
while the link is active and, after it falls, advances by one for each good
in-order data flit that is dropped. The outcomes are listed below, with D taken
as (S - L) mod 1024.

========== ================ ===============================================
Type       Distance         Outcome
========== ================ ===============================================
Data       D = 0            Dropped, L advances by one
Any        1 to 511         Gap or lost tail, ``seq_evt``
Any        Other values     No action
========== ================ ===============================================

Measuring from E instead would log a sequence error after every clean retrain,
because the second of two back-to-back data flits is one ahead of the frozen E.
A bad flit does not advance L, so a good flit behind it is logged as a gap, as
it is while the link is active. Their header fields still drive ``ret``, and
``flit_evt``, ``crc_evt`` and ``nak_evt`` still pulse as for any other flit.
The replay after the resume recovers a lost flit in every case.

5. Initialization
=================

A ``link.init`` pulse sets E and L to zero and the NAK state to NONE. The flit
presented in that cycle and the two flits already in the pipeline are
discarded without outputs or events.

6. Verification
===============

The testbench ``tb_rxchk`` sends 20,000 flits with a transmitter model that
mixes data and idle flits, gaps, duplicates, NAK flags, flipped bits, bad
types on a good CRC and random ``room``. A framer model answers ``nak_req``
after 0 to 6 cycles and restarts the sequence at E after each NAK, as
go-back-N does. A reference model of sections 4 and 5, with its own bit
serial CRC, predicts every output cycle by cycle, including ``nak_req`` and
``exp_seq``. An initialization is applied half way, a retrain with a NAK
requested but not sent at five eighths, and a reset at three quarters, with
the next flit in the first cycle after it. A watchdog stops the run after
100,000 cycles. Seeds 1, 2 and 3 were run and passed, each with accepted,
refused, duplicate and bad flits and NAK timer expiries reached.

Three more retrains are applied between eleven sixteenths and three quarters.
In each of them the transmitter model sends only in-order data flits, one per
cycle with ``room`` high, and ``link.active`` falls with flits still in the
pipeline. The cases and the events required of each are listed below.

======================== ====================================================
Retrain                  Required events
======================== ====================================================
Clean                    At least two in-order flits dropped, no ``seq_evt``
Lost while active        ``seq_evt`` before and after ``link.active`` falls
Lost late                ``seq_evt`` only after ``link.active`` falls
======================== ====================================================

In the lost late case one flit is skipped 0 to 2 cycles before
``link.active`` falls, so that only a flit decided after it fell reveals the
loss. The whole run must also contain gaps logged while active, in-order flits
dropped and gaps logged after active fell. The previous revision of the check,
which dropped every flit decided after active fell without an event, fails
every seed on ``seq_evt`` in both retrains with a lost flit.

After the reset the NAK timer is set to 1 for 625 flits and then to 0 for 625
flits. A timer of 1 must expire at least once and a timer of 0 never. The last
3,125 flits mix in flits 511, 512, 513 and 1023 ahead of the transmitter's
sequence, of both types. The run must check data and idle flits at exactly
511 and 512 ahead of E, so the boundary between a gap and a duplicate is
tested from both sides. A copy of the check that takes a distance of 512 as a
gap passes every phase before these and fails them on seed 1.

The counts of ``make JOBS=2 unit U=rxchk`` are given below for each seed.

======================================== ======== ======== ========
Count                                    Seed 1   Seed 2   Seed 3
======================================== ======== ======== ========
Flits sent                               20,000   20,000   20,000
Accepted                                 8,779    8,738    8,530
Gaps logged while active                 6,474    6,529    6,778
Dropped after active fell, in order      5        4        4
Gaps logged after active fell            4        5        5
Expiries with a NAK timer of 1           49       42       35
Data flits checked at 511 ahead of E     62       58       54
Data flits checked at 512 ahead of E     68       75       60
======================================== ======== ======== ========
