========================
Maratea-C2C Credit Rules
========================

1. Design
=========

Every channel is flow controlled against the peer's receive buffer. The
receiver advertises a cumulative limit, which is the number of records of that
channel it allows the peer to send since the link was initialized. The
transmitter counts the records it has sent and may send while that count is
below the limit. One record is one credit and fills one 32-byte receive cell.
Limits only move forward, so a lost, stale or repeated update is harmless.

The limit and the sent count grow without end but are carried as their low 12
bits, and every difference between them is taken modulo 4,096. This is correct
because the receive buffer holds 2,048 cells, so the true distance between the
two values always fits in 11 bits. The idea of credits sent as the low bits of a
cumulative limit follows the section "Créditos (credits)" of "Control de flujo:
métodos y protocolos para su uso con MGT" (Flow control: methods and protocols
for use with MGTs).

In build A each link header carries two credit updates of the opposite
direction, each an 8-bit channel and a 12-bit limit. The receive side of each
instance (``mc_credgen``) decides the limits and chooses the updates, and the
transmit side (``mc_txcred``) accepts them.

2. Transmitter
==============

2.1 Counters
------------

The transmitter keeps three 12-bit counters per channel, listed in the table
below. All three are zero after initialization.

======= ================================================================
Counter Meaning
======= ================================================================
L       Last accepted limit
S       Credits consumed (records granted plus credits released)
A       Available credit, equal to (L - S) mod 4096
======= ================================================================

2.2 Acceptance
--------------

An update carrying limit v for channel c is accepted when (v - L) mod 4096 lies
in 1 to 2047. L then becomes v and A rises by the same step. Any other value,
including a repeat of L, is ignored. The second update of a header is checked
against L as left by the first, so two updates for one channel in one header
are handled in order.

2.3 Consumption
---------------

Credit is consumed at the scheduler grant. A grant of one record needs A of at
least 1 and a burst of two needs A of at least 2. A release grant of N credits
consumes N. The eligibility seen by the next cycle's pick already includes the
consumption.

3. Receiver
===========

3.1 Per-channel state
---------------------

The receiver keeps the per-channel values in the table below. L, R and F are
12-bit and compared modulo 4096.

======= ================================================================
Value   Meaning
======= ================================================================
L       Advertised cumulative limit
R       Credits received (records kept or discarded plus credits
        released)
F       Credits freed (cells read out, records discarded and credits
        released)
T       Window, the number of cells the channel may hold or have
        advertised but unused
B       Borrowed cells, T less the channel's reservation
======= ================================================================

The occupied cells of a channel are R - F and its unused advertised credit is
L - R.

3.2 Buffer sharing
------------------

The receive buffer has 2,048 cells. Every channel owns a reservation of cells
(register ``CHAN_RESV``, default 4) and may borrow further cells from the pool
up to its cap (register ``CHAN_CAP``, default 512). The pool is 2,048 cells
less the sum of reservations. The free pool (pool_free) is 2,048 less the sum
of T over all channels, and the share is pool_free shifted right by ``SHARE_SHIFT`` (default 0). The
share is a dynamic threshold on B. A single active channel can borrow enough
for full rate, several active or stalled channels split the pool, and a newly
active channel always finds part of it free. Every channel keeps its
reservation, so every channel makes progress.

3.3 Events
----------

Every cycle the receive buffer reports up to two data records received, each
either kept as a cell or discarded, up to two cells freed and one release
record. A data record is discarded when its channel has no open packet and
the record carries no SOP (Link Protocol, section 6.5). A record raises its
receive or release event in the cycle of its credit check, and a cell its free
event in the cycle after it is read out (mc_rxbuf chapter, section 4.6). The
events of a cycle are applied in the order of the table below. Each rule reads
B as left by the events before it in the same cycle. The share and pool_free
are taken from the start of the cycle.

============== =============================================================
Event          Action
============== =============================================================
Cell received  R rises by 1. For the n-th cell received in the cycle (n = 1
               or 2), if B is below the share, B is below the cap, T is below
               2,047, pool_free is at least n and, in build B, the occupancy
               hold (section 3.5) allows it, then B, T and L rise by 1.
Discard        R, F and L rise by 1. T, B and pool_free are unchanged, and
               the record does not count as a cell received for n.
Cell freed     F rises by 1. If B is above the share, B and T fall by 1 and
               the cell returns to the pool. Otherwise L rises by 1.
