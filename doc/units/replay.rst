==================
Replay (mc_replay)
==================

1. Design
=========

``mc_replay`` numbers the data flits, keeps their payloads until the peer
acknowledges them and resends them with go-back-N. It sits between
``mc_pack`` and ``mc_pack_framer`` and offers the framer one flit in every
cycle while the link is active. A flit is a new payload, a replayed payload
or an idle flit.

The transmitter keeps three sequence numbers of ``CFG.seq_bits`` bits: the
next number to assign (N), the oldest unacknowledged flit (A) and the replay
pointer (R), which is the next flit to read for a replay and equals N outside
a replay. The payloads of flits A to N-1 are held in a single-port RAM of
``CFG.replay_entries`` words of 416 bits (``mc_ram_sp``), at the entry given
by the low bits of the sequence number. A new payload is written in the cycle
it is taken, and a replay reads one entry per cycle. Both never happen in one
cycle, because new payloads are only taken outside a replay.

The output is a register that is reloaded whenever the framer takes its flit
and in every cycle in which ``link.active`` is low. It is loaded with the
replayed flit whose RAM read completes in this cycle, else with the new
payload, else with an idle flit.

2. Ports
========

The unit has the ports below, besides ``clk`` and ``rst_n``.

============ ===== ======== ==========================================================
Port         Dir   Width    Description
============ ===== ======== ==========================================================
link         in    struct   ``active``, ``init``, ``resume`` and ``peer_exp``
ctrl         in    struct   ``replay_timer`` and ``replay_limit``
pay_valid    in    1        Payload from ``mc_pack``
pay_ready    out   1        Payload taken and numbered N when both are high
pay_data     in    416      Payload
ret          in    struct   ``valid``, ``nak`` and ``ack`` (v) of a good peer flit
txf_valid    out   1        Equal to ``link.active``
txf_ready    in    1        The framer takes ``txf`` when both are high
txf          out   struct   ``data``, ``seq`` and ``payload`` (``mc_txflit_t``)
retrain_req  out   1        Level, the replay limit was passed
replay_evt   out   1        Pulse, a go-back-N that resends at least one flit began
limit_evt    out   1        Pulse, the replay count passed ``ctrl.replay_limit``
============ ===== ======== ==========================================================

``pay_ready`` is combinational from ``txf_ready`` and registers only. A
stalled ``txf`` is held stable. ``replay_evt`` and ``limit_evt`` are
registered and rise in the cycle after their cause.

3. Sequence Rules
=================

A payload is taken when ``txf_ready`` is high, no replay is in progress and
fewer than ``CFG.replay_window`` flits are outstanding ((N - A) mod
2^seq_bits). It becomes data flit N. The window is judged on the registered A,
so a release takes effect one cycle later.

An idle flit carries R in ``seq``. Outside a replay R equals N, the next
number the transmitter will assign. During a replay it is the next flit that
will be resent, so the peer never sees an idle flit ahead of its expected
sequence while a go-back-N is under way.

The return ``ret.ack`` (v) is the peer's next expected sequence. It is valid
when (v - A) mod 2^seq_bits is at most (N - A) mod 2^seq_bits, and every other
value is ignored, NAK included. A valid v releases every flit before v, so A
becomes v. The events of one cycle are applied as listed below, in order of
priority.

================================= ============================================
Event                             Action
================================= ============================================
``link.resume``                   ``peer_exp`` is taken as an acknowledge if
                                  valid, and replay starts from the new A. The
                                  replay count is cleared. ``ret`` is ignored
                                  in this cycle.
Valid NAK                         Release to v, then replay from v. Counted
                                  when v differs from N.
Timer expiry                      Replay from A. Always counted.
Valid acknowledge beyond R        Release to v, and the replay continues from
                                  v because flits before v need no resend.
================================= ============================================

A replay restarts cleanly when a new go-back-N arrives during one. A payload
taken in the cycle of a go-back is part of the replayed range.

A released flit is never loaded into the output register. A valid
acknowledge can arrive while the RAM read of a flit is in flight and
release that flit without any redirect, because R is already past the new A.
The read data is then dropped and an idle flit carrying R is loaded in its
place. The check is made against the acknowledge of the cycle in which the
data would be loaded.

A flit already held in the output register while ``txf_ready`` is low is not
withdrawn when an acknowledge releases it. The framer may take ``txf`` in any
cycle in which ``txf_valid`` is high, and both units assert that a stalled
flit stays valid and unchanged until it is taken, so replacing it would break
the handshake. The flit is sent once more, and the receiver discards it as a
duplicate. This is harmless for the reasons below.

