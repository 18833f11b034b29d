==================================
mc_txcred Transmit Credit Counters
==================================

1. Design
=========

``mc_txcred`` keeps the transmit side of the credit protocol for every channel
and tells the scheduler which channels may send one or two records. It is
instantiated inside ``mc_sched``. Each channel holds three counters of
``CFG.cred_bits`` bits:

- L, the last accepted limit from the peer;
- S, the records and release credits consumed;
- A, the available credit, which equals (L - S) mod 2^cred_bits once the
  pending increase has been added.

A gates the pick in every cycle, so each channel keeps A in its own register,
updated in parallel from the one-hot grant inputs, and the eligibility bits
come straight from flops. L and S are read only at one channel at a time, so
each event's new value is computed once and written back to its channel. All
sizes come from ``CFG``, so the unit builds at ``CFG_FORMAL`` (4 channels,
4-bit counters) as well as at ``CFG_A``.

2. Ports
========

The ports are listed below. All are synchronous to ``clk``.

=========== ===== ================ ==================================================
Port        Dir   Type             Description
=========== ===== ================ ==================================================
clk         in    logic            Core clock
rst_n       in    logic            Active-low asynchronous reset
link        in    mc_link_ctl_t    ``active`` and ``init`` used
ctrl        in    mc_ctrl_t        ``release_idle`` and ``release_floor`` used
ret         in    mc_ret_t         Two credit updates per cycle
take_one    in    logic [N-1:0]    One credit of channel c consumed this cycle
take_two    in    logic [N-1:0]    Two credits of channel c consumed this cycle,
                                   at most one channel of both vectors per cycle
busy        in    logic [N-1:0]    Channel c has staged records or a stage event
rel_issue   in    logic            The offered release is granted this cycle
ge1         out   logic [N-1:0]    A of channel c is at least 1
ge2         out   logic [N-1:0]    A of channel c is at least 2
rel_valid   out   logic            A release candidate is offered
rel_chan    out   mc_chan_t        Channel of the candidate
rel_onehot  out   logic [N-1:0]    Same channel, one-hot
rel_m1      out   logic [4:0]      Credits to release, minus one
=========== ===== ================ ==================================================

3. Limit Acceptance
===================

An update with limit v for channel c is accepted only when the step
(v - L) mod 2^cred_bits lies in 1 to 2^(cred_bits-1) - 1, which is 1 to 2,047
at 12 bits. On acceptance L takes v and the step is added to A one cycle
later. Any other update, stale, repeated or more than half the range ahead, is
ignored. The outcomes at 12 bits are listed below.

============== =================== ================
L              Update v            Outcome
============== =================== ================
100            101 to 2,147        accepted
100            100                 ignored (repeat)
100            2,148               ignored
100            0 to 99             ignored (stale)
4,000          50                  accepted, step 146
============== =================== ================

Two updates arrive per cycle. The second is compared with the limit that the
first one leaves, so when both name the same channel the credit is counted
once. For example, with L = 0 the pair (5, 9) gives A a step of 9, and the
pair (14, 12) that follows gives 5 more. An update for a channel at or above
``CFG.channels`` is ignored.

The acceptance rule is safe only while the peer's L never runs more than
2^(cred_bits-1) - 1 ahead of the transmitter's S, and while no header reaches
the transmitter after the peer's L has moved half the range past the value it
carries. Both hold because the receive window of a channel (reservation plus
borrow cap) stays below 2,048 cells and a header lives far shorter than the
time in which L can move 2,048.

4. Consumption and Eligibility
==============================

``take_one`` and ``take_two`` come from the one-hot grant or bypass of the
scheduler. At most one channel consumes in a cycle, and a release is never
granted together with a take. A take reduces A at the same clock edge, so the
eligibility of the next cycle already reflects it. Increases enter a two-entry
pending register (merged into one entry when both updates name one channel)
and are added to A at the next edge. The table below gives the outcome when
events of one cycle meet on a channel.

============================================== ====================================
Events in cycle t on channel c                 A in cycle t+1
============================================== ====================================
grant of n                                     A - n
accepted update of step d                      A (d is added in t+2)
grant of n, pending step d from cycle t-1      A - n + d
two updates, steps d1 then d2                  A, and d1 + d2 is added in t+2
release of r                                   A - r
release of r, pending step d from cycle t-1    A - r + d
============================================== ====================================

``ge1`` and ``ge2`` are decoded from the A registers. A grant never exceeds
the credit that was visible to the pick. ``ge2`` also leaves ``mc_sched`` as
``credit_two`` for the credit rule of the staging buffer (Staging Buffer
chapter, section 5.3).

The consumed count S is not read by the pick. The amount consumed in a cycle
is registered with its channel number and added to that channel's S one
cycle later. S and the limit L feed only the acceptance compare and the
assertions, and nothing at the unit outputs depends on S, so synthesis
removes S.

5. Release of Surplus Credit
============================

