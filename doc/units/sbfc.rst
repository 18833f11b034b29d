===========================================
Build B Sideband (mc_sbfc_tx, mc_sbfc_rx)
===========================================

1. Design
=========

The sideband carries the return information of build B from ``mc_top_rx``
back to ``mc_top_tx``. ``mc_sbfc_tx`` sits in ``mc_top_rx``. It samples the
receiver's expected sequence, NAK requests and credit updates in the core
clock, builds one 64-bit frame every eight cycles of the 125 MHz sideband
clock and drives it on four DDR data wires with a forwarded clock and a sync
wire. ``mc_sbfc_rx`` sits in ``mc_top_tx``. It assembles the frames in the
forwarded clock, checks their CRC-8 and hands every good frame to the core
clock. The frame, the wires and the bit order are those of the Interface
Specification, section 4.3.

Each side has two clock domains, and every crossing between them sits behind
an ``mc_`` wrapper. The acknowledge crosses Gray coded, the NAK and the
training body cross through a toggle handshake, and the credit updates and
received frames cross through Gray-pointer asynchronous FIFOs.

2. Ports
========

2.1 mc_sbfc_tx
--------------

The framer has the ports below. ``CFG`` is the configuration parameter.

============= ===== =================== ====================================================
Port          Dir   Type                Description
============= ===== =================== ====================================================
clk           in    1                   Core clock
rst_n         in    1                   Core reset, synchronized to ``clk``
link          in    mc_link_ctl_t       ``link.init`` starts a new credit epoch, credits are
                                        taken only while ``link.active``
exp_seq       in    mc_seq_t            Receiver's next expected sequence
nak_req       in    1                   A NAK is owed
nak_sent      out   1                   The NAK was taken, one cycle
hdr_cred      in    mc_cred_upd_t [1:0] Two credit updates, always offered
hdr_cred_take out   1                   Both updates taken, one cycle
train_en      in    1                   Send training frames
train_body    in    mc_sb_body_t        Body of the training frames
sb_clk        in    1                   Sideband source clock, 125 MHz
sb_rst_n      in    1                   Sideband reset, asserted asynchronously
sb_tx_clk     out   1                   Forwarded clock
sb_tx_sync    out   1                   High in the first cycle of each frame
sb_tx_data    out   4                   DDR data
============= ===== =================== ====================================================

2.2 mc_sbfc_rx
--------------

The deframer has the ports below.

============= ===== =================== ====================================================
Port          Dir   Type                Description
============= ===== =================== ====================================================
clk           in    1                   Core clock
rst_n         in    1                   Core reset, synchronized to ``clk``
sb_rx_clk     in    1                   Forwarded clock after the board delay
sb_rx_rst_n   in    1                   Sideband receive reset, asserted asynchronously
sb_rx_sync    in    1                   Sync wire
sb_rx_data    in    4                   DDR data
ret           out   mc_ret_t            ``ret.valid`` for one cycle per good normal frame
train_valid   out   1                   One cycle per good training frame
train_body    out   mc_sb_body_t        Body of the last good training frame
crc_err_evt   out   1                   One cycle per dropped frame
============= ===== =================== ====================================================

In ``ret``, ``nak`` and ``cred_valid`` are zero outside ``ret.valid``.
``ret.ack`` and ``ret.cred`` hold the values of the last good normal frame.
``cred_valid`` is 0, 1 or 3 for frame types 0x1, 0x2 and 0x3.

3. Framer
=========

3.1 Frame Cadence
-----------------

A beat counter runs through the eight sideband cycles of a frame. In beat 6
the framer chooses the frame type and registers the body, in beat 7 it adds
the CRC-8 and loads the frame into the output shift register, and beats 0 to
7 of the next frame send one byte each. Bits 3:0 of the byte go out on the
rising edge and bits 7:4 on the falling edge. ``sb_tx_sync`` is high in beat
0. The output DDR register adds one cycle, so the first beat of a frame leaves
two sideband cycles after its values were sampled.

3.2 Frame Type
--------------