- Only a resent flit can be released while it is held. A new data flit has
  never reached the peer, so no valid acknowledge can pass it.
- The flit's sequence S was in [A, N) when it was loaded and lies before the
  acknowledge v. The peer's E is at least v when the flit arrives and at most
  N, because the link keeps order and no payload is taken while ``txf`` is
  stalled. (E - S) mod 1024 is therefore 1 to ``CFG.replay_window`` (256 in
  build A, 511 in build B), which the receiver classifies as behind E. It
  raises no NAK and delivers nothing.
- Its header is filled by the framer at send time, so the acknowledge and
  credit updates it carries are current and are used as those of any good
  flit.

The cost is one flit slot, as for an idle flit. At most one such flit is
held at a time, and each needs an acknowledge with progress during a stall
of the lanes in a replay. Stalls are the marker cycle, PHY ready low and the
later cycles of a flit at x4 and x2.

4. Timer and Replay Limit
=========================

The replay timer counts cycles while ``link.active`` is high and flits are
outstanding. It expires in a cycle in which its count is at least its limit
and no acknowledge with progress, valid NAK or resume arrives. It is cleared
by progress, by every go-back-N, by ``link.resume``, by ``link.init`` and while
nothing is outstanding, and each clear loads the limit from
``ctrl.replay_timer``. A write of REPLAY_TIMER therefore applies from the next
start of the timer and never moves the expiry of a running timer.

The replay count is the number of counted replays since the last progress.
Progress, ``link.resume`` and ``link.init`` clear it, and it stops at
``ctrl.replay_limit`` + 1. ``retrain_req`` is high while ``link.active`` is
high and the count is above ``ctrl.replay_limit``, and ``limit_evt`` pulses
once when the count first goes above the limit.

5. Pipeline and Latency
=======================

The latencies with ``txf_ready`` high are given below.

============================================== ========
Path                                           Cycles
============================================== ========
``pay_valid`` to the data flit on ``txf``      1
NAK on ``ret`` to the first replayed flit      2
``link.resume`` to the first replayed flit     2
============================================== ========

The testbench measures the first figure on every payload. The second follows
from the pipeline below, and the testbench only bounds it by allowing at most
two idle flits before the first resent flit.

In the cycle of a go-back, the flit loaded into the output register is an
idle flit carrying the replay start, or the new payload if one was taken. The
RAM read issued in that cycle completes in the next, so replayed flits follow
back to back from the second cycle. When ``txf_ready`` is low, the pending
read is issued again, because the RAM output is valid only in the cycle after
a read. A read dropped by an acknowledge costs one idle flit and leaves the
timing of the following reads unchanged.

6. Initialization and Retrain
=============================

``link.init`` sets N, A and R to zero, clears the read in flight, the timer
and the replay count, and loads an idle flit with sequence 0. No payload is
taken in that cycle.

While ``link.active`` is low, ``txf_valid`` is low, the timer holds and the
sequence state is kept. The output register is reloaded in every such cycle,
so the flit it held when the link went down is withdrawn. That flit has
already been numbered, and sending it ahead of the replay would show the peer
a gap and draw a NAK that starts a second, counted go-back.

``link.resume`` arrives while ``link.active`` is still low and starts the
go-back-N of section 3 from ``link.peer_exp``. In that cycle the output
register is loaded with an idle flit carrying the go-back point, and the read
of that flit is issued. The first flit offered after the resume is therefore
an idle flit with the peer's E (or A when ``link.peer_exp`` is outside the
window), and the replay follows back to back from the next cycle. Flits that
were numbered before the retrain and lost in the framer and lanes are resent
by this replay.

7. Verification
===============

``tb_replay`` in the unit tests drives the unit with a peer model. The peer
receives the flits taken on ``txf`` after a programmable delay and loss rate,
keeps its expected sequence, raises a single outstanding NAK on a gap, and
returns acknowledges and NAKs over a delayed return path with loss. The
testbench also injects acknowledges outside the window. A reference
transmitter, written from sections 3 and 4, checks every flit taken: its
sequence, its payload against the payload taken for that number, idle
sequence numbers, no idle flit inside a replay and at most two before its
first resent flit. It also checks ``pay_ready`` in every cycle with a payload
offered, that every payload taken is on ``txf`` in the next cycle,
``retrain_req``, ``replay_evt`` and ``limit_evt``. The one flit
already loaded when a NAK, a timer expiry or an acknowledge redirects the
replay is checked only for its payload. After a resume no such exception is
made, and the first flit taken must carry the go-back point. Every
data flit taken must also lie in [A, N) as they stood after the cycle that
loaded it, so that no flit released before its load is sent. A data flit
released after its load must lie behind A by at most the window, and the
peer model must see it as a duplicate. The testbench drives ``link.resume``
with ``link.active`` low and raises ``link.active`` in the next cycle, as
``mc_train`` does.

