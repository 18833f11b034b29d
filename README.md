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
  (`TX_SHARE_SHIFT`), so channels without credit cannot fill it, and a RAM
  bypass for an empty, credited channel.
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

Coverage of the whole suite (`make coverage`, 234 passing runs, revision
72b4e54) is 99.6% of the RTL's lines (2,520 of 2,529) and 99.0% of its
branches (1,192 of 1,204), with every one of the 22 cover points hit. The
Top-Level Testbench chapter, section 4.2, lists the missed lines of an
earlier revision.

Synthesis on ASAP7 at the slow corner before placement (`make synth
SYN_TOP=<module>`, per-module ABC for the large units and the tops) does not
meet 333 MHz on the full-size mc_top_duplex of revision b244f42: 1,438,965
cells, failing by 33.7 ps at 735 endpoints, all in mc_rxbuf (known issues).
mc_top_tx (615,222 cells, +369.4 ps) and mc_top_rx (887,754 cells,
+161.0 ps) met on revision ae501ae and have not been synthesized since. The
unit run of mc_rxbuf on b244f42 (`make synth SYN_TOP=mc_rxbuf
SYN_UNIT=rxbuf`) meets with +264.6 ps register to register.

Unit layout (`make pnr`) routes mc_sbfc_rx, mc_sbfc_tx, mc_crc32,
mc_pack_framer, mc_rxchk, mc_replay, mc_train_fsm, mc_train_disc,
mc_lane_tx, mc_lane_rx, mc_train_send and mc_link_phy_tx at full size, and mc_txcred and mc_sched at `CFG_REDUCED`
(`SYN_TOP=mc_txcred_reduced` and `mc_sched_reduced`, wrappers in
`syn/reduced`), each unit on its own, with no DRC violation or unrouted net,
positive setup slack at the slow corner and positive hold slack at the fast
corner. mc_sbfc_rx, mc_sbfc_tx, mc_crc32, mc_rxchk, mc_train_fsm,
mc_train_disc and mc_txcred_reduced were laid out again on this release and
also have positive hold slack at the slow corner and positive setup slack at
the fast corner; the other units were not checked at those two. `CFG_REDUCED` cuts only the channel count (16), so the buffers keep
their macros. The netlist of the reduced mc_top_duplex, synthesized on an
earlier release, passes six top-level tests of two instances in Verilator
(`make gatesim`), the reduced build B netlists of ae501ae pass latency_idle
and reg_after_reset joined through the lane model and the sideband, and all
three leave reset from X with every control output known in Icarus
(`make gatex`). The Implementation Notes have the figures and the
revision each run used.

## Known issues

- mc_top_duplex fails 333 MHz before placement by 33.7 ps (`make synth
  SYN_TOP=mc_top_duplex`, revision b244f42). The worst path, 60 cells, runs
  from the record register of mc_rxbuf_parse through the credit check and the
  record FIFO count into the record FIFO entries. The unit run of the same
  RTL met with +264.6 ps, under the 300 ps aimed for. The RTL has not been
  restructured yet. No top has been laid out.
- With 255 (or 192) channels without credit and a source that presents a
  beat on the tx_chan_ready bit of the cycle before, the beat takes the last
  free staging cells, s_axis_tready stays low and a credited, empty channel
  never enters (`top.chan_wedge`, `top.chan_wedge_192`, `top_b.chan_wedge`).
  This is a hang, so the release criterion is not met. A guard of shared
  cells for empty channels mended the unit case but cost `top.stalled_8`
  its figure and was not kept.
- Records that take no cell (orphan tails after an initialization, and two
  release records in one payload) leave the receive buffer's record FIFO
  slower than the format lets them arrive, so mc_rxbuf refuses good flits on
  a clean link and each refusal costs a go-back (`unit.rxbuf.orphan_stream`,
  `unit.rxbuf.release_stream`, `top.orphan_tails`, `top_b.orphan_tails`, and
  the NAKs after a core reset of mc_top_rx in `top_b.reset_rx_core`). A
  discard queue that mended it lengthened the receive buffer's worst path and
  made `top.reinit_sweep` seed 1 hang, so it was not kept.
- Layout has not closed on every unit. mc_csr and mc_credgen at
  `CFG_REDUCED` and mc_pack at full size (49,289 cells) were stopped in
  detailed routing in both their attempts. mc_txbuf at `CFG_REDUCED` (41,772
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
  sideband model covers message order only,
  without credit values, core resets or timing (Credit Pipeline Model and
  Build B Sideband Model chapters).
- After a reset of either of its domains, mc_sbfc_tx leaves its frame slots
  empty until the training body has crossed (Build B Sideband chapter,
  section 3.2). At the top level a sideband-only reset of mc_top_rx never enters that
  wait, because the body crosses about four sideband cycles before the first
  frame is chosen, so the rule is exercised there only by core resets of
  mc_top_rx and directly by `unit.sbfc`
  (`top_b.sb_reset_no_retrain.window` in `dv/tests/known_issues.txt`).
- With 64 stalled consumers each way, the 32 bulk channels of build A reach
  34.2% of payload capacity against the 35.4% that 90% of their share-rule
  credit window allows (`top.stalled_64`), the best of two attempts. With 2
  and 8 stalled consumers, and in build B, the figure is met. In the second
  attempt, which was not kept, the staging buffer held the bulk channels
  back while they still had credit.
- In round 3 of `top.reinit_sweep` seed 2 (a second reset of A inside B's
  sweep, B's consumers stalled until B's second epoch), no packet is accepted
  or delivered for 100,000 cycles after the link comes up. A wire trace shows
  both directions sending only idle flits with every flit acknowledged and no
  NAK, so it is neither a refusal nor a replay stall. Whether the design or
  the test's stall release holds the traffic was not determined, so the
  release criterion of no known hang is not met.
- `make model` passes the credit check model (`mc_credit`, 744,644 states)
  in 188 s and 218 s on a loaded machine, and the link model in 215 s, inside
  the 300 s limit of each model but with little margin.
- The build B sideband checks miss a NAK sent one flit behind the expected
  flit (a deliberate test bug on a copy).
- The seen bit of mc_train_receive's training words can rise on alignment
  that finished on the peer's exchange words, while Link Protocol 6.1 and
  the link model set it only on a peer training word. A fault needs every
  first training word of a round lost.
- A core reset alone still clears the sideband half of each build B
  crossing asynchronously. A sideband reset alone now reaches the core half
  at a core clock edge.
- The receive latency samples take one cycle off for a marker column seen
  after the packet's last lane word, which is looser than the Overview's
  rule. No worst figure changed. After a core reset of mc_top_rx
  alone, mc_top_rx NAKs flits that arrived without a bit error
  (`reset_rx_core`), for a reason not found.
- bash .ci/run passed in 36.5 minutes and 14,328 s of CPU (`make cputime`)
  on 8 cores (revision 72b4e54, 250 runs and 50 mutants), on a machine with
  no other long run. The 2-core aim of 75 minutes is unmeasured for this
  revision: the last quiet 2-core run, of 6aa505b, was stopped after 60
  minutes with 121 of its 217 coverage runs done.

`dv/tests/known_issues.txt` lists the failing tests and weaknesses that CI
reports without failing.