Release of N   R and F rise by N. B and T fall by d, the smaller of N and B,
               and L rises by N - d.
Change of L    The channel joins the changed queue (section 5).
============== =============================================================

pool_free is updated once per cycle by the net change of all windows. Because
the n-th receive of a cycle grows only when pool_free is at least n, growth
never takes more than pool_free and pool_free never wraps.

3.4 Invariants
--------------

The rules keep the following invariants in every cycle:

- Global: the sum of T over all channels is at most 2,048.
- Per channel: L - F is at most T (modulo 4096), so the occupied cells plus the
  unused advertised credit never exceed T.
- Per channel: T is at most 2,047, so every step between two limits is inside
  the acceptance window of section 2.2.
- Buffer: every cell that the receive buffer holds is charged to the channel
  whose record it holds, from the receive event of the record to the free
  event of the cell. No cell is taken for any other purpose. In particular an
  aborted packet is closed without a cell (mc_rxbuf chapter, section 5.2).

Together they mean that the occupied cells plus the unused advertised credit,
over all channels, never exceed the 2,048 cells, across any number of
initializations. The receive buffer checks this sum in every cycle with the
assertion ``a_cells_within_buffer``. A record
that arrives on a channel with no unused credit proves a protocol fault. A
release record of N needs N of unused credit, its whole count, because
the transmitter consumed all N at its grant, and one that finds less is a
fault as well. The receive buffer drops such a record and logs it, and it
raises no event. It drops a second release record of one cycle in the same
way, because a payload carries at most one.

3.5 Occupancy hold in build B
-----------------------------

The credit loop of build B runs through the sideband and is several times
longer than in build A, and the bulk channels need a large part of the pool
to cover it. A channel whose consumer stalls would otherwise borrow up to the
share, and those cells are not freed while the stall lasts. Build B therefore
bounds the borrowing of a channel by its occupancy. A receive of a channel
with O occupied cells and window T is allowed to grow only if

  O < 16  or  2 x O < T.

O is R - F before the receive and counts the receives before it in the same
cycle. T is the window as left by the receives before it. A channel whose
consumer reads its cells keeps few of them occupied and is not held. A
stalled channel with a reservation of at most 16 cells stops at exactly 16
borrowed cells. Its cells that are freed later are handled by the rules of
section 3.3 as before. Build A has no hold, because its credit loop is
covered by the share rule alone.

The hold constant is listed below.

============ ======= =====================================================
Constant     Value   Use
============ ======= =====================================================
Hold cells   16      Occupied cells from which the hold of build B applies
============ ======= =====================================================

4. Initialization and Release
=============================

4.1 Initialization
------------------

On initialization both sides zero the transmitter counters and the receiver
applies the rule below to every channel, after the events of that cycle. The
receive buffer raises the release and discard events of a record in its check
cycle and checks no record in the pulse cycle, so none of them reaches the
receiver after the rule (mc_rxbuf chapter, section 5.1).

- T and B are kept.
- F becomes F - R, which is minus the occupied cells.
- R becomes 0.
- L becomes F + T.
- The channel is queued, in channel order, and any waiting repeat is dropped.
  Build B leaves the changed queue empty instead, and the calendar sweep that
  initialization starts sends every channel's new limit (mc_credgen chapter,
  section 4.1).

A header committed after ``link.init`` carries each channel's new limit, or
zero in the first header after it, which the peer ignores as a repeat.

Every packet that is open at the pulse is closed as aborted in the receive
buffer. The close takes no cell and raises no event, so it leaves R, F and L
of its channel unchanged. A packet that loses a record to the credit check is
closed in the same way.

After a reset of both sides nothing is occupied, so every channel starts with T
equal to its reservation and L = T. The same rule serves the side that was not
reset in a one-sided reset. Cells it still holds stay charged to their
channels. Because T is never below the occupied cells, L starts at or above
the transmitter's zero, and a channel whose held cells fill its window gets new
credit only as they are freed.

4.2 Reservation and cap changes
-------------------------------

``CHAN_CAP`` takes effect at once. ``CHAN_RESV`` is written only while the link
is not active, and the reservation then moves to the new value by one cell per
cycle, starting in the cycle after the write. A value above 2,047 is taken as
2,047. Each added cell comes from the pool after the events of its cycle. It is
granted only while pool_free is at least one more than the receives of that
cycle and T stays at most 2,047, and T rises with it. The first cell that
cannot be granted ends the change, and the register then reads the value
reached. Each removed cell raises B by one and keeps T, so the cell returns to
the pool through the freed-cell rule. A write for any channel ends a change
still in progress, so software writes the next channel once a change has had
one cycle per cell, or reads the register back. The new window reaches L at
the next initialization.