A channel that stays idle returns the credit it holds above the floor, which
is ``ctrl.release_floor`` or 2, whichever is larger. Time is counted in epochs
of ``ctrl.release_idle`` cycles. Every channel has a 2-bit age that is cleared
when the channel has staged records, a stage event or a grant, and that rises
by one at the end of every epoch up to 2. A channel with age 2 has therefore
been idle for at least ``release_idle`` and at most twice that many cycles. A
``release_idle`` of zero turns release off.

RELEASE_IDLE is treated as a timer register, because it counts cycles to an
expiry. Each epoch takes its length from ``ctrl.release_idle`` when it starts,
at ``link.init`` or at the end of the epoch before, so a write is used from
the next epoch and never moves the end of the running one. While release is
off, the epoch counter is held at zero and takes every new value of the
register, so a nonzero write starts a full epoch in the next cycle.

Release is on while the running epoch has a nonzero length. The flag is a
register written with the epoch length, so it adds no compare to the
``rel_valid`` path. Ages stop rising while release is off but are not
cleared, so the scan and the offer both test the flag. Once the epoch that
runs at a write of zero has ended, no channel is latched or offered, whatever
its age and credit. A channel that stays idle while release is off keeps its
age, and it can be offered one scan after a nonzero write.

A scan pointer visits one channel per cycle. When it finds a channel with
age 2, no ``busy`` bit and A above the floor, it latches the channel and the
amount min(A - floor, 31) and offers it on ``rel_valid``. The pointer stays on
that channel until its surplus is gone, so a channel holding 500 surplus
credits empties in 17 releases. A granted release reduces A and raises S by
the amount, as if that many records had been sent. Only the scanned and the
offered channel are tested, each through one selector, so no comparator is
repeated per channel.

The floor is taken from ``ctrl.release_floor`` through a register, so a new
floor applies from the cycle after it is written. A value of 0 or 1 is
registered as 2, while the register itself reads back what was written. An
idle channel therefore keeps the credit of a full beat (``ge2``). The staging
buffer makes an empty channel ready on that credit (Staging Buffer chapter,
section 5.3), and ``busy`` rises only at the stage event of its first beat, so
a lower floor could release the credit in between and leave the beat without
it. While the offer waits, A can only grow, but the floor can be raised. The
offer is therefore valid only while release is on, A of the offered channel,
less the current floor, is at least ``rel_m1`` + 1, the channel's age is 2 and
its ``busy`` bit is clear. It is withdrawn when this fails. A take on the
offered channel clears its age, so the offer falls in the next cycle, and a
release is never granted in the cycle of a take. The scan pointer has not
moved on, so the channel is latched again with the smaller amount two cycles
later. A of the offered channel is selected by an AND-OR over ``rel_onehot``,
and the floor plus the amount is summed beside it, so the check adds one
comparator to the ``rel_valid`` path. A granted release writes that A, plus a
pending increase of the same channel, less the amount, computed once.

6. Initialization
=================

``link.init`` sets L, S and A of every channel to zero, drops the pending
increases, the registered consumption and the release offer, and restarts the epoch counter. Updates that
arrive in the cycle of ``link.init`` are ignored.

7. Assertions
=============

The concurrent assertions at the end of the module are listed below.

================================== ============================================
Assertion                          Condition
================================== ============================================
conserved                          A + pending step = (L - S) mod 2^cred_bits,
                                   with S including the registered amount
within half                        A + pending step at most 2^(cred_bits-1)
no overdraw                        no take of channel c beyond ``ge1``/``ge2``
one consumer                       at most one channel set in ``take_one`` and
                                   ``take_two`` together
release issue                      ``rel_issue`` only with ``rel_valid`` and no
                                   take in the same cycle
release amount                     the offered amount never exceeds A
release minimum                    an offer leaves at least 2 credits of A
epoch kept                         the length of a running epoch does not
                                   change
release off                        no ``rel_valid`` while the running epoch has
                                   a length of zero
================================== ============================================

Only the minimum floor of 2 is asserted in the unit. The floor written to
``ctrl.release_floor`` is checked by the ``txcred`` and ``txcred_floor``
proofs.

The within-half assertion holds for an honest peer. A proof with an
unconstrained ``ret`` must assume the peer rule of section 3.

8. Synthesis
============

The unit alone at ``CFG_A`` was synthesized with the OpenROAD flow on ASAP7 at
the slow corner and 3,000 ps, and timed before placement with
``syn/timing.tcl``. The result is listed below. Slack is the worst setup slack
over all endpoints including ports, and internal slack is the worst
register-to-register slack. The make target was ``make synth SYN_TOP=mc_txcred
SYN_UNIT=sched SYN_CORES=1 SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0``,
run under ``timeout 3600``.

========= ====== ===== ======== ======== ===========
Module    Cells  Flops Area um2 Slack ps Internal ps
========= ====== ===== ======== ======== ===========
mc_txcred 94,109 7,004 10,761.7 62.2     1,496.5
========= ====== ===== ======== ======== ===========

