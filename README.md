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
way (a 192-cycle round trip), seed 1, by the top-level tests that `make test`
runs.

| Figure | Target | Measured | Test |
|---|---|---|---|
| TVALID to last lane word, 64-byte latency packet, idle link | 8 cycles | 8 cycles | top.latency_idle |
| First lane word to TLAST, same packet, zero skew | 12 cycles | 12 cycles | top.latency_idle |
| Extra wait behind saturating bulk | 2 cycles | 2 cycles | top.latency_bulk |
| Freed cell to credit in a header, 8 channels pending | 12 cycles | 4 cycles | top.credit_return |
| Same, right after a NAK | 12 cycles | 4 cycles | top.credit_return |
| Corrupted-flit stall | 224 cycles | 213 cycles | top.crc_stall |
| Payload capacity, 256-byte packets, 32 bulk channels, each way | 92% | 92.3% | top.throughput |
| Same, after one channel ran alone and went idle, each way | 92% | 92.3% | top.throughput_after_burst |
| Same, with two stalled consumers holding about 345 cells each | 92% | 90.2% (missed) | top.throughput_stalled |

Unit-level synthesis on ASAP7 at the slow corner (`make synth SYN_TOP=<module>
SYN_UNIT=<unit>`) gave positive slack at 333 MHz for mc_crc32, mc_pack_framer,
mc_pack, mc_lane_tx and mc_lane_rx. `doc/implementation.rst` has the figures.

## Known issues

- With two stalled consumers holding about 345 cells each, 32 bulk channels
  reach 90.2% of payload against the 92% target (top.throughput_stalled, listed
  in `dv/tests/known_issues.txt`). The cause has not been found.
- One channel running alone reached 86.5% of payload, with credit to spare, in
  the prelude of top.throughput_after_burst, which has no target of its own.
  The receive output arbiter delivers at most two beats of one channel in three
  cycles (the price of its two-beat bound after `rx_chan_ready` falls), which is
  a likely limit. The cause has not been confirmed.
- Build B (`mc_top_tx`, `mc_top_rx`, `mc_sbfc`) is not built. Its rules are in
  `doc/build_b.rst`.
- Per-channel statistics are not built. The registers hold link statistics only.
- Coverage (90% of lines and branches with the test plan's cover points) is not
  measured and not part of CI.
- Synthesis of mc_txbuf and mc_sched did not finish (technology mapping ran for
  over 20 and 60 minutes and was stopped), mc_credgen and mc_rxbuf were not
  synthesized, and the whole top has not been synthesized. Layout (`make pnr`)
  and the gate-level check from X have not been run.
- The wire monitor of the top-level testbench decodes x8 only, so after a lane
  loss the degraded direction is checked by the scoreboard alone. Degrade to x4
  and x2 is exercised by the lane and training unit tests.
- While active, the lanes are not realigned on markers. They are aligned once in
  discovery, markers check that alignment, and repeated marker errors force a
  retrain that realigns.
- A flit already held in mc_replay's output register while the lanes stall is
  not withdrawn if an acknowledge releases it in that time, so it can be sent
  once more. The receiver discards it as a duplicate.
- The 24-cycle bound on new data after a go-back in mc_replay is a target, not a
  proved figure. The go-back bound is proved to depth 16.
- Mutant M14 is waived as equivalent by reading the RTL, not by an equivalence
  proof (`dv/mutants/waivers.tsv`).
- After an initialization, mc_rxbuf closes open packets one channel per cycle,
  up to 256 cycles, and a second initialization within that time is not
  supported.
- The testbench starts with reset asserted but without a falling edge, so
  outputs are not checked in the first three cycles of simulation.