A directed case runs first. Flit 0 is lost, the link retrains and resumes
from 0, and a valid acknowledge of 1 is injected in the cycle in which the
read of flit 0 completes. It then requires an idle flit in place of flit 0,
and initializes both sides because the injected acknowledge is not one the
peer model would send. This case fails on the unit without the dropped read.

Two more directed cases follow. In the first, the link retrains under full
traffic with flits on the wire and a data flit ahead of the peer's E held in
``txf``. After the resume the peer must receive its E first, raise no NAK in
the next 400 cycles, and the resume must be the only go-back. In the second,
every flit reaches the peer but no acknowledge returns, so the timer replays
from A. The lanes stall with a resent flit held in ``txf``, and an
acknowledge of every flit arrives. The held flit must be sent exactly once
more, every resent flit must reach the peer as a duplicate, and no NAK may be
raised. The first case and the one above fail on a unit that keeps the held
flit across the link loss.

A fourth directed case writes REPLAY_TIMER while the timer runs with flits
outstanding and no acknowledge returning. The timer is lowered from 200 to
40 at a count of 100, and the go-back must come when the count reaches 200.
It is then raised to 1,000 at a count of 20 of the new limit, and the go-back
must come at 40. A unit that compares the running count with the register
itself fails this case in the cycle after the first write.

A sweep then loses one data flit twelve times, so that the peer NAKs, and
breaks the link 0 to 11 cycles after the go-back starts, by a retrain with
``link.resume`` or, at every third offset, by ``link.init``. Each break must
fall inside the replay in at least six of the twelve cases (all twelve on
seeds 1 to 3), and every check of the reference transmitter stays in force
through the break and the traffic after it.

A second instance at ``CFG_B`` runs on its own before the peer model
starts. No acknowledge returns, as when every sideband frame is corrupted,
and the replay timer is 0xFFFF. Exactly 511 data flits with sequences 0 to
510 must go out, followed for the rest of 1,533 cycles by idle flits naming
511, with ``pay_ready`` low and no go-back. An acknowledge beyond N must
release nothing, and an acknowledge of 511 must bring flit 511 within ten
cycles. This case fails on a unit that lets the window reach 512 flits.

The phases are a clean link, a full window behind a 150-cycle delay, random
loss with invalid acknowledges and timer replays, total loss of returns until
the limit requests a retrain, ``link.init`` in mid-traffic, loss of every data
flit while idle flits pass (so the peer repeats its NAK), and sparse traffic.
A retrain with ``link.resume`` is run whenever ``retrain_req`` rises. A drain
then requires every flit to be acknowledged, and a quiet time of three timer
periods must resend nothing. The replay timer is 200 cycles and the limit 4.
The results of ``make unit U=replay`` are given below.

====================================== =====================================
Check                                  Result
====================================== =====================================
Seeds 1, 2 and 3                       Pass
Build B flits sent with no acknowledge 511
Sequence wraps at 1,024 per seed       14 to 15
Go-backs per seed                      202 to 209
Timer expiries per seed                25 to 28
Invalid acknowledges per seed          215 to 252
Cycles with the window full per seed   463 to 465
Retrains per seed                      13 to 14, one directed and eight
                                       in the go-back sweep
Released flits sent again per seed     1, in the directed case
====================================== =====================================

The SymbiYosys proofs at ``CFG_FORMAL`` are described in the formal proof
chapter. The replay proofs of ``make formal``, run on this revision, gave the
results below.

================= ==============================================
Proof             Result
================= ==============================================
``replay``        pass, unbounded (PDR)
``replay_data``   pass, unbounded (PDR)
``replay_order``  pass, unbounded (PDR)
``replay_resend`` pass, unbounded (PDR)
``replay_bounds`` pass, bounded to depth 16 (BMC)
``replay_resume`` pass, unbounded (PDR)
================= ==============================================

Seven single-line faults were also applied to copies of the unit and run on
seed 1. Six were caught. The survivor lets the timer count while
``link.active`` is low, which cannot change behaviour because ``link.resume``
or ``link.init`` clears the timer before the link is active again.
