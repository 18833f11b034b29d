======================================
Maratea-C2C Build B Sideband (Planned)
======================================

1. Status
=========

Build B is not built in this release. This chapter fixes the rules that its
sideband must follow, so that the units already built keep to them. Every
other chapter describes build A.

2. Design
=========

Build B is a transmit-only top (``mc_top_tx``) and a receive-only top
(``mc_top_rx``). The data lanes run from the first to the second. The return
information runs back on a sideband of four DDR data wires, a forwarded clock
and a sync wire at 125 MHz, driven by ``mc_top_rx``. A frame is 64 bits sent in
eight sideband clock cycles with sync high in the first. It holds a 4-bit frame
type, a NAK flag, the 10-bit acknowledge, two credit updates, one reserved bit
and a CRC-8. A frame with a bad CRC is dropped, and the last good values are
kept. The forward link headers carry zero in the acknowledge and credit fields.

The replay buffer has 512 entries and the window is 511 flits, so that a full
window never makes an idle flit's sequence read as a duplicate.

3. Rules
========

The rules below apply to the sideband.

- The acknowledge crosses into the sideband domain Gray coded, and the framer
  samples it at the start of each frame.
- Each NAK is an event that crosses through a handshake and goes out in
  exactly one frame. The NAK timer covers a lost frame.
- The transmitter ignores an acknowledge outside its window, as in build A.
- After a reset of the sideband domain alone, ``mc_top_rx`` sends no normal
  frame until its acknowledge synchronizer has loaded the current value and
  its credit FIFO has supplied two real updates. Training frames may be sent in
  the meantime.
- When ``mc_top_tx`` is reset alone, ``mc_top_rx`` flushes its sideband credit
  FIFO at initialization, so that no limit of the old epoch reaches the new one.
- The corrupted-flit stall is measured against build B's own round trip, which
  includes the wait for a frame, the frame itself and both clock crossings.
