================
mc_csr Registers
================

1. Design
=========

``mc_csr`` is the APB4 slave of the block. It holds the settings driven on
``ctrl``, reads ``status``, and reaches the per-channel tables of mc_credgen,
mc_sched and mc_txbuf through ``tbl_req``. Two submodules hold the statistics.
``mc_csr_events`` counts the link events, keeps the interrupt status and the
error log and drives ``irq``. ``mc_stats`` counts packets and bytes of every
channel at the AXI4-Stream ports in two-level counters. The register map is
given in the chapter Interface Specification (section 2), and ``sw/mc_regs.h``
holds the same offsets, fields and reset values for software.

The parameter ``HALF`` selects the registers of one build B top. ``HALF_BOTH``
is build A. ``HALF_TX`` and ``HALF_RX`` decode the registers of the other half
as unmapped, tie off the taps and event inputs of that half, and leave the
flops of its counters without a load, so synthesis removes them. The ports are
the same in every build, and a build B top ties the inputs it lacks to zero.

The storage is listed below.

=================================== ================================= ===========
Storage                             Contents                          Size
=================================== ================================= ===========
Settings, selects, log, interrupt   Flops                             about 300
Link counters                       4 of 48 bits, 14 of 32 bits       640 flops
Small channel counters              8 banks of 32 x 67 bits           17,152 flops
Dirty and clear-pending bits        256 + 256                         512 flops
Wide channel counters               ``mc_ram_sp``, 256 x 256 bits     one macro
=================================== ================================= ===========

2. Ports
========

The ports are listed below. All are synchronous to ``clk``.

=================== ===== ================ ==============================================
Port                Dir   Type             Description
=================== ===== ================ ==============================================
clk                 in    logic            Core clock
rst_n               in    logic            Active-low asynchronous reset
psel                in    logic            APB select
penable             in    logic            APB access phase
pwrite              in    logic            APB write
paddr               in    logic [11:0]     Byte address, bits 1:0 ignored
pprot               in    logic [2:0]      Ignored
pwdata              in    logic [31:0]     Write data
pstrb               in    logic [3:0]      Byte strobes of a write
prdata              out   logic [31:0]     Read data
pready              out   logic            Transfer complete
pslverr             out   logic            Error response, with ``pready``
irq                 out   logic            Any enabled bit of INT_STATUS
ctrl                out   mc_ctrl_t        Settings and the retrain request pulse
status              in    mc_status_t      Link state, widths, lanes and lane map
events              in    mc_event_t       One-cycle event pulses
rec_drop_second     in    logic            A second record dropped in the cycle of
                                           ``events.rec_drop``
exp_seq             in    mc_seq_t         Receiver's next expected sequence
tx_beat             in    mc_stat_beat_t   Input port beat: transfer, TDEST, TKEEP,
                                           TLAST
rx_beat             in    mc_stat_beat_t   Output port beat: transfer, TDEST, TKEEP,
                                           TLAST, TUSER bit 1
tbl_req             out   mc_tbl_req_t     Table read and write requests
tbl_rdata_txbuf     in    logic [15:0]     TBL_QUOTA read data
tbl_rdata_sched     in    logic [15:0]     TBL_QUANTUM read data
tbl_rdata_credgen   in    logic [15:0]     TBL_RESV and TBL_CAP read data
=================== ===== ================ ==============================================

In build A, ``events.data_rx`` is the accepted-flit valid of mc_rxchk, and the
two beats are the handshakes of ``s_axis`` and ``m_axis`` at the top.

3. Transfers and Latency
========================

The address is decoded in the setup phase. For every register except the four
channel table registers and ``STAT_LO``, the read value is captured at the end
of the setup cycle and ``pready`` is high in the first access cycle, with no
wait state. A write takes effect at the end of that access cycle, and ``ctrl``
shows it in the next cycle.

A channel table access reads the owner first, so that a write can keep the
bytes its strobes leave out. The cycles of a table access are given below,
counted from the setup cycle S.

======= ========================================================================
Cycle   Action
======= ========================================================================
S       Address decoded, ``tbl_req.rd`` registered with the table and CHAN_SEL
S+1     ``tbl_req.rd`` high, the owner registers its entry (wait state)
S+2     Owner data valid. A read captures it. A write merges it with
        ``pwdata`` per ``pstrb``, masks it to the field width and registers
        ``tbl_req.wr`` (wait state)
S+3     ``pready`` high. A write is applied by the owner at the end of this
        cycle
======= ========================================================================

A table access therefore has two wait states. A CHAN_RESV write is refused,
with ``pslverr`` in S+3 and no ``tbl_req.wr``, when ``status.state`` is
LS_ACTIVE in cycle S+2.