The per-channel parts of section 4 (the A registers with their adders and
pending-increase selectors), the L registers and the 256-to-1 reads of L and A
by channel number make up most of the cells. S is removed by synthesis, as
section 4 explains. Yosys handed 96,596 gates to ABC, and the synthesis step
took 22 minutes on a machine at a load average between 20 and 30.

The worst path runs from ``busy[161]`` to ``rel_valid`` through 10 cells,
the busy test of the offered channel, and is combinational between the two
1,200 ps port budgets. In ``mc_sched`` the busy bits come from the staged
counts and the stage event, and ``rel_valid`` gates the release grant, so
this path is timed only as part of the whole scheduler. The registered floor
of section 5 removed the earlier worst path from ``ctrl.release_floor``. The
release-on flag of section 5 was not synthesized. It adds one flop and one
input to the AND that forms ``rel_valid``. The minimum floor of 2 was not
synthesized either. It is one compare ahead of the floor register. The
next paths, from ``ret`` to the L registers through 32 cells, keep 381.8 ps,
and the worst register-to-register path, from the pending increase to the A
registers through 28 cells, keeps 1,496.5 ps. Hold at the fast corner showed
-13.1 ps on an L register that feeds itself, before clock tree synthesis and
hold repair.

9. Verification
===============

The unit is tested inside ``mc_sched`` by ``tb_sched`` (current, stale,
repeated and paired updates, counters wrapping past 4,096, the half-range step
at both edges, releases), which is described in the scheduler chapter. The
unit was also linted at ``CFG_FORMAL``. ``tb_txcred`` (unit test ``txcred``,
seeds 1 to 3) runs the proof harness in simulation with at most one take per
cycle and passes. It also counts, and requires at least 100 of each,
back-to-back takes of one channel, accepted updates and pending increases
that meet a take of their channel, and accepted limits that wrap past 15.
Seed 1 gave 2,389, 1,126, 1,108 and 1,895 of them. Every granted release
of the random run must leave A at or above the floor of section 5, with
``release_floor`` drawn from 0 to 3 per seed (1 on seed 3).

After the random run, ``tb_txcred`` writes ``ctrl.release_idle`` while an
epoch runs, in the harness with rewritten settings. Channel 0 is given 7
credits over a floor of 1 after ``link.init`` and stays idle, so its offer is
expected after an epoch of the length taken at ``link.init`` and one of the
written length, plus one scan of the 4 channels and the latch. The phases are
listed below, with the cycles from ``link.init`` to ``rel_valid``.

=============== =============== ============== ===============
Length taken    Write           Offer expected Seeds 1 to 3
=============== =============== ============== ===============
60              8 at cycle 30   68 to 74       70
8               60 at cycle 4   68 to 74       70
=============== =============== ============== ===============

A unit that compares the epoch count with the live register offers after 42
cycles in the first phase and not within 75 cycles in the second.

The last step turns release off at full size, on another instance of the
unit at ``CFG_A`` whose offers are all granted at once. ``release_idle`` is
400 and ``release_floor`` is 16 at ``link.init``. One channel, chosen by the
seed, stays idle without credit for 1,200 cycles, so its age reaches 2.
``release_idle`` is then written 0, and 800 cycles later, when the running
epoch has ended, the peer raises the limit of the channel by 90. No release
may follow within two epochs and a scan (1,064 cycles). ``release_idle`` is
then written 400 again, and exactly 74 credits (90 less the floor) must be
released within the same time. The results are listed below.

====== ======= =================== ==========================
Seed   Channel Released while off  Released after the rewrite
====== ======= =================== ==========================
1      219     0                   74
2      71      0                   74
3      196     0                   74
====== ======= =================== ==========================

A unit whose scan and offer do not test that release is on releases 74
credits while release is off.

The low floor is tested next on the same instance. ``release_idle`` is 16 and
``release_floor`` 0 at ``link.init``, and one channel, chosen by the seed, is
given 40 credits, more than one record carries, and stays idle. Exactly 38
credits must be released within three epochs and a scan (312 cycles), and
``ge2`` of the channel must stay set. ``release_floor`` is then written 1 and
the peer adds 9 credits, all of which must be released in the same time. The
results are listed below.

====== ======= ======================= =======================
Seed   Channel Released at floor 0     Released at floor 1
====== ======= ======================= =======================
1      116     38 of 40                9 of 9
2      149     38 of 40                9 of 9
3      243     38 of 40                9 of 9
====== ======= ======================= =======================

A unit that applies a floor below 2 releases all 40 credits at floor 0 and
leaves 1 credit at floor 1.

The SymbiYosys proofs at ``CFG_FORMAL`` are described in the formal proof
chapter. Their results for this revision are listed below.

================= ============================================
Proof             Result
================= ============================================
``txcred``        pass, k-induction at depth 8
``txcred_free``   pass, k-induction at depth 6
``txcred_floor``  pass, k-induction at depth 8
================= ============================================
