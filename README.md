# Maratea-C2C

Maratea-C2C is an eight-lane chip-to-chip link controller in SystemVerilog. It
carries the packets of 256 credit-controlled channels over 64-bit lanes at a
333 MHz word clock (170 Gb/s of flits per direction at x8), in 64-byte flits
protected by CRC-32, with go-back-N replay and lane degrade. Two builds ship:
build A (`mc_top_duplex`) is full duplex, and build B is a transmit-only top
(`mc_top_tx`) and a receive-only top (`mc_top_rx`) with a 125 MHz DDR sideband
for acknowledges, NAKs and credits. The specification is in `doc/` (start at
`doc/overview.rst`; ports and registers are in `doc/interface.rst`) and the
register header is `sw/mc_regs.h`.

## Block diagram

Build A:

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
  mc_csr + mc_stats (APB4, link and channel statistics, error log, interrupt)
```

Build B:

```
  mc_top_tx                                                mc_top_rx
  AXI-S in --> txbuf, sched, pack, replay --> lane_tx ====> lane_rx --> rxchk --> rxbuf --> AXI-S out
                  ^ txcred      ^ ack, NAK    train_tx      train_rx    |  E, NAK    |
                  |             |                ^             |        v            v
                  +---- ret ----+-- mc_sbfc_rx <-+-- sideband --+-- mc_sbfc_tx <-- mc_credgen
                                (forwarded clock, sync, 4 DDR data wires, 125 MHz)