The framer sends a normal frame when the four conditions below hold in beat
6, and a training frame otherwise.

- The training body has crossed into the sideband domain since the crossing
  left reset.
- The acknowledge synchronizer has run for four sideband cycles since the
  crossing left reset and since ``train_en`` was last seen high.
- The credit FIFO has delivered at least one entry since it left reset, or
  holds one now.
- ``train_en`` is low in the sideband domain.

A normal frame carries the synchronized acknowledge, the NAK flag and, when
the credit FIFO holds an entry, both updates of that entry (type 0x3).
Without an entry it is an acknowledge-only frame (type 0x1). Type 0x2 is
never sent by this framer, but the deframer accepts it. A training frame
carries the last ``train_body`` that crossed into the sideband domain.

After a reset of either domain the training body register holds zero, which
an active ``mc_top_tx`` would take as a reason to retrain. No frame leaves
until the body has crossed again. A frame slot whose beat 6 comes before the
crossing stays empty, with sync and data low for its eight cycles, and the
deframer drops the frame before it for the missing sync. The core side hands
``train_body`` to the handshake once after every reset, even when it equals
the reset value, and again whenever it changes. A training frame therefore
always carries a body that the core offered after the last reset. The first
frame after the later release of the two resets starts at the pins within 6
core cycles plus 18 sideband cycles (about 162 ns).

3.3 Acknowledge
---------------

``exp_seq`` is registered Gray coded in the core clock and passes a two-stage
synchronizer per bit. The value only moves by one per core cycle while normal
frames are sent, so a sample is always a value ``exp_seq`` held. The jump at
initialization happens while ``train_en`` is high. The Gray register is reset
by the core reset alone, so after a reset of the sideband domain the
synchronizer reloads the current value rather than zero.

3.4 NAK
-------

``nak_sent`` is asserted in the first cycle in which ``nak_req`` is high and
the handshake is idle. The request toggle crosses to the sideband domain,
where the NAK waits for the next normal frame. The frame that carries it
returns the toggle, and the next NAK can be taken two synchronizer delays
later. Each taken NAK therefore leaves in exactly one frame, unless a reset
of either domain intervenes, in which case it is lost and the NAK timer of
``mc_rxchk`` in ``mc_top_rx`` covers it.

3.5 Credit Updates
------------------

One FIFO entry holds both updates, and the FIFO has two entries.
``hdr_cred_take`` is asserted while ``link.active`` is high, ``link.init`` is
low and the FIFO is empty as seen from the core side. The FIFO therefore
holds one entry at most, and its second entry is there only because the depth
of ``mc_async_fifo`` is a power of two. A pair taken never waits behind
another. The core side sees the FIFO empty about one sideband cycle after the
framer takes an entry, so the next pair still arrives in time for the next
frame.

Each ``link.init`` pulse starts a new epoch, and every entry carries the
epoch bit of the cycle in which it was taken. The bit also crosses on its own
synchronizer, and the framer drops any entry of another epoch as soon as it
reaches the head of the FIFO, without sending it. No limit of the old epoch
therefore reaches the new one. This relies on ``link.init`` arriving while
``train_en`` is high, as the acknowledge jump does, because a normal frame
follows at least six sideband cycles after ``train_en`` falls, which is more
than the epoch bit needs.

4. Deframer
===========

4.1 Assembly
------------

``mc_ddr_in`` captures the data on both edges of ``sb_rx_clk`` and presents
each rising sample with the falling sample that follows it as one byte. A
sync starts a frame and the following seven cycles complete it. A frame is
kept only if the next cycle carries a sync again. This rejects the head of a
frame cut short by a framer reset and padded with idle beats, whose CRC can
pass by chance. The chance is about 1 in 256 per cut frame, and 1 in 16 when
only the last edge is lost. A type 0x3 frame cut after its third edge passes
whenever its NAK flag is clear and its acknowledge is 72 modulo 128, which
``top_b.sb_reset_no_retrain`` reaches with seeds 1 and 2. A sync that arrives
inside a frame restarts the assembly.

