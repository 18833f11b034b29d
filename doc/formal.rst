=========================
Maratea-C2C Formal Proofs
=========================

1. Design of the Proofs
=======================

Two units carry SymbiYosys proofs at the reduced configuration ``CFG_FORMAL``:
the transmit credit counters (``mc_txcred``) and the replay unit
(``mc_replay``). Each proof has a harness module in ``dv/formal`` that
instantiates the unit, keeps a reference model of the protocol state written
from the protocol rules, constrains the inputs with assumptions and checks the
unit against the model. The sizes that apply are listed below.

================== ===================================================
Parameter          Value
================== ===================================================
Channels           4
Credit counters    4 bits (acceptance window 1 to 7, half range 8)
Replay entries     8
Replay window      7 flits
Sequence numbers   4 bits
Replay payload     4 bits (``payload_t`` and ``txflit_t`` narrowed)
================== ===================================================

Each harness has two forms of the same properties, selected by the
``FORMAL`` define. The solver form uses immediate assertions on the current
state, with registered copies of the previous cycle where a property spans
two cycles, because Yosys reads only that form. The simulation form uses
concurrent assertions with ``|->``, ``|=>`` and ``$past`` and is run in
Verilator.

A second module per unit (``fv_txcred_core``, ``fv_replay_core``) wraps the
unit and brings its pointers and counters out as ports. It is read by
``read_slang --ignore-assertions`` in a first pass, because the concurrent
assertions at the end of the units use operators that Yosys rejects. The
harness is read in a second pass and instantiates the wrapper as a module
already present in the design. The assertions of the units themselves are
therefore not part of the proofs, but they are active in the Verilator runs.

Every proof starts in reset. The reset may be asserted again at any later
cycle.

2. Results
==========

The runs are listed in the table below. Every run reads the design in the
same way and differs only in the parameters of its harness. Run times are
wall-clock times of one run of all eight proofs side by side on an 8-core
machine, with further solver jobs running beside them.

================= ====== ========================= ========================= ========
Proof             Unit   Engine                    Result                    Run time
================= ====== ========================= ========================= ========
``txcred``        txcred smtbmc yices, k-induction pass, unbounded (depth 8) 56 s
``txcred_free``   txcred smtbmc yices, k-induction pass, unbounded (depth 6) 19 s
``txcred_floor``  txcred smtbmc yices, k-induction pass, unbounded (depth 8) 49 s
``replay``        replay abc pdr                   pass, unbounded           27 s
``replay_data``   replay abc pdr                   pass, unbounded           196 s
``replay_order``  replay abc pdr                   pass, unbounded           224 s
``replay_bounds`` replay smtbmc yices, BMC         pass, bounded to depth 16 79 s
``replay_resend`` replay abc pdr                   pass, unbounded           88 s
``replay_resume`` replay abc pdr                   pass, unbounded           12 s
================= ====== ========================= ========================= ========

The run time of ``replay_resume`` comes from a later run of the six replay
proofs side by side on the same machine under a heavier load, in which the
other five took 73 s to 471 s. All six passed in that run.

Every proof passes. Two of them, ``txcred_floor`` and ``replay_resend``,
failed on the first version of the RTL. Sections 3.4 and 4.4 give those
counterexamples and the changes that closed them. No property was changed.

3. Transmit Credit Proofs
=========================

3.1 Reference model
-------------------

The model keeps, per channel, the accepted limit L, the consumed count S and
the limit of the previous cycle. An update is applied in the order of the two
header slots. An update for a channel below ``CFG.channels`` is accepted when
(v - L) mod 16 lies in 1 to 7, where L already includes an update accepted
from the first slot, and L then takes v. Consumption adds 1 for
``take_one``, 2 for ``take_two`` and ``rel_m1`` + 1 for a granted release on
``rel_chan``. ``link.init`` sets the model to zero.

Because an accepted step reaches A one cycle after L, the credit the picker
sees is the previous cycle's L minus S.

3.2 Assumptions
---------------

The assumptions are listed below. The three proofs differ only in which of
the last two apply.

================ ==============================================================
Assumption       Rule
================ ==============================================================
Picker           ``take_one`` and ``take_two`` never both set for a channel,
                 ``take_one`` only with ``ge1``, ``take_two`` only with
                 ``ge2``, ``rel_issue`` only with ``rel_valid`` and no take in
                 the same cycle, and at most one channel takes in a cycle
Honest peer      Every update for a channel below ``CFG.channels`` names a
                 limit at most 7 ahead of S, or at most 7 behind the limit
                 accepted so far (a late or repeated header)