```

## Features

- 512-bit AXI4-Stream input and output with TDEST channel and TUSER class,
  a per-channel `tx_chan_ready` vector on the input and a per-channel
  `rx_chan_ready` vector on the output, so a stalled consumer blocks only its
  own channel.
- Staging buffer of 1,024 cells in 8 banks with per-channel linked lists held
  in per-bank register files, two reserved cells per channel plus a shared
  pool under a per-channel quota and a dynamic share of the free shared cells
  (`TX_SHARE_SHIFT`). Placement never takes a cell reserved for another
  channel, and an empty channel with credit for a beat is always ready, so
  channels without credit cannot block a credited one. A RAM bypass serves an
  empty, credited channel.
- One-cycle scheduler over 256 channels built from log-depth pick trees:
  latency class with strict priority and round robin, deficit round robin
  among credited bulk channels.
- Credits sent as cumulative 12-bit limits compared modulo 4,096. Receive
  buffer of 2,048 cells with per-channel reservations, a shared pool under a
  dynamic share rule (with an occupancy hold of stalled channels in build B),
  a changed-channel queue with repeats, a calendar sweep, and release of idle
  credit. Credit state is updated by event slots read and written by channel.
  Packets left open by an initialization or by a record lost to the credit
  check are closed with TLAST and TUSER[1] without taking a cell, and the
  output arbiter acts on the class of each channel's next beat.
- Record packing into 52-byte payloads, CRC-32 in two stages, 256-flit (A) or
  512-entry, 511-flit (B) replay buffer, acknowledge and NAK carrying the next
  expected sequence, replay and NAK timers, replay limit escalating to retrain,
  and a resume that sends the peer's expected flit first.
- Lanes: striping at x8, x4 and x2, alignment markers every 4,096 flits,
  lane identification including reversal, deskew of 16 words, training with an
  initialization handshake, and retrain that keeps protocol state.
- Build B sideband: 64-bit frames with CRC-8, Gray-coded acknowledge, NAK by
  handshake, credit updates through an asynchronous FIFO, training frames, and
  independent resets of the core and sideband domains of each top.
- APB4 registers with 18 link counters, per-channel packet and byte
  statistics for all 256 channels in two-level counters, an error log and an
  interrupt. Large register files map to ASAP7 fakeregfile macros and RAMs to
  fakeram macros.

## Build and test

The test command, also run by CI (`.ci/run`), is

```
make lint && make -j4 JOBS=2 coverage && make -j3 -O elab mutants formal
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `mc_top_duplex`, `mc_top_tx` and `mc_top_rx`, at full size and at `CFG_REDUCED` through their wrappers in `syn/reduced`, and a check that every row of the mutant table still names its line |
| `make test` | Every unit testbench in `dv/unit/`, every build A test in `dv/tests/top_tests.txt` and every build B test in `dv/tests/top_tests_b.txt`, on fixed seeds, assertions on |
| `make elab` | Yosys reads each of the three tops and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | The one-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy of `rtl/` against its unit test |
| `make formal` | SymbiYosys proofs of `mc_txcred` and `mc_replay` at reduced size in `dv/formal/` |
| `make coverage` | The `make test` suite built with line, branch and user coverage in `build/cov`, then `make coverage_report`; exits with the test status, or fails when the report fails |
| `make coverage_report` | Sums the coverage data of the passing runs of a build folder per source line of `rtl/`, applies `dv/coverage_exclude.txt` (every entry with a reason) and fails under 90% of lines or branches, on a cover point never hit, or on missing or unreadable data |
| `make cputime` | Lists the CPU seconds that the last `make coverage`, `make mutants`, `make formal`, `make lint` and `make elab` of a build folder recorded per build, run, mutant and proof, summed by kind, and fails on a missing or unreadable time |
| `make model` | The four rumur protocol models in `dv/model/`: credit check, credit delivery, link and build B sideband (outside CI) |
| `make synth SYN_TOP=<module>` | OpenROAD flow synthesis on ASAP7 at 333 MHz (outside CI); a wrapper name of `syn/reduced` (`mc_top_duplex_reduced`) gives the reduced configuration |
| `make pnr SYN_TOP=<module> SYN_UNIT=<unit>` | OpenROAD flow layout of one unit on ASAP7 at 333 MHz, then `syn/pnr_report.py` prints cells, area, utilization, setup and hold slack at the slow and the fast corner, DRC count and unrouted nets, and fails on a missing report or any violation (outside CI) |
| `make gatex SYN_TOP=<module>` | Reset from X in Icarus on the netlist of `make synth`, every control output known afterwards (outside CI) |
| `make gatecells` | Compares the two-state cell models that `dv/gate/cell_models.py` generates from the ASAP7 Liberty files with the PDK's Verilog models in Icarus (outside CI) |
| `make gatesim` | The build A top-level testbench in Verilator on two instances of the `mc_top_duplex_reduced` netlist, or with `GSIM_BUILD=b` the build B testbench on the `mc_top_tx_reduced` and `mc_top_rx_reduced` netlists, or on RTL with `GSIM_RTL=1`, tests of `GSIM_TESTS` (outside CI) |
| `make gatertl SYN_TOP=<module>` | Compares a unit netlist with the cells written out as their models (as `make gatesim` builds it) against the same netlist on the cell models, cycle by cycle (outside CI) |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, rumur (Debian
package), SymbiYosys, the OpenROAD flow with the ASAP7 platform, Icarus
Verilog for `make gatex`, zlib (`zlib1g-dev`) for the CRC check in the
testbenches, and ccache (Debian package) for the mutant builds.

## Measured results

The figures below were measured at x8 with 96 cycles of lane delay each way
(a 192-cycle round trip in build A), seed 1 unless stated, by the tests that
`make test` runs. Build B's stall target is its own round trip plus 32 cycles,
as the Build B chapter of the specification defines it.