A ``STAT_LO`` read raises a request to ``mc_stats`` in S+1 and holds it until
the answer. The engine takes it in the first read slot R, which is S+1 or S+2.
The answer is valid in R+2, and ``pready`` is high in R+3 with ``STAT_HI``
loaded in the same cycle. The read has three or four wait states.

An event pulse in cycle t is registered at the end of t, counted and set in
INT_STATUS and ERR_LOG at the end of t+1, and seen by a read whose setup cycle
is t+2 or later. ``irq`` is a register that follows INT_STATUS and INT_ENABLE
in the same cycle as they change.

4. Channel Statistics Engine
============================

4.1 Counting
------------

Each tap is registered, the length of the beat is formed in the next stage,
and the beat is added to its channel's small counters in the third cycle.
Each direction has one shared adder. It reads the channel's small counters
through a 256-way multiplexer, adds the beat and writes the result back to
that channel only, so no channel needs its own adder. The small counters are
placed in eight banks of 32 channels (``mc_stats_bank``). A bank holds the
rows and their 32-way read multiplexers for the two adders and the capture,
and ``mc_stats`` picks the bank by the top three bits of the channel. The
banks keep each multiplexer small and let synthesis map one bank and reuse
it. The input length is 64
for a non-final beat and, for a final beat, the highest set TKEEP index plus
one (one for TKEEP zero), found by two eight-way priority picks. The output
length is the number of set TKEEP bits.

4.2 Flush order
---------------

The RAM port alternates between a read slot and a write slot in every cycle.
In a read slot the engine reads one channel's row and, in the same cycle,
captures and zeroes its small counters. The beat added in that cycle lands on
the zeroed counters, so no increment is lost. In the next cycle the row and the
captured counts are added in five adders of 48 and 56 bits, and the sum is
written in the write slot two cycles after the read.

A read slot goes to a software read when one is waiting. Otherwise it goes to
the channel of the sweep pointer when that channel is dirty (has counts not
yet in the RAM) or has a clear pending, and the pointer then moves to the next
channel. The pointer also moves past a clean channel without using the slot.
It stays put in a slot that software takes.

A row read in slot R is still waiting for its write when the next read slot,
R+2, reads the same channel. The engine then takes the waiting sum in place
of the RAM data, so a read that meets a flush of the same channel is exact.

4.3 Overflow bound
------------------

A software read takes one read slot. The answer comes two cycles later, and
the next request cannot be taken before the read slot after that, so the
sweep gets at least every second read slot, which is one slot in four cycles.
It therefore reaches every channel within 256 x 4 = 1,024 cycles. Through
``mc_csr`` a new request also needs its own setup phase, and software takes at
most one read slot in three.

The worst rate of a counter is a channel that takes a full beat with TLAST in
every cycle, which adds one packet (and one abort on the output) and 64 bytes
per cycle. Between two flushes a channel therefore gains at most 1,024 packets
and 65,536 bytes. The small counters hold 2,047 packets and 131,071 bytes,
twice that. An assertion on each shared adder fails if its carry out is ever
set.

4.4 Clears
----------

A clear command (``STAT_CLEAR``) arrives one cycle after its write. It zeroes
the small counters of its channels before the increment of that cycle, and it
sets each channel's clear-pending bit. A flush of a channel with the bit set
adds the captured counts to zero instead of the RAM row, and clears the bit. A
clear of every channel therefore takes one cycle, whatever the sweep is doing.
A clear in the cycle of a capture of the same channel keeps the bit set, so the
row written by that flush is ignored later. Every bit is set by reset, because
the RAM is not reset.

A clear-on-read returns the full sum and writes the row back with the selected
field zeroed. The forwarded sum carries the same zeroed field.

5. Rules
========

The rules below fix what the register map leaves to the design.

- A transfer to an unmapped address completes without wait states, with
  ``pslverr`` and read data of zero, and changes nothing. Writes to RO
  registers complete without error and change nothing.
- Writes take effect per byte lane. A W1C write to INT_STATUS clears the bits
  set in the strobed bytes. Any write to ERR_LOG, to a COUNT register or to
  STAT_CLEAR acts whatever the strobes, and STAT_CLEAR takes all of
  ``pwdata``.
- Writing CTRL with bit 1 set in a strobed byte 0 raises ``ctrl.retrain_req``
  for exactly one cycle, the cycle after the access cycle.
- Table write data is masked to the field width of the table (12 bits for
  CHAN_RESV and CHAN_CAP, 16 for CHAN_QUANTUM, 10 for CHAN_QUOTA), and reads
  return the owner's data with the same mask.
- The channel of a TKEEP error is the TDEST of the input beat of the cycle
  before the ``tkeep_err`` pulse, which is when mc_txbuf flags it.
- ``rec_drop_second`` with ``events.rec_drop`` reports two dropped records.
  COUNT[10] then adds two, both are logged errors (the second adds one to
  MORE when the first is recorded), and ERR_INFO.CHANNEL takes
  ``events.rec_drop_chan``, the channel of the earlier record.
  ``rec_drop_second`` alone is ignored.