4.2 Check and Delivery
----------------------

The frame is dropped when its CRC-8 is wrong, its type is not 0x1, 0x2, 0x3
or 0x8, it was cut short by a sync, or no sync follows it. Every frame, good
or dropped, is written to a four-entry asynchronous FIFO with a flag for the
outcome, and the core side reads one entry per cycle. A dropped frame raises
``crc_err_evt``. A good normal frame raises ``ret.valid`` and a good training
frame raises ``train_valid``. A frame arrives every 64 ns, so the FIFO never
fills while both sides are out of reset.

5. Clock Crossings
==================

The crossings are listed in the table below.

=================== =================== ======================== ===========================
Signal              Direction           Method                   Reset of both ends
=================== =================== ======================== ===========================
exp_seq             core to sideband    Gray register, 2 stages  Core reset for the register,
                                                                 either reset for the stages
NAK                 core to sideband    Toggle handshake         Either reset
train_body          core to sideband    Held word, handshake     Either reset
train_en            core to sideband    2 stages                 Either reset
Credit updates      core to sideband    FIFO, 2 entries of 41    Either reset
Epoch               core to sideband    2 stages                 Either reset
Frames              sideband to core    FIFO, 4 entries of 57    Either reset
=================== =================== ======================== ===========================

"Either reset" means that a reset of either domain clears both ends, and each
end leaves reset in its own clock. The core reset clears the core end at once.
A sideband reset reaches the core end through a two-stage synchronizer of
``clk`` (``u_core_cross_rst``), so the core end is cleared at a clock edge and
no core register loads from a signal that changed inside a cycle. The order of
the two ends is given in the table below.

============ ====================================== ==========================================
Module       Sideband end cleared                   Sideband end released
============ ====================================== ==========================================
mc_sbfc_tx   At once, by either reset               Two ``sb_clk`` cycles after the sideband
                                                    reset and the core end are both released
mc_sbfc_rx   When the core end is cleared           Two ``sb_rx_clk`` cycles after the core
                                                    end is released
============ ====================================== ==========================================

In ``mc_sbfc_tx`` the core end reads the sideband end only through
synchronizers, so the sideband end can be cleared first. In ``mc_sbfc_rx`` the
core end reads the frame words directly, qualified by the synchronized write
pointer. The write pointer is therefore kept until the read side has been
cleared, because a pointer reset sampled part way could release stale entries.
The push flags of the frame FIFO belong to the sideband end, so a sideband
reset stops new frames without cutting a push in two.

6. Resets
=========

The effect of each reset alone is given in the table below. While a core
reset is asserted, ``nak_sent``, ``hdr_cred_take`` and the deframer outputs
are low.

================== ============================================================================
Reset              Effect
================== ============================================================================
mc_sbfc_tx rst_n   Crossings and credit FIFO cleared. The framer keeps running with empty
                   frame slots until the training body has crossed again, then sends
                   training frames until a normal frame is allowed (section 3.2).
mc_sbfc_tx         Framer cleared. Outputs are low, the forwarded clock keeps running, and
sb_rst_n           the first frame starts eight cycles after the reset leaves, so the frame
                   cut by the reset is dropped by the deframer. Crossings and credit FIFO
                   cleared, the core end at a clock edge, so the first frame also waits for
                   the training body.
mc_sbfc_rx rst_n   Frame FIFO, on both sides, and outputs cleared. Frames arriving meanwhile
                   are lost.
mc_sbfc_rx         Assembly cleared at once and frame FIFO cleared from the core end. Frames
sb_rx_rst_n        already in the FIFO can still be delivered. The deframer waits for the
                   next sync.
================== ============================================================================

The core end is cleared at the second rising edge of ``clk`` after a sideband
reset is asserted, or at the third when the first synchronizer stage resolves
late. Until then it works normally. The core side after a sideband reset alone
is given in the table below.