| Figure | Target | Build A | Test | Build B | Test |
|---|---|---|---|---|---|
| TVALID to last lane word, 64-byte latency packet, idle link | 8 cycles | 8 | top.latency_idle | 8 | top_b.latency_idle |
| First lane word to TLAST, same packet, zero skew | 12 cycles | 12 | top.latency_idle | 12 | top_b.latency_idle |
| Extra wait behind saturating bulk, over either of the two figures above, in each direction | 2 cycles | 2 | top.latency_bulk | 2 | top_b.latency_bulk |
| Freed cell to credit in a header, 8 channels pending | 12 cycles | 6 | top.credit_return | 121 at the sideband pins (bound 181) | top_b.return_times |
| Same, right after a NAK | 12 cycles | 6 | top.credit_return | 133 at the sideband pins (bound 181) | top_b.credit_after_nak |
| Corrupted-flit stall | round trip + 32 | 213 (target 224) | top.crc_stall | 158 (target 189) | top_b.crc_stall |
| Payload, 256-byte packets, 32 bulk channels, each way | 92% | 94.1% | top.throughput | 94.1% | top_b.throughput |
| Same, after one channel ran alone and went idle | 92% | 94.1% | top.throughput_after_burst | 94.1% | top_b.throughput_after_burst |
| Same, one channel alone | 92% | 94.1% | top.throughput_one | 94.1% | top_b.throughput_one |
| Same, two stalled consumers (345 cells each in A, 20 in B) | 92% | 94.0% | top.throughput_stalled | 94.1% | top_b.throughput_stalled |

Degraded widths are measured without a target (the requirements state x8
targets only): 94.1% of the x4 and x2 payload capacity, and transmit latency
of 13 and 25 cycles (`top.throughput_x4`, `top.throughput_x2`,
`top.latency_x4`, `top.latency_x2`). The Top-Level Testbench chapter has the rest.

Coverage of the whole suite (`make coverage`, 259 passing runs, revision
51402b1) is 99.6% of the RTL's lines (2,475 of 2,484) and 99.1% of its
branches (1,149 of 1,160), with every one of the 22 cover points hit. The
Top-Level Testbench chapter, section 4.2, lists the missed lines of an
earlier revision.

Synthesis on ASAP7 at the slow corner before placement (`make synth
SYN_TOP=<module>`, per-module ABC for the large units and the tops) meets
333 MHz on the three full-size tops of revision 0e7334c, with no failing
endpoint: mc_top_duplex with 1,436,852 cells and +176.4 ps worst slack,
mc_top_tx with 630,192 cells and +136.7 ps, and mc_top_rx with 959,149
cells and +221.3 ps. The unit run of mc_rxbuf on revision 49938fe (`make
synth SYN_TOP=mc_rxbuf SYN_UNIT=rxbuf`) keeps +532.9 ps register to
register.

Unit layout (`make pnr`) routes mc_sbfc_rx, mc_sbfc_tx, mc_crc32,
mc_pack_framer, mc_rxchk, mc_replay, mc_train_fsm, mc_train_disc,
mc_lane_tx, mc_lane_rx, mc_train_send and mc_link_phy_tx at full size, and
mc_txcred and mc_sched at `CFG_REDUCED` (`SYN_TOP=mc_txcred_reduced` and
`mc_sched_reduced`, wrappers in `syn/reduced`), each unit on its own, with no
DRC violation or unrouted net, positive setup slack at the slow corner and
positive hold slack at the fast corner. mc_sbfc_rx, mc_sbfc_tx, mc_crc32,
mc_rxchk, mc_train_fsm, mc_train_disc, mc_link_phy_tx, mc_txcred_reduced and
mc_sched_reduced were laid out on this release and also have positive hold
slack at the slow corner and positive setup slack at the fast corner; the
other units were not checked at those two. `CFG_REDUCED` cuts only the
channel count (16), so the buffers keep their macros. The netlist of the
reduced mc_top_duplex, synthesized on an earlier release, passes six
top-level tests of two instances in Verilator (`make gatesim`), the reduced
build B netlists of ae501ae pass latency_idle and reg_after_reset joined
through the lane model and the sideband, and all three leave reset from X
with every control output known in Icarus (`make gatex`). The Implementation
Notes have the figures and the revision each run used.

## Known issues

- Layout has not closed on every unit, and no top has been laid out.
  mc_csr and mc_credgen at `CFG_REDUCED` and mc_pack at full size (49,289
  cells) were stopped in detailed routing in both their attempts. mc_txbuf at `CFG_REDUCED` (41,772
  cells) was not laid out, mc_rxbuf at `CFG_REDUCED` is 133,460 cells because
  most of it does not scale with the channel count, and mc_train_receive,
  mc_link_phy_rx and the tops have not been laid out.