- A transfer must start with its setup phase after reset ends. ``pready``,
  ``tbl_req.rd`` and ``tbl_req.wr`` are low while ``rst_n`` is low.

The outcomes of a software write and a hardware update in the same cycle are
listed below. The cycle is the access cycle of the write and the cycle in
which the registered event is applied.

=============================== ==============================================
Meeting                         Outcome
=============================== ==============================================
W1C of an INT_STATUS bit and    The bit stays set
a source that sets it
Write to COUNT[i] and event i   The counter reads one, or two for two
                                dropped records
Write to ERR_LOG and a logged   The error is recorded, VALID set, MORE counts
error                           the other errors of that cycle
Write to INT_ENABLE and an      ``irq`` reflects the new enable and the new
event                           status in the next cycle
STAT_CLEAR and a beat of the    Beats up to two cycles before the access cycle
same channel                    are cleared, later ones counted
STAT_LO read and a flush of     The waiting sum is forwarded, the value is
the same channel                exact
=============================== ==============================================

6. Assertions
=============

The modules carry the concurrent assertions below.

======================================================= =======================
Property                                                Kind
======================================================= =======================
``pready`` only in an access phase                      APB protocol
``pslverr`` only with ``pready``                        APB protocol
No setup phase while a table or counter access is open  APB protocol
``tbl_req.rd`` and ``tbl_req.wr`` never together        Table interface
No CHAN_RESV write issued after a cycle in LS_ACTIVE    Refusal rule
``irq`` equals the OR of enabled INT_STATUS bits        Interrupt
``ctrl.retrain_req`` only after a CTRL write            Retrain pulse
STAT_SEL stable while a counter read is open            Counter read
No carry out of a small counter adder                   Overflow bound
RAM read only in a read slot                            RAM port
Request held until answered, answered once              Counter read
Abort only on a beat with TLAST                         Tap
TKEEP error only after an accepted input beat           Error log
MORE nonzero only with VALID                            Error log
======================================================= =======================

7. Verification
===============

``tb_csr`` drives APB transfers against a cycle model of the register map
written from the chapter Interface Specification and section 5 above. At every
clock edge it compares ``pready``, ``pslverr``, ``prdata``, ``irq`` and every
field of ``ctrl`` with the model. Table owners are modelled by three arrays.
Input beats on four channels in every cycle and output beats in half of the
cycles are counted per channel in the model, which applies each beat to a
``STAT_LO`` read that completes six or more cycles later and to a clear
written two or more cycles later. The test runs the steps below in order.

#. A read of ID in the first cycle after reset.
#. A read of every address up to 0x0FC for the reset values.
#. 200 writes with random data and strobes to registers, each read back.
#. Writes and reads of unmapped addresses, expecting ``pslverr``.
#. CTRL writes with and without the retrain bit.
#. For each interrupt source driven by an event, a W1C meeting the source.
   For each of the 17 event inputs, a clear of its counter and a clear of
   ERR_LOG meeting the event.
#. Three errors in a row with ERR_LOG and ERR_INFO checked against literal
   values, then a TKEEP error with its channel.
#. Two records dropped in one cycle (COUNT[10] two, MORE one, the channel of
   the earlier record), then 200 cycles with two drops each, the first on
   channel 0x21 (COUNT[10] 400, MORE 399, ERR_INFO.CHANNEL 0x21).
#. A degrade from x8 to x4 through a retrain, with COUNT[17] and the DEGRADE
   bit checked.
#. 100 counter reads with random channel, counter and clear on read, each
   followed by STAT_HI, with a STAT_CLEAR every tenth, and a read of counter 7.
#. 300 random table writes with random strobes and channels, each read back,
   with two wait states checked for both.
#. 20 CHAN_RESV writes while active, all refused, and CHAN_CAP writes accepted.
#. 3,000 random transfers over the whole map with random events at 5% per
   event per cycle, random status and random expected sequence.
#. A reset in the middle of a table write, ``pready`` and ``tbl_req`` checked
   low during reset, then a STAT_LO read in the first cycle after reset and a
   read of every address.
#. A read of every address from the register blocks of the two build B halves
   (``HALF_TX`` and ``HALF_RX``, instantiated beside the build A block on a
   bus of their own), each STAT_LO counter selection, and STATUS under random
   status, with ``pslverr`` and the masked fields checked against section 2.4
   of the chapter Interface Specification.

``tb_stats`` drives ``mc_stats`` directly and checks every answer against an
independent count per beat, which applies a beat to an answer five cycles
later and a clear command three cycles later. It runs the steps below.