================ ============ ===============================================================
Signal           Module       After a sideband reset alone
================ ============ ===============================================================
nak_sent         mc_sbfc_tx   Can be asserted at the first three ``clk`` edges after the reset
                              is asserted and never later, until the core end leaves reset.
                              A NAK taken at those edges is lost
hdr_cred_take    mc_sbfc_tx   As ``nak_sent``. A credit pair taken at those edges is lost
ack_gray         mc_sbfc_tx   Keeps following ``exp_seq``
ret.valid,       mc_sbfc_rx   Raised only for frames popped at the first three ``clk`` edges,
train_valid,                  then low
crc_err_evt
ret.ack,         mc_sbfc_rx   Hold the values of the last frame delivered
ret.cred,
train_body
================ ============ ===============================================================

7. Lags
=======

The lags below run from the core input of ``mc_sbfc_tx`` (a new ``exp_seq``
value, the ``nak_sent`` cycle or the ``hdr_cred_take`` cycle) to the core
output of ``mc_sbfc_rx`` that reports it. They are given in cycles of the
333 MHz core clock with a 125 MHz sideband clock, without the wire delay,
which adds to every figure. The worst case allows one extra synchronizer cycle
at every crossing. The typical figure is the mean measured by the unit
testbench. Each dropped frame adds one frame time (21.3 cycles) to the
acknowledge, and the first normal frame after a reset or training adds the
readiness wait of section 3.2. A NAK or credit pair in a dropped frame is not
sent again by the sideband.

============ ============================================= ========== =========== ===========
Lag          Worst-case budget                             Worst      Measured    Measured
                                                           (cycles)   worst       mean
============ ============================================= ========== =========== ===========
Acknowledge  Tc + 24 Ts + Ts/4 + 4 Tc                      70         67          56
NAK          Tc + 24 Ts + Ts/4 + 4 Tc                      70         65          55
Credit       Tc + 24 Ts + Ts/4 + 4 Tc                      70         58          58
============ ============================================= ========== =========== ===========

In the budget, Tc is the core period (3.0 ns) and Ts the sideband period
(8.0 ns). The 24 Ts are 11 Ts of synchronizer and wait for beat 6, plus 13 Ts
from beat 6 until the sync after the frame is seen at the far side. A credit
pair takes the same path through the FIFO pointers. In
normal operation it is taken just after the previous frame was built, so its
lag hardly varies. The measured figures come from ``make unit U=sbfc``, seed
3 (sideband at 124.9 MHz, 0.7 ns of wire), less the wire delay. The other
seeds give the same figures within one cycle.

8. Wrappers
===========

The wrappers below hold the cells that the PDK or a synthesis flow treats
specially. Each has a behavioural model for simulation.

================== =====================================================================
Wrapper            Contents
================== =====================================================================
mc_ddr_out         Output DDR register. Both halves registered on the rising edge, the
                   falling half retimed on the falling edge, output selected by the clock
mc_ddr_in          Input DDR register. Rising and falling samples presented as a pair
                   after the next rising edge
mc_sync_bus        One ``mc_sync_bit`` chain per bit, for Gray-coded or held buses
mc_sync_handshake  Toggle handshake with a held word
mc_async_fifo      Gray-pointer FIFO, power-of-two depth, storage in mc_rf_dual_clock
mc_rf_dual_clock   Flip-flop register file written in one clock, read without a clock
mc_crc8            CRC-8 of the frame bits 55:0
================== =====================================================================

With ``MC_SYNC_JITTER`` defined, ``mc_sync_bus`` models an unresolved first
stage. A bit that changed less than 400 ps before the sampling edge is taken
as its old or new value at random, so a bus whose bits move together can tear
in simulation. The unit testbench defines it and fails if the acknowledge
synchronizer never took a changing bit as its old value. About 680 sampling
edges per seed do.

9. Timing Constraints
=====================

The block needs the constraints below in addition to the core clock of the
project constraints, which hold only the core clock today.

- ``sb_clk`` as an 8.0 ns clock, and ``sb_rx_clk`` as an 8.0 ns clock on its
  own port, both asynchronous to ``clk``.
