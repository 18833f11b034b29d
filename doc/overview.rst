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
updates ride the link headers of the opposite direction. The transmit units
are instantiated in ``mc_tx_path`` and the receive units in ``mc_rx_path``.
Build B uses the same two modules, ``mc_tx_path`` in ``mc_top_tx`` and
``mc_rx_path`` in ``mc_top_rx``, and sets them apart with
``CFG.sideband`` (the build B chapter gives the differences).

.. code-block:: text

                 mc_tx_path
                +-------------------------------------------------------------+
   AXI-S in --> | mc_txbuf --> mc_pack --> mc_replay --> mc_pack_framer       | --> mc_lane_tx --> PHY tx
                |   ^ |                        ^              ^     ^         |          ^
                |   | v                        |              |     |         |          |
                | mc_sched, mc_txcred          |              |     |         |      mc_train
                +-------^----------------------^--------------^-----^---------+          |
                        |                      |              |     |                    |
                        +-------- ret ---------+              |     | credits            |
                                               |      E, NAK  |     |                    |
                +------------------------------+--------------+-----+---------+          v
   AXI-S out <- | mc_rxbuf <------------ mc_rxchk ------------+     |         | <-- mc_lane_rx <-- PHY rx
                |   | ^                                             |         |
                |   v |                                             |         |
                | mc_credgen ---------------------------------------+         |
                +-------------------------------------------------------------+
                 mc_rx_path

The lanes and training (``mc_lane_tx``, ``mc_lane_rx``, ``mc_train``) sit in
``mc_link_phy``. ``mc_csr`` (APB4, statistics, interrupt) reaches every unit.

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

2.1 Hierarchy
-------------

Each top contains its own reset synchronizers, lanes and training, registers
and, in build B, the sideband. The transmit and receive units come from the
two path modules. The table below lists the modules that the tops instantiate.

================ ================================================ =====================================
Module           Contains                                         Used in
================ ================================================ =====================================
mc_tx_path       mc_txbuf, mc_sched with mc_txcred, mc_pack,      mc_top_duplex, mc_top_tx
                 mc_replay, mc_pack_framer
mc_rx_path       mc_rxchk, mc_rxbuf, mc_credgen                   mc_top_duplex, mc_top_rx
mc_link_phy      mc_train_fsm, mc_train_send with mc_lane_tx,     mc_top_duplex
                 mc_train_receive with mc_lane_rx
mc_link_phy_tx   mc_train_fsm, mc_train_send with mc_lane_tx      mc_top_tx
mc_link_phy_rx   mc_train_fsm, mc_train_receive with mc_lane_rx   mc_top_rx
mc_sbfc_rx       Sideband deframer                                mc_top_tx
mc_sbfc_tx       Sideband framer                                  mc_top_rx
mc_csr           mc_csr_events, mc_stats                          mc_top_duplex, mc_top_tx, mc_top_rx
mc_sync_reset    Reset synchronizer                               mc_top_duplex, mc_top_tx, mc_top_rx
================ ================================================ =====================================

The path modules add no logic of their own beyond the statistics taps at their
AXI4-Stream ports. Inside them the builds differ only through the
configuration struct. Besides the sizes, ``CFG.sideband`` selects the return
path. With it set, ``mc_pack_framer`` leaves the acknowledge and credit fields
of its headers at zero, and ``mc_rx_path`` does not pass the NAK flag of
incoming headers to ``mc_credgen``. ``mc_top_tx`` ties the header fill inputs
of ``mc_tx_path`` to zero, because that top receives no flits.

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

The extra wait behind saturating bulk is counted over either of the first two
figures, in each direction. A marker column that falls between the measured
words of those two figures adds one cycle.