Stable settings  ``ctrl`` does not change after the start of the run
================ ==============================================================

The honest peer rule contains every sequence a correct receiver can send: its
own limit never runs more than 7 ahead of the transmitter's S, and every
header carries a limit it held at most 7 credits earlier. Link state,
``busy`` and the rest of ``ret`` are free.

3.3 Properties
--------------

The properties are listed below with the proofs that check them.

============== ======================================================== ================
Property       Rule                                                     Proofs
============== ======================================================== ================
Credit         A + pending increase = (L - S) mod 16, and the unit's S  all
               equals the model's S (credit consumed equals records
               granted plus released)
Limit          The unit's L equals the model's L, so an update changes  all
               L only inside the window and L then takes its value
Ignored update A channel with no accepted update keeps L and gets no    all
               pending increase in the next cycle
Forward        L moves by at most 7 per update naming the channel       all
Eligibility    ``ge1`` and ``ge2`` equal (previous L - S) >= 1 and >= 2 all
Half range     L - S is at most 8, and the credit the picker sees never ``txcred``
               exceeds L - S
Release offer  ``rel_chan`` is below ``CFG.channels``, ``rel_onehot``   all
               is its one-hot code, the link is active and the channel
               is not busy
Release amount ``rel_m1`` + 1 never exceeds the credit the picker sees  ``txcred``,
                                                                        ``txcred_floor``
Release floor  ``rel_m1`` + 1 never exceeds that credit less the floor  ``txcred``,
               (``release_floor``, at most 15)                          ``txcred_floor``
============== ======================================================== ================

Together, Eligibility and the Picker assumption mean that a grant never
consumes credit that the channel does not have.

3.4 Outcome
-----------

``txcred`` (honest peer, stable settings) is proved unbounded by k-induction
at depth 8. The Half range check also asserts that the credit the picker sees
never exceeds L - S, which is what makes the induction close.
``txcred_free`` (any update, settings that change in any cycle) is proved
unbounded by k-induction at depth 6. It checks neither Half range nor the
release amounts, because both need an honest peer.

``txcred_floor`` (honest peer, settings that change) failed on Release floor
in the base case on the first version of mc_txcred. The counterexample is
listed below. An offer is now withdrawn when the channel's credit no longer
covers the current floor plus the offered amount, and the proof passes.

==== ==================================================================
Step Event
==== ==================================================================
0    Reset.
1-2  Updates raise the limit of channel 2 while the link is down.
3    The link is up, channel 2 is idle with A = 7 and ``release_floor``
     is 1. The scan latches channel 2 with ``rel_m1`` = 5 (six credits).
4    ``release_floor`` is written to 5. The offer stays valid because
     A = 7 is still above the floor, and it still returns six credits,
     which would leave 1.
==== ==================================================================

A release granted in step 4 leaves the channel below the new floor. No credit
is overdrawn, and the proof with stable settings holds. The offer would have to
be withdrawn, or its amount cut, when A less the current floor falls below it.

4. Replay Proofs
================

4.1 Reference model
-------------------

The model keeps the next sequence N, the oldest unacknowledged sequence A and
the payload of each of the 16 sequence numbers as it was taken from the
packer. N advances on every ``pay_valid`` and ``pay_ready``. An acknowledge v
is valid when ``ret.valid`` and ``link.active`` are set, ``link.init`` and
``link.resume`` are not, and (v - A) mod 16 <= (N - A) mod 16. A valid
acknowledge sets A to v. A resume sets A to ``link.peer_exp`` when that lies
in the same range. ``link.init`` sets N and A to zero.

A flit is sent in a cycle with ``txf_valid``, ``txf_ready`` and the data bit.
The order model keeps the sequence that follows the last flit sent and the
target of the latest NAK or resume, which stays a legal restart until a flit
loaded after the request has resent it. The values that a restart may use are
sampled when the flit enters the output register, because an acknowledge can
pass a flit whose read is already under way.

4.2 Assumptions
---------------

The assumptions are listed below. The peer is otherwise free, so
acknowledges and NAKs may carry any value and arrive in any cycle.

================= =============================================================
Assumption        Rule
================= =============================================================
Framer            ``txf_ready`` only while ``link.active`` is set and
                  ``link.init`` is not
Link training     ``link.init`` and ``link.resume`` never together, each
                  pulse falls in a cycle with ``link.active`` low and is
                  followed by ``link.active`` high, and ``link.active`` rises
                  only after such a pulse