- ``sb_tx_clk`` as a generated clock of ``sb_clk`` through ``mc_ddr_out``,
  with the data and sync outputs constrained against both of its edges.
- The data and sync inputs constrained against both edges of ``sb_rx_clk``
  with the quarter-period board delay.
- A maximum delay of one core period, without hold checks, from the Gray
  registers and the handshake words to the first synchronizer stage, so
  that the bits of a bus arrive together.
- False paths on the combined reset inputs of the reset synchronizers and
  on the sideband reset into the first stage of ``u_core_cross_rst``.

10. Verification
================

The unit testbench (``dv/unit/sbfc``) joins ``mc_sbfc_tx`` and
``mc_sbfc_rx`` through a wire model and checks every frame against a
reference CRC-8 built from its own table. The two core clocks and the
sideband clock run unrelated, at 333 MHz and at 124.9, 125.0 or 125.1 MHz,
with random phases. The wire delays all signals by 0 to 6 ns and the clock by
a further 2 ns, and flips data bits in chosen frames. An error pattern that
is itself a codeword is never injected, because no CRC can detect it.

Each seed runs the phases below in order.

- Power-up with the framer's reset synchronizers and frame register at ones
  while both resets are held low. Each synchronized reset must read low at
  its first clock edge, so no assertion of the framer sees the random
  power-up state.
- Bring-up with training frames, then initialization with a jump of
  ``exp_seq``.
- Random errors in 3% of frames.
- Three bursts of 16 to 40 corrupted frames.
- 200 frames from a frame generator in the testbench that replaces the framer
  on the wires. It sends all three normal types, training frames, frames of
  every unknown type with a good CRC (the all-zero frame among them), frames
  with a bad CRC, frames cut short by a sync and frames followed by idle
  beats. Eight more are heads of frames cut after 1 to 15 edges and padded
  with zeros, drawn until their CRC-8 matches, each followed by idle beats as
  after a framer reset. Each dropped frame is counted against the generator's
  own list.
- Each of the four resets alone in mid-traffic, in random order, with
  ``nak_req`` high during the reset so that a NAK is offered in the first
  cycle after it, and a retrain between the second and third reset.
- Four resets of both framer domains in which the core reset is held 1 to 3
  us past the sideband reset, so that the framer runs while the training
  body cannot cross, each followed by a sideband reset of the framer released
  50 to 400 ps ahead of a sideband edge.
- Eighteen sideband resets in random order that fall inside a core cycle at
  whose end a transfer is taken. Six are resets of the deframer while a good
  normal frame is popped, six are resets of the framer while a NAK is taken
  and six while a credit pair is taken. Just before the next ``clk`` edge the
  popped FIFO entry (valid flag, outcome, type and body), ``nak_sent`` and
  ``hdr_cred_take`` must still hold the values they had after the edge before.
- ``exp_seq`` moving every cycle with frequent NAKs, then a drain.

The testbench checks that every acknowledge is a value ``exp_seq`` held, never
behind the previous one, and within the lag budget of section 7. Every NAK
taken is on the wire exactly once and arrives exactly once unless its frame
was corrupted or lost to a receive-side reset. Every credit pair taken is on
the wire once and in order, and arrives unless its frame was corrupted. No
pair taken before a ``link.init`` or a transmit-side reset is sent after it. In
phases without resets the dropped frames equal the corrupted ones. Every
training frame on the wire carries a body offered since the last reset of the
transmit side, checked both at the wire and at the deframer output. No frame
starts later than 12 sideband cycles after the framer core reset falls while
that reset is held, and the first frame after each transmit-side reset starts
within the bound of section 3.2. At least 40 frame slots per seed must have
been held empty, and the frame after every transmit-side reset checked. No
transfer is accepted during a core reset or later than the third ``clk`` edge
of a sideband reset, and a NAK taken at those edges is not expected on the
wire. The held acknowledge never changes without a good frame. The
concurrent assertions of both modules and of their wrappers run in every
test.

