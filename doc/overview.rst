====================
Maratea-C2C Overview
====================

1. Design
=========

Maratea-C2C carries packets of 256 channels between two chips over eight
64-bit lanes at 333 MHz. At full width every cycle moves one 64-byte flit,
which holds an 8-byte link header, 52 bytes of packet records and a CRC-32.
Data flits are numbered and kept in a replay buffer until the peer acknowledges
them. Each channel is credit controlled against the peer's receive buffer, so
the link never drops a packet for lack of space, and a stalled consumer blocks
only its own channel.

Build A (``mc_top_duplex``) is full duplex. Acknowledges, NAKs and credit
updates ride the link headers of the opposite direction.

.. code-block:: text

   AXI-S in --> mc_txbuf --> mc_pack --> mc_replay --> mc_pack_framer --> mc_lane_tx --> PHY tx
                  ^  |                    ^  ack,NAK       ^  ^ credits        ^
                  |  v                    |                |  |               |
               mc_sched + mc_txcred <-----+---- ret -------+  |          mc_train
                                          |                   |               |
   AXI-S out <-- mc_rxbuf <-- mc_rxchk <--+------------- mc_lane_rx <-- PHY rx
   rx_chan_ready    |                                         |
                    v                                         |
               mc_credgen ------------------------------------+
   mc_csr (APB4, statistics, interrupt) reaches every unit.

2. Units
========

The table below lists the units and their storage.

============== ============================================================ ==========================================
Unit           Job                                                          Storage
============== ============================================================ ==========================================
mc_txbuf       Staging in per-channel linked cells, bypass, quota           1,024 cells, 8 banks of 128 x 256 bits
mc_sched       One-cycle pick, latency class first, DRR among bulk          Per-channel counts and deficits
mc_txcred      Limits, consumed counts, eligibility, idle release           Per-channel registers
mc_pack        Record packing into payloads                                 Two record queues
mc_replay      Sequence numbers, replay buffer, go-back-N, timers           256 entries of 416 bits
mc_pack_framer Header fill, CRC-32 in two stages                            None
mc_lane        Striping, markers, lane identification, deskew               Deskew FIFOs
mc_train       Discovery, exchange, initialization, retrain                 None
mc_rxchk       CRC and sequence check, NAK, header extraction               None
mc_rxbuf       Record parsing, cells, output arbiter                        2,048 cells, 8 banks of 256 x 256 bits
mc_credgen     Cumulative limits, changed queue, calendar, pool             Per-channel registers
mc_csr         Registers, statistics, error log, interrupt                  Flops
============== ============================================================ ==========================================

3. Clocks, Resets and RAMs
==========================

Build A has one clock, the 333 MHz core clock, which is also the PHY word
clock, and one active-low asynchronous reset released through a synchronizer.
APB4 runs on the core clock. RAMs, synchronizers and reset synchronizers sit
behind ``mc_`` wrappers with behavioural models for simulation. For synthesis
the RAM wrapper maps to the ASAP7 fakeram macros, which are single port without
write mask, so every RAM writes whole words.

4. Targets
==========

The targets below are for build A at x8 with 192 cycles of round trip through
wire and PHY. The README lists the measured figures with the make target that
measured them.

============================================================= ==============
Path                                                          Target
============================================================= ==============
TVALID to last lane word, 64-byte latency packet, idle link    8 cycles
First lane word to TLAST, same packet, zero skew               12 cycles
Latency packet behind saturating bulk, extra wait              2 cycles
Consumed cell to credit in a header, 8 channels pending        12 cycles
Corrupted flit stall                                           224 cycles
Payload capacity used, 256-byte packets, 32 bulk channels      92%
============================================================= ==============