Settings          ``ctrl`` does not change, ``ctrl.replay_timer`` is at least
                  16 cycles
================= =============================================================

4.3 Properties
--------------

The properties are listed below with the proof that checks them. Stored
payload and Replay pointer are auxiliary invariants that the other checks rely
on, and they are proved like the rest.

=================== =========================================================== =================
Property            Rule                                                        Proof
=================== =========================================================== =================
Pointers            The unit's N and A equal the model's                        ``replay``
Window              (N - A) mod 16 is at most 7                                 ``replay``
Replay pointer      The next sequence to read lies in [A, N]                    ``replay``
Invalid acknowledge A cycle with no valid acknowledge, resume or                ``replay``
                    initialization leaves A unchanged
Release             A moves forward by at most the outstanding count, so each   ``replay``
                    sequence is released exactly once, and only by a valid
                    acknowledge or resume
New flit            A payload taken in cycle t is presented in cycle t + 1 as   ``replay``
                    a data flit with sequence N and the same payload
Stored payload      Every outstanding sequence has its payload in the replay    ``replay_data``
                    RAM, and a read in flight returns the payload of its
                    sequence
Payload             Every data flit carries a 4-bit sequence that was assigned  ``replay_data``
                    since the last initialization, and the payload taken with
                    it
Order               A data flit sent carries the sequence after the last flit   ``replay_order``
                    sent, the oldest unacknowledged sequence, a pending NAK or
                    resume target, or a sequence released at most 7 flits
                    earlier
Go-back bound       After a NAK or resume to a sequence other than N, the flit  ``replay_bounds``
                    with that sequence is sent within 2 cycles in which
                    ``txf_ready`` is high, unless it is acknowledged first
New data bound      A payload offered while fewer than 7 flits are outstanding  ``replay_bounds``
                    is taken within 24 cycles in which ``txf_ready`` is high
                    and no NAK or resume arrives
No resend           A data flit that enters the output register lies in [A, N)  ``replay_resend``
                    after the acknowledges of that cycle
Resume first flit   The first flit taken after a resume, data or idle, carries  ``replay_resume``
                    the resume go-back point, whatever arrives on ``ret``
                    before it is taken
=================== =========================================================== =================

Order accepts a released flit so that it can be proved apart from No resend,
which covers that case on its own.

4.4 Outcome
-----------

``replay``, ``replay_data`` and ``replay_order`` are proved unbounded by PDR.
``replay_bounds`` is a bounded proof. BMC to depth 16 (the reset cycle and 15
cycles after it) finds no violation of the go-back bound. A wait of 24 cycles
cannot build up within 16 cycles, so the new data bound is not covered by that
run. A separate PDR run proved the go-back bound unbounded in 26 minutes,
with the new data bound set to 31, the saturation value of its counter, so
that it always holds. That run is too long for the regression and is not part
of ``make formal``. A PDR run on the new data bound did not finish within the
time available and is not counted. An earlier PDR run with a bound of 12 found a wait above 12
cycles: a go-back held up by ``txf_ready`` low, followed at once by a timer
replay. The worst case therefore lies above 12 cycles, and the value 24 is a
target that has not been proved.

A BMC run of ``replay_bounds`` to depth 36 was started to cover a wait of 24
cycles. It reached step 20 after 20 minutes on the shared machine and was
stopped, so BMC at the depth the bound needs is out of reach at this size.

The bound cannot hold as written, for a reason that follows from the RTL.
The replay timer counts every active cycle, while the wait counts only cycles
with ``txf_ready`` high. When the lanes give a replay fewer ready cycles in
one timer period than it needs to finish (its length plus two), and no
acknowledge arrives, each timer expiry restarts the replay from A before it
ends. New data then waits as long as this goes on. In the system it ends when
the replay count passes ``ctrl.replay_limit`` and ``mc_train`` retrains, so
the wait is bounded by about (limit + 1) timer periods, not by 24 ready
cycles. A provable form would count the replay timer in ready cycles or
assume a minimum share of ready cycles. Neither has been done, and this
reasoning has not been checked by a run.

``replay_resume`` is proved unbounded by PDR. On the revision before it was
added, BMC found a violation at step 4: the flit held in the output register
when the link went down was taken first after the resume, ahead of the
go-back point. The output register is now reloaded while ``link.active`` is
low, and the proof passes.

``replay_resend`` failed at step 5 on the first version of mc_replay. The
trace of the recorded run is listed below. Read data that arrives in the cycle
an acknowledge releases it is now dropped, and the proof passes.