The results below were measured by ``make JOBS=2 unit U=sbfc``.

==== =============== ========== ========== ============ ============ ============ ========
Seed Sideband clock  Wire       Frames     Corrupted    Generated    Slots held   Result
                                                        and dropped  empty
==== =============== ========== ========== ============ ============ ============ ========
1    125.1 MHz       4.3 ns     3,713      154          89           157          Pass
2    125.0 MHz       4.8 ns     3,677      130          96           121          Pass
3    124.9 MHz       0.7 ns     3,681      154          84           146          Pass
4    124.9 MHz       1.5 ns     3,707      122          96           137          Pass
5    125.1 MHz       3.0 ns     3,745      127          73           132          Pass
==== =============== ========== ========== ============ ============ ============ ========

Frames counts the frames sent by the framer, and Slots held empty the frame
slots during the held core resets. Seed 5 starts the sideband
clock 2,777 ps after the clocks are enabled, with a half period of
3,996 ps, as the build B acknowledge crossing test does with seed 3.

Seeds 6 to 124 were also run once by hand and passed before the cut heads
were added to the generator, and seeds 6 to 40 were run again after. The
revision of ``mc_sbfc_tx`` before the training body rule fails the test on
all five seeds, with training frames of a zero body on the wire. So does the
rule removed alone (``fill_q`` set in every slot), by assertion
``a_empty_slot`` and, with that assertion removed, by the checks of the
testbench.
Verilator ``-Wall`` lint, slang and the Yosys structural checks of ``make
elab`` were run on both modules alone. The blocks are not yet part of a shipped top, so ``make lint``
and ``make elab`` do not cover them.

Both modules were synthesized alone with ``make synth SYN_TOP=<module>
SYN_UNIT=sbfc SYN_CORES=1``, which times the core clock only. The sideband
clock was then added by hand as an 8.0 ns clock asynchronous to ``clk``, on
the same netlist and at the slow corner. The results are listed below.

=========== ====== ====== ================== ====================== ====================
Module      Cells  Flops  Core internal      Sideband worst slack   Core port paths
                          worst slack
=========== ====== ====== ================== ====================== ====================
mc_sbfc_tx  1,550  396    2,361 ps           3,865 ps (half cycle)  See below
mc_sbfc_rx  2,209  511    2,398 ps           3,871 ps (half cycle)  1,629 ps
=========== ====== ====== ================== ====================== ====================

The core-only constraints treat ``sb_clk`` of ``mc_sbfc_tx`` as a data input
of ``clk``, so the paths from it through ``mc_ddr_out`` to the sideband
outputs show up to 106 ps of negative slack. These paths belong to the
sideband clock and need the constraints of section 9. The combinational
paths from ``nak_req`` to ``nak_sent`` and from ``link`` to ``hdr_cred_take``
meet their port budgets with 496 ps and 391 ps to spare.

11. Limitations
===============

- The acknowledge and credit conditions of section 3.2 cannot be seen
  failing in the unit testbench, because the eight idle cycles after a
  framer reset already exceed the synchronizer load time, and the core reset
  returns ``exp_seq`` to zero with the Gray register.
- A NAK taken just before a reset of either domain, or at the first three
  ``clk`` edges of a sideband reset, is lost. The NAK timer covers it.
- While normal frames are held back, training frames are sent even with
  ``train_en`` low. The training logic of ``mc_top_tx`` must ignore a ready
  exchange frame while it is active.
- During a core reset of ``mc_top_rx`` the sideband carries no frame, and the
  last frame before it is dropped for the missing sync.
- The last good frame before a reset of ``sb_rst_n`` is dropped, because no
  sync follows it.
- The project constraints do not yet hold the sideband clocks or the
  crossing constraints of section 9.
- ASAP7 has no DDR register cell, so ``mc_ddr_out`` synthesizes to
  flip-flops on both edges and a multiplexer selected by the clock, and
  ``mc_ddr_in`` to flip-flops on both edges. Both rely on the clock
  constraints of section 9 for their timing.
