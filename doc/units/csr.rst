================
mc_csr Registers
================

1. Design
=========

``mc_csr`` is the APB4 slave of the block. It holds the settings driven on
``ctrl``, reads ``status``, counts the sixteen events of ``events`` in 32-bit
link statistics counters, keeps the interrupt status, its enable and the error
log, and reaches the per-channel tables of mc_credgen, mc_sched and mc_txbuf
through ``tbl_req``. The register map is given in the chapter Interface
Specification (section 2), and ``sw/mc_regs.h`` holds the same offsets, fields
and reset values for software.

All state is in flops, about 790 of them, of which 512 are the sixteen
counters. Every output is driven from a register.

2. Ports
========

The ports are listed below. All are synchronous to ``clk``.

=================== ===== ============== ================================================
Port                Dir   Type           Description
=================== ===== ============== ================================================
clk                 in    logic          Core clock
rst_n               in    logic          Active-low asynchronous reset
psel                in    logic          APB select
penable             in    logic          APB access phase
pwrite              in    logic          APB write
paddr               in    logic [11:0]   Byte address, bits 1:0 ignored
pprot               in    logic [2:0]    Ignored
pwdata              in    logic [31:0]   Write data
pstrb               in    logic [3:0]    Byte strobes of a write
prdata              out   logic [31:0]   Read data
pready              out   logic          Transfer complete
pslverr             out   logic          Error response, with ``pready``
irq                 out   logic          Any enabled bit of INT_STATUS
ctrl                out   mc_ctrl_t      Settings and the retrain request pulse
status              in    mc_status_t    Link state, widths, lanes and lane map
events              in    mc_event_t     One-cycle event pulses
tbl_req             out   mc_tbl_req_t   Table read and write requests
tbl_rdata_txbuf     in    logic [15:0]   TBL_QUOTA read data
tbl_rdata_sched     in    logic [15:0]   TBL_QUANTUM read data
tbl_rdata_credgen   in    logic [15:0]   TBL_RESV and TBL_CAP read data
=================== ===== ============== ================================================

3. Transfers and Latency
========================

The address is decoded in the setup phase. For every register except the four
channel table registers, the read value is captured at the end of the setup
cycle and ``pready`` is high in the first access cycle, with no wait state. A
write takes effect at the end of that access cycle, and ``ctrl`` shows it in
the next cycle.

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

An event pulse in cycle t is registered at the end of t, counted and set in
INT_STATUS and ERR_LOG at the end of t+1, and seen by a read whose setup cycle
is t+2 or later. ``irq`` is a register that follows INT_STATUS and INT_ENABLE
in the same cycle as they change.

4. Rules
========

The rules below fix what the register map leaves to the design.

- A transfer to an unmapped address completes without wait states, with
  ``pslverr`` and read data of zero, and changes nothing. Writes to RO
  registers complete without error and change nothing.
- Writes take effect per byte lane. A W1C write to INT_STATUS clears the bits
  set in the strobed bytes. Any write to ERR_LOG or to a COUNT register clears
  it, whatever the strobes.
- Writing CTRL with bit 1 set in a strobed byte 0 raises ``ctrl.retrain_req``
  for exactly one cycle, the cycle after the access cycle.
- ERR_LOG records the first error event after it was last cleared. When
  several error events occur in one cycle, the lowest index is recorded.
- Table write data is masked to the field width of the table (12 bits for
  CHAN_RESV and CHAN_CAP, 16 for CHAN_QUANTUM, 10 for CHAN_QUOTA), and reads
  return the owner's data with the same mask.
- A transfer must start with its setup phase after reset ends. ``pready``,
  ``tbl_req.rd`` and ``tbl_req.wr`` are low while ``rst_n`` is low.

The outcomes of a software write and a hardware update in the same cycle are
listed below. The cycle is the access cycle of the write and the cycle in
which the registered event is applied.

=============================== ==============================================
Meeting                         Outcome
=============================== ==============================================
W1C of an INT_STATUS bit and    The bit stays set
an event that sets it
Write to COUNT[i] and event i   The counter reads one
Write to ERR_LOG and an error   The error is logged, VALID set
event
Write to INT_ENABLE and an      ``irq`` reflects the new enable and the new
event                           status in the next cycle
=============================== ==============================================

5. Assertions
=============

The module carries the concurrent assertions below.

======================================================= =======================
Property                                                Kind
======================================================= =======================
``pready`` only in an access phase                      APB protocol
``pslverr`` only with ``pready``                        APB protocol
No setup phase while a table access is open             APB protocol
``tbl_req.rd`` and ``tbl_req.wr`` never together        Table interface
No CHAN_RESV write issued after a cycle in LS_ACTIVE    Refusal rule
``irq`` equals the OR of enabled INT_STATUS bits        Interrupt
``ctrl.retrain_req`` only after a CTRL write            Retrain pulse
======================================================= =======================

6. Verification
===============

``tb_csr`` drives APB transfers against a cycle model of the register map
written from the chapter Interface Specification and section 3 above. At every
clock edge it compares ``pready``, ``pslverr``, ``prdata``, ``irq`` and every
field of ``ctrl`` with the model. Table owners are modelled by three arrays
that apply ``tbl_req.wr`` at the clock edge and return an entry one cycle after
``tbl_req.rd``, and their contents are compared with the model at the end. The
test runs the steps below in order.

#. A read of ID in the first cycle after reset.
#. A read of every mapped address for the reset values.
#. 200 writes with random data and strobes to registers, each read back.
#. Writes and reads of unmapped addresses, expecting ``pslverr``.
#. CTRL writes with and without the retrain bit.
#. For each of the 16 events, a W1C of its INT_STATUS bit, a clear of its
   counter and a clear of ERR_LOG, each meeting the event in its access cycle.
#. 300 random table writes with random strobes and channels, each read back,
   with two wait states checked for both.
#. 20 CHAN_RESV writes while active, all refused, and CHAN_CAP writes accepted.
#. 3,000 random transfers over the whole map with random events at 5% per
   event per cycle and random status.
#. A reset in the middle of a table write, ``pready`` and ``tbl_req`` checked
   low during reset, then a CHAN_SEL write in the first cycle after reset and
   a read of every address.

The results are given below. ``make unit U=csr`` runs seeds 1 to 3.

===== ========================= ============ ======== ==============
Seed  Edges compared with model Collisions   Refused  Result
===== ========================= ============ ======== ==============
1     13,236                    16           20       Pass
2     13,194                    16           20       Pass
3     13,102                    16           20       Pass
===== ========================= ============ ======== ==============

Six seeded faults of the RTL were each caught by seed 1: a clear winning over
a set in INT_STATUS, a counter clear losing a colliding event, a missing
CHAN_RESV refusal, a table write ignoring the strobes, ERR_LOG keeping the
highest index, and an unmapped address without ``pslverr``.