==== ==================================================================
Step Event
==== ==================================================================
0    Reset.
1    ``link.resume`` with the link down.
2    The link is up. A payload is taken as flit 0, and N becomes 1.
3    The link is down and ``link.resume`` arrives with
     ``link.peer_exp`` = 0, so a go-back to 0 starts and the replay read
     of sequence 0 is issued. Flit 0 waits in the output register.
4    The link is up and flit 0 is sent. A valid acknowledge of 1
     arrives, so A becomes 1 and flit 0 is released. The read of 0 is
     still in flight. No redirect happens because the read pointer (1)
     is not behind the new A, so the read data is taken into the output
     register.
5    Flit 0 is presented again although it was released in step 4.
==== ==================================================================

An earlier run found the same sequence with a NAK of 0 in place of the
resume.

The protocol chapter states that released flits are never resent. The
receiver discards such a flit as a duplicate, so no data is lost or
corrupted, but the rule is broken. The read in flight would have to be
dropped when the acknowledge of its cycle passes its sequence. The
Verilator run in section 5 hits the same case two to six times in 60,000
cycles.

5. Simulation of the Properties
===============================

The simulation forms were run in Verilator. ``tb_txcred`` (unit test
``txcred``) drives two ``fv_txcred`` harnesses for 40,000 cycles per seed with
an honest peer model, a picker that follows ``ge1`` and ``ge2``, idle phases
that cause releases, and an initialization every 3,000 cycles. One harness
keeps its settings, the other has its release settings rewritten under
traffic with the floor check turned off. A peer that breaks the rules is not
simulated, because it trips the assertions of ``mc_txcred`` itself. The test
fails when fewer than 1,000 updates are accepted, fewer than 1,000 credits are
taken or fewer than 20 releases are granted in either harness.

``tb_fv_replay`` drives ``fv_replay`` for 60,000 cycles per seed with a
receiver model that drops 5 percent of the flits in some phases, returns
acknowledges up to 6 cycles late, sends NAKs for gaps and, once in 50 returns,
an acknowledge outside the window. It retrains the link every 5,000 cycles
and resumes from the receiver's expected sequence. The receiver compares every
delivered payload with the offered stream in order. The harness runs with
every check enabled and the bounds of section 4.3, so a run stops at the first
No resend failure. The counts in the table come from runs with the Verilator
error limit raised to let them finish.

The results are listed below.

================ ===== ========================================================
Test             Seeds Result
================ ===== ========================================================
``tb_txcred``    1-3   Pass (about 13,300 accepted updates, 33,500 credits
                       taken and 73 to 150 releases per seed)
``tb_fv_replay`` 1-3   Pass (31,500 to 31,983 flits delivered in order and
                       428 to 487 NAKs per seed)
================ ===== ========================================================

6. Not Proved
=============

The items below are outside the proofs.

- The configurations ``CFG_A`` and ``CFG_B``. The rules are written in terms
  of the configuration, but only ``CFG_FORMAL`` was run.
- The scheduler side of the credit contract. ``mc_sched`` is assumed to take
  only what ``ge1`` and ``ge2`` allow and to issue a release only as stated.
- The release timing (ages, epochs and the scan order) and the liveness of a
  release.
- Any ``mc_txcred`` property under a peer that breaks the honest peer rule,
  other than those of ``txcred_free``.
- The replay limit, ``retrain_req`` and the event outputs of ``mc_replay``.
- Replay timer expiry as a separate property. A timer replay is only checked
  through Order, Payload and the bounds.
- The new data bound. The go-back bound is proved unbounded only by the
  separate run of section 4.4.
- Payload values wider than 4 bits. The replay RAM is read through the same
  address path at every width.

7. Running the Proofs
=====================

``make formal BUILD=<folder>`` runs every ``dv/formal/*.sby`` with
``sby -f -d <folder>/formal/<name>``. The paths in the ``[files]`` sections are
relative to the repository root, because the installed SymbiYosys resolves
them against the working directory, and the Makefile runs there. The simulation of
the credit harness runs with ``make unit U=txcred``. ``tb_fv_replay`` has no
unit folder yet and was run with the Verilator flags of the Makefile on the
files ``rtl/mc_pkg.sv``, ``rtl/mc_ram_sp.sv``, ``rtl/mc_replay.sv`` and
``dv/formal/fv_replay_core.sv``, ``fv_replay.sv`` and ``tb_fv_replay.sv``.