#. A read in the first cycle after reset, of a RAM never written.
#. 40,000 cycles of random beats on every channel at 70% per direction, with
   random TKEEP (one in twenty not contiguous), reads with clear on read at
   random, and clears of one channel or of all channels.
#. A read of every counter of every channel.
#. 60,000 cycles of one channel at the worst rate in both directions, with
   software reads of random channels as fast as the engine answers them.
#. 15,000 cycles of reads of the hot channel aimed at the read slot after the
   sweep took it, then 15,000 cycles with clears at 2% per cycle, and a final
   read of every counter.

The test fails if no read met a flush of the same channel or no clear met a
beat and a capture. The results are given below. ``make unit U=csr`` runs seeds
1 to 3 and ``make unit U=stats`` seeds 1 and 2.

========== ===== ======================================================= ======
Test       Seed  Figures                                                 Result
========== ===== ======================================================= ======
unit.csr   1     26,160 edges compared, 140 counter reads, 10 W1C        Pass
                 collisions, 20 refusals
unit.csr   2     26,012 edges compared, 116 counter reads                Pass
unit.csr   3     25,991 edges compared, 128 counter reads                Pass
unit.stats 1     30,020 answers, 81 forwarded rows, 848 reads of cleared Pass
                 rows, longest hot-channel gap 1,024 cycles, largest
                 flushed byte count 65,536
unit.stats 2     29,846 answers, 78 forwarded rows, 722 reads of cleared Pass
                 rows, same gap and byte count
========== ===== ======================================================= ======

Three faults placed by hand in ``mc_stats`` were each caught by seed 1 of
``tb_stats``: no forwarding, a clear-pending row read from the RAM, and a small
byte counter one bit narrower (by the overflow assertion). A build B setting
decoded for the wrong half was caught by seed 1 of ``tb_csr``, and so was
``mc_csr_events`` with ``rec_drop_second`` ignored (COUNT[10] read one after two
drops in a cycle). The mutants of
the mutant table in ``mc_csr`` are killed by seed 1 of ``tb_csr``.

The statistics engine was synthesized alone and within the register block.
The results are given in section 8.

At the top level, ``top.stats_compare`` and ``top_b.stats_compare`` read
every channel counter of every instance and compare it with the testbench's
record of the beats at the ports, and ``top.err_log_sources`` checks the
error log and the interrupt for each logged source (verification chapter,
section 7).

8. Synthesis
============

Both modules were synthesized with the OpenROAD flow on ASAP7 at the slow
corner and 3,000 ps, with ABC run on each module of the hierarchy, and timed
before placement with ``syn/timing.tcl``. The make targets are
``make synth SYN_TOP=mc_stats SYN_UNIT=stats SYN_CORES=1 SYNTH_HIERARCHICAL=1
SYNTH_MINIMUM_KEEP_SIZE=0`` and the same with ``SYN_TOP=mc_csr SYN_UNIT=csr``.
The results are listed below. Slack is the worst setup slack over all
endpoints including ports, and internal slack is the worst
register-to-register slack. Area is the cell area that synthesis reports, in
square micrometres, and includes the 2,751.9 of the ``fakeram7_256x256``
macro.

======== ======= ====== ====== ======== ======== ===========
Module   Cells   Flops  Macros Area     Slack ps Internal ps
======== ======= ====== ====== ======== ======== ===========
mc_stats 131,794 18,215 1      20,475.5 649.7    971.4
mc_csr   139,794 19,249 1      21,467.2 937.8    937.8
======== ======= ====== ====== ======== ======== ===========

Both modules meet 333 MHz. The flat runs of both modules had earlier been
stopped in technology mapping after 35 and 45 minutes. With the small counters
in banks, each bank is mapped on its own, and the runs took 13 minutes
(``mc_stats``) and 16 minutes (``mc_csr``) on a machine at a load average near
26.

In ``mc_stats`` the worst path starts at the ``req_valid`` port, with its
1,200 ps input budget, and runs through the software-take decision, the
capture channel, the zero test of the incremented channel and the bank row
enable to a small transmit counter, through 21 cells to 2,260 ps. The worst
internal path runs from the registered receive increment through the bank
read multiplexers and the shared adder to a small receive counter, through 26
cells to 1,939 ps. The hold check at the fast corner showed -42.3 ps from
``b_sum_q`` to the write data of the RAM macro, whose library hold time is
50 ps. That check is made with ideal clocks and no hold repair, which the flow
applies after clock tree synthesis.

In ``mc_csr`` the statistics engine is driven by registers, so the worst path
of the block is the internal receive path of ``mc_stats`` above, through 28
cells to 1,973 ps. It includes a select net of the bank read multiplexers with
a fanout of 106 that is left unbuffered before placement. Every port path and
every path of the register decode, the event counters and the error log has
more slack. The fast-corner hold check shows the same -42.3 ps at the write
data of the RAM macro.