- The gate-level check from X (`make gatex`) passes on the three reduced
  tops but has not been run on a full-size top, because the Icarus compile
  of mc_top_rx ran out of memory at 7.2 GiB. The build B netlist test runs
  latency_idle and reg_after_reset only, because the tests that send on
  channels above 15 cannot run on the reduced tops. In the netlist tests of
  `make gatesim` the flip-flops inside the netlist library may start at zero
  rather than at random values.
- While active, the lanes are not realigned on markers. They are aligned once
  in discovery, markers check that alignment, and repeated marker errors force
  a retrain that realigns.
- A flit held in mc_replay's output register while the lanes stall is not
  withdrawn if an acknowledge releases it in that time, so it is sent once
  more and the receiver discards it as a duplicate (Replay chapter).
- The 24-cycle bound on new data after a go-back in mc_replay is a target, not
  a proved figure, and does not hold when the lanes stall for long without an
  acknowledge (Formal Proofs chapter). The go-back bound is proved to depth 16.
- The rumur models run at reduced sizes that leave out some behaviour: the
  credit models hold two channels, the receive check at three cells and the
  delivery of limits with the build A rules only and without timing, and the
  sideband model covers message order only, without credit values, core
  resets or timing (Credit Pipeline Model and Build B Sideband Model
  chapters). `make model` passes all four models; the credit check model
  (`mc_credit`, 893,662 states with the discard rule) took 253 s and 284 s on
  a loaded machine and 537 s under a heavier load, where its 300 s limit
  would stop it.
- After a reset of either of its domains, mc_sbfc_tx leaves its frame slots
  empty until the training body has crossed (Build B Sideband chapter,
  section 3.2). At the top level a sideband-only reset of mc_top_rx never
  enters that wait, so the rule is exercised there only by core resets of
  mc_top_rx and directly by `unit.sbfc`
  (`top_b.sb_reset_no_retrain.window` in `dv/tests/known_issues.txt`).
- With 64 stalled consumers each way, the 32 bulk channels of build A reach
  33.5% of payload capacity against the 35.4% that 90% of their share-rule
  credit window allows (`top.stalled_64`; 34.2% before the staging
  reservations were made physical). With 2 and 8 stalled consumers, and in
  build B, the figure is met.
- After the peer sends a record beyond its credit inside an open packet, the
  abort entry and the record kept beside it fill the receive buffer's record
  FIFO while the next flits end two records each, so mc_rxbuf refuses one
  good flit for room and the peer goes back about 200 flits
  (`top.overrun_peer`). Link Protocol 4.1 allows the refusal, and it follows
  only a credit overrun by the peer.
- A second beat that an empty channel sent on its credit just before an
  initialization waits at `s_axis_tready` until credit returns after the link
  comes up (Staging Buffer chapter, section 5.2).
- The replay counter (COUNT[7]) can miss a go-back whose target equals the
  next sequence while that flit is already on the wire and is sent again
  (`top.stats_compare` seed 3: 10 counted, 11 go-backs on the wire). The
  test stops at that check, so the rest of the seed 3 run is not checked.
- A core reset alone still clears the sideband half of each build B
  crossing asynchronously. A sideband reset alone reaches the core half at a
  core clock edge.
- The build B sideband checks fail a NAK with the wrong sequence only after a
  flit with a bit error; a refusal NAK on a clean link is counted but fails no
  test. `top.reinit_stalled_release` sends no release record, so a release
  across a reset is not exercised.

- bash .ci/run passed on revision 51402b1 in 27.1 minutes and 10,032 s of
  CPU (`make cputime`) on 8 cores: 259 runs passed with 2 listed known
  failures, and 56 mutants were killed. Pinned to 2 cores (`taskset -c
  0,1`), the same code (revision 969baeb) passed in 94.8 minutes, over the
  aim of 75 minutes and inside CI's 120-minute limit.

`dv/tests/known_issues.txt` lists the failing tests and weaknesses that CI
reports without failing.
