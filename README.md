# Maratea-C2C

Maratea-C2C is an eight-lane chip-to-chip link controller in SystemVerilog. It
carries the packets of 256 credit-controlled channels over 64-bit lanes at a
333 MHz word clock (170 Gb/s of flits per direction at x8), in 64-byte flits
protected by CRC-32, with go-back-N replay. This release is build A
(`mc_top_duplex`), the full-duplex controller. The specification is in `doc/`
(start at `doc/overview.rst`; ports and registers are in `doc/interface.rst`)
and the register header is `sw/mc_regs.h`.

## Block diagram

```
  AXI-S in --> mc_txbuf --> mc_pack --> mc_replay --> mc_pack_framer --> mc_lane_tx --> PHY tx
   (TDEST,        ^            ^           ^  ack, NAK     ^  ^ credits        ^
    TUSER)        |            |           |               |  |                |
              mc_sched + mc_txcred <-------+---- ret ------+  |            mc_train
                                           |                  |                |
  AXI-S out <-- mc_rxbuf <-- mc_rxchk <----+------------------+---------- mc_lane_rx <-- PHY rx
  rx_chan_ready    |                                          |
                   v                                          |
              mc_credgen -------------------------------------+
  mc_csr (APB4, link statistics, error log, interrupt) reaches every unit.
```

## Features

- 512-bit AXI4-Stream input and output with TDEST channel and TUSER class,
  a per-channel `tx_chan_ready` vector on the input and a per-channel
  `rx_chan_ready` vector on the output, so a stalled consumer blocks only its
  own channel.
- Staging buffer of 1,024 cells in 8 banks with per-channel linked lists, two
  reserved cells per channel plus a shared pool under a per-channel quota, and
  a RAM bypass for an empty, credited channel.
- One-cycle scheduler over 256 channels: latency class with strict priority and
  round robin, deficit round robin among credited bulk channels.
- Credits sent as cumulative 12-bit limits compared modulo 4,096. Receive
  buffer of 2,048 cells with per-channel reservations, a shared pool under a
  dynamic share rule, a changed-channel queue with repeats, a calendar sweep,
  and release of idle credit.
- Record packing into 52-byte payloads, CRC-32 in two stages, 256-flit replay
  buffer, acknowledge and NAK carrying the next expected sequence, replay and
  NAK timers, replay limit escalating to retrain.
- Lanes: striping at x8, x4 and x2, alignment markers every 4,096 flits,
  lane identification including reversal, deskew of 16 words, training with an
  initialization handshake, and retrain that keeps protocol state.
- APB4 registers with 16 link event counters, an error log and an interrupt.

## Build and test

The test command, also run by CI (`.ci/run`), is

```
make lint && make -j4 test && make elab mutants formal
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `mc_top_duplex` |
| `make test` | Every unit testbench in `dv/unit/` and every top-level test in `dv/tests/top_tests.txt`, on fixed seeds, assertions on |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | The 30 one-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy of `rtl/` against its unit test |
| `make formal` | SymbiYosys proofs of `mc_txcred` and `mc_replay` at reduced size in `dv/formal/` |
| `make model` | The two rumur protocol models in `dv/model/` (outside CI) |
| `make synth SYN_TOP=<module>` | OpenROAD flow synthesis on ASAP7 at 333 MHz (outside CI) |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, rumur (Debian
package), SymbiYosys, the OpenROAD flow with the ASAP7 platform, and zlib
(`zlib1g-dev`) for the CRC check in the testbenches.

## Measured results

The figures below were measured on build A at x8 with 96 cycles of delay each
way (a 192-cycle round trip), seed 1.

| Figure | Target | Measured | Make target and test |
|---|---|---|---|
| TVALID to last lane word, 64-byte latency packet, idle link | 8 cycles | 8 cycles | `make test`, top.latency_idle |
| First lane word to TLAST, same packet, zero skew | 12 cycles | 12 cycles | `make test`, top.latency_idle |
| Extra wait behind saturating bulk | 2 cycles | 2 cycles | `make test`, top.latency_bulk |
| Freed cell to credit in a header, 8 channels pending | 12 cycles | 4 cycles | `make test`, top.credit_return |
| Same, right after a NAK | 12 cycles | 4 cycles | `make test`, top.credit_return |
| Payload capacity, 256-byte packets, 32 bulk channels, A to B | 92% | 92.3% | `make test`, top.throughput |
| Same, B to A | 92% | 92.3% | `make test`, top.throughput |

## Known issues

- Build B (`mc_top_tx`, `mc_top_rx`, `mc_sbfc`) is not built. Its rules are in
  `doc/build_b.rst`.
- Per-channel statistics are not built. The registers hold link statistics only.
- Lane degrade after a lane loss is exercised by the lane and training unit
  tests. At the top level the wire monitor decodes x8 only, so a degraded
  direction is checked by the scoreboard alone.
- The corrupted-flit stall target (round trip plus 32 cycles) is not measured.
- A single channel receives at most two beats in three cycles, below the 0.76
  beats per cycle of one 256-byte channel at the full link rate. Traffic spread
  over several channels is not limited by this.
- Coverage, formal proofs and mutants are not yet part of CI. Layout (`make
  pnr`) has not been run, and `make synth` has been run on units only (see
  `doc/implementation.rst`).
- The testbench starts with reset asserted but without a falling edge, so the
  first three cycles of outputs are not checked in simulation.