4.3 Release records
-------------------

A release record returns credit that the transmitter holds but will not use. It
carries a count N of 1 to 31, is consumed at its grant, and is ordered and
replayed like data. It takes no cell. The receiver counts it as N credits
received and freed at once, from the event raised in the cycle of its credit
check (section 3.3), so borrowed cells go back to the pool and the rest is
advertised again.

A transmit channel that has had no staged cell for ``RELEASE_IDLE`` consecutive
cycles (default 1,024) and holds A above the floor releases the surplus. The
floor is ``RELEASE_FLOOR`` (default 16), or 2 when the register holds less, so
an idle channel always keeps the credit of one full beat. Each release grant
carries the smaller of A less the floor and 31. Idle channels therefore hand
their borrowed credit back, because an advertised limit cannot be withdrawn.

5. Update Delivery
==================

5.1 Changed queue
-----------------

A channel whose L changes is appended to the changed queue, a FIFO of channel
numbers with one pending bit per channel. A pending channel is not appended
again, so the queue never holds more than 256 entries. Each header carries two
updates, and an update reads the channel's limit as it stands when the header
is committed. A channel whose L changes in the cycle its entry is taken is appended
again, so no change waits for the calendar. A channel whose L differs from the
last limit sent for it is always pending.

Build B sends only two updates per sideband frame, so there each update
should carry as many cells as it can. While more than 8 channels are
pending, a head entry whose L has risen by fewer than 8 since the channel was
last taken from the queue is moved to the tail instead of being offered. One
entry moves per cycle, in cycles without a take from the queue. A moved entry
is not moved again, and it is offered when it next reaches the head. Build A
keeps the arrival order, because its 12-cycle bound leaves no room for a
detour.

5.2 Repeat
----------

Every update taken from the changed queue is sent a second time, so that a
single lost flit never delays a credit by a calendar sweep. The repeat carries
the channel's limit at the time it is sent. A repeat already waiting for a
channel covers later takes of that channel. A repeat that has waited 96 cycles
of active link is due and goes ahead of the changed queue. In build B a repeat
is never due and only fills a slot that the changed queue leaves empty.

5.3 Calendar
------------

A calendar pointer sweeps channels 0 to 255 and sends each channel's current
limit in header slots that the queue and the repeats leave free. The calendar
also gets at least one slot in every eight consecutive headers, so an update
lost more than once is always repaired. An update carried by a lost flit is not
replayed, because the replayed flit carries fresh updates. After a NAK from the
peer, after initialization and after a retrain, the calendar therefore gets at
least one slot in every two consecutive headers, until it has sent 256
channels. A further NAK during that sweep starts the count again.

6. Bounds
=========

The bounds below hold in build A at x8, where a header is committed every
cycle while the link is active, and are counted in cycles at the ports of
``mc_credgen``. The credit bound runs from the cycle a cell is freed to the
cycle a header carrying the new limit (or a later one) is committed. It holds
while at most 8 channels are pending, including this one, and no repeat is
due. The calendar bounds are counted in headers.

================================================ ==============
Bound                                            Limit
================================================ ==============
Freed cell to its credit in a header             12 cycles
Update taken from the queue to its repeat        200 cycles
Calendar sweep of all channels, normal           2,048 headers
Calendar sweep after a NAK, init or retrain      512 headers
================================================ ==============

7. Registers
============

The registers that set the credit rules are listed below. The interface
specification gives their addresses.

============== ======= ===================================================
Register       Reset   Use
============== ======= ===================================================
CHAN_RESV      4       Reservation of the selected channel, cells
CHAN_CAP       512     Borrow cap of the selected channel, cells
SHARE_SHIFT    0       Share is pool_free shifted right by this value
RELEASE_IDLE   1024    Idle cycles before a transmit channel releases
RELEASE_FLOOR  16      Credit an idle transmit channel keeps
============== ======= ===================================================

The sum of reservations must not exceed 2,048 cells. A lowered reservation
leaves the removed cells in the channel's window as borrowed cells until the
freed-cell rule returns them (section 4.2), so the next initialization can
still give the channel credit.
