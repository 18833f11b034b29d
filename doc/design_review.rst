===============================
Maratea-C2C Design Review Table
===============================

1. Findings on the Plan
=======================

The architecture plan was reviewed before design work by reviewers who worked
concrete cases through it, and later changes to the credit rules were
reviewed the same way (rows L1 and L2). The table below keeps each failing case, its
severity, the fix now in the design, and the test or run that covers it. Test
names are those of ``make test`` (``unit.<unit>`` for a unit testbench,
``top.<test>`` for a top-level test of two joined instances) and of
``make model``.

==== ====================================== ======== ========================================== ==========================================
No.  Failing case                           Severity Fix                                        Test or run
==== ====================================== ======== ========================================== ==========================================
1    An initial acknowledge of zero read    High     Acknowledge and NAK carry the next         top.crc_first, top.crc_wrap,
     as "last accepted" releases flit 0              expected sequence E. A value v is valid    unit.replay, model mc_link
     while it is still on the wire                   when (v - A) mod 1024 is at most
                                                     (N - A) mod 1024
2    Two growth events in one cycle         High     All credit events of a cycle are combined  unit.credgen (two receives at pool_free
     overdraw the pool and pool_free wraps           in one stage and growth never exceeds      0, 1 and 2), top.pool_exhaust, model
                                                     pool_free, checked by an assertion         mc_credit
3    Build B samples a binary acknowledge   High     Gray-coded acknowledge, NAK as a           top_b.ack_crossing (seeds 1 to 5,
     through a plain synchronizer                    handshaked event, window check at the      sideband clock at several phases and
                                                     transmitter                                frequencies), top_b.random_traffic,
                                                                                                model mc_sideband
4    After a one-sided reset the survivor   High     The survivor keeps T, sets R to zero, F    unit.credgen (initialization phase),
     re-advertises cells it still holds              to minus the occupied cells and L to F+T   top.reset_stalled
5    A lost exchange message leaves one     High     Initialization is a request and            model mc_link (one-way loss),
     side initialized and the other resumed          acknowledge handshake, and neither side    unit.train (exchange words lost in each
                                                     goes active until all are acknowledged     direction), top.lane_kill
6    Idle and stalled channels hold pool    High     Share rule on borrowed cells and release   top.throughput_after_burst (94.1%),
     credit, and later channels miss 92%             of surplus credit by idle channels         top.throughput_stalled (94.0%),
                                                                                                top.throughput_one (one channel,
                                                                                                94.1%)
7    A latency packet overtakes bulk        High     A channel with bulk records granted but    unit.sched, unit.pack, top.mixed_class
     records of its own channel                      not packed has its latency bit and its
                                                     bypass masked
8    A change of limit in the cycle its     Medium   The channel is queued again                unit.credgen (frees on the pop cycle),
     queue entry is taken is lost                                                               model mc_credit_queue
9    Write priority in the banked buffers   High     Reads first, grant registered a cycle      unit.rxbuf (sustained rate),
     starves the readers                             ahead, writes to banks not being read      unit.txbuf, top.throughput
10   Per-channel statistics need more RAM   Medium   Two-level counters                         unit.stats (worst-rate channel, reads
     port cycles than a single-port RAM has                                                     meeting flushes, clears meeting
                                                                                                increments), unit.csr,
                                                                                                top.stats_compare and
                                                                                                top_b.stats_compare (every counter
                                                                                                of every channel against the model,
                                                                                                reads and clears during traffic)
11   The one-cycle pick with credit         Medium   Per-channel registers updated in parallel  make synth SYN_TOP=mc_sched meets
     consumed at the grant cannot close at           from the one-hot grant                     3.0 ns register to register (655.8 ps)
     3.0 ns                                                                                     and fails from the link port (-775.1 ps)
12   The corrupted-flit stall of build B    Medium   Each build measured against its own round  top.crc_stall for build A (213
     cannot fit the build A budget                   trip                                       cycles), top_b.crc_stall for build B
13   The credit bound breaks during the     Medium   One calendar slot in every second header   unit.credgen (boosted sweep),
     calendar sweep after a NAK                      during the sweep                           top.credit_return,
                                                                                                top.nak_last_credit_repeat
14   Replays after CRC errors on idle       Low      Only a replay that resends a flit counts   unit.replay, top.idle_errors,
     flits force a retrain                                                                      top.header_errors
15   A full build B window makes an idle    Low      Build B window of 511 flits with 512       top_b.window_full, unit.replay (CFG_B
     flit's sequence look like a duplicate           entries                                    window with no acknowledge)
==== ====================================== ======== ========================================== ==========================================

2. Findings of the Second Review
================================

A second reading of the plan and the requirements raised the cases below. The
table below gives each case with its outcome in this release.

==== ====================================== ======== ========================================== ==========================================
No.  Failing case                           Severity Fix                                        Test or run
==== ====================================== ======== ========================================== ==========================================
S1   User data that looks like a marker or  High     Markers are removed only at their counted  unit.lane (flits that carry marker and
     training word is removed or forces a            position. Training words carry type 0xF,   training words at every lane),
     retrain on every replay                         which no valid header has, and count only  top.train_type, top.marker_errors
                                                     when every active lane carries one
S2   Initialization leaves old records      High     link.init flushes the packer queues, the   unit.pack, unit.rxbuf, top.reset_mid_a,
     and credits in the pipelines                    grants in flight and the partial record    top.reset_mid_b, top_b.tx_reset_held
                                                     of the receive buffer                      (sideband credit FIFO flush), model
                                                                                                mc_sideband (epoch of the credit FIFO)
S3   The different-bank rule deadlocks the  High     Consecutive cells may share a bank when    unit.rxbuf (255 stalled channels and one
     receive buffer when consumers stall             no other bank has a free cell, and the     ready channel), unit.txbuf (small
                                                     reader then takes two cycles               configurations)
S4   A quota alone lets uncredited          High     Two reserved staging cells per channel     unit.txbuf
     channels fill the staging buffer                plus a per-channel cap on the shared cells
S5   The first sideband frame after a       High     Rule in the specification: no normal       unit.sbfc (assertion a_normal_ready),
     sideband-only reset acknowledges                frame until the acknowledge synchronizer   top_b.rx_sb_reset_crc,
     flits never received                            and the credit FIFO hold real values       model mc_sideband (acknowledge part
                                                                                                only)
S6   Repairing a lost credit update takes   Medium   Build A sends every limit from the changed unit.credgen (repeat within 200 cycles),
     longer than the corrupted-flit limit            queue again within 200 cycles. Build B     top.nak_last_credit,
                                                     sends a repeat only in a slot the queue    top_b.sb_errors_no_credit
                                                     leaves empty, so its lost updates wait for
                                                     the calendar (2,048 frames at most)
S7   A training frame built after a         Medium   None in the specification. The body        top_b.sb_reset_no_retrain (seeds 1 to 3,
     sideband reset of mc_top_rx, before             handshake restarts with the crossing and   124.9 and 125.1 MHz, 40 resets of 1 to
     the body has crossed again, carries a           completes before the first frame body is   20 sideband cycles each), model
     zero body and retrains mc_top_tx                chosen, by a margin of a few cycles        mc_sideband (cover of the zero body)
L1   A peer record that needs a third or    High     mc_credgen exports the unused credit U and unit.rxbuf (overrun phase),
     fourth credit of its channel in two             mc_rxbuf subtracts the receives and        top.overrun_peer
     cycles, or follows a release of its             releases that U does not show yet, so the
     channel, is stored beyond the limit             check is exact
L2   A release still in the record FIFO of  High     A release raises its event in the cycle of unit.rxbuf (stale release phase,
     mc_rxbuf at link.init is applied in             its check and never waits in the record    initializations after a sweep),
     the new epoch, and the exact check              FIFO, and the pulse empties the parse      top.reinit_stalled_release, model
     then drops legal records                        register, so no release of the old epoch   mc_credit
                                                     reaches mc_credgen after it
L3   The marker beat that closes an open    High     An aborted packet is closed without a      unit.rxbuf (marker_hold, initialization,
     packet after link.init takes a cell             cell: a waiting first cell becomes an      second initialization and lost record
     that no credit covers, so with full             aborted one-cell beat, the last beat not   phases), assertion a_cells_within_buffer,
     windows a ready channel waits behind            yet picked carries the abort, and any      model mc_credit (MARKER_CELL 1 fails
     a stalled one. A record dropped from            other channel gets a flag beat. A dropped  after 11,051 states)
     an open packet leaves a hole that the           data record closes its open packet the
     consumer takes as good                          same way
T1   Channels without credit fill the       High     Admission under a dynamic share of the     unit.txbuf (stalled fill, 2, 8 and 64
     shared staging cells, and a beat of             free shared cells (TX_SHARE_SHIFT),        channels never granted, with a source on
     theirs sent on the bit of the cycle             compared after two beats, and placement    the bit of the cycle before),
     before waits at the port, so channels           that checks only the quota with one beat   top.throughput_stalled,
     with credit carry nothing                       of slack                                   top_b.throughput_stalled
T2   A beat sent on the tx_chan_ready bit   High     Placement checks the shared space exactly, unit.txbuf (credit_wedge with 255 and 192
     of the cycle before takes the last              a channel is ready only with room for its  channels, reservation check in every
     free cells, which are the reservations          beat and one more unseen beat, and an      cycle), top.chan_wedge,
     of empty channels, and with 255                 empty channel with credit for a full beat  top.chan_wedge_192, top_b.chan_wedge
     channels without credit s_tready stays          is ready whatever the shared space, its
     low, so a credited empty channel never          second beat waiting only for its own cells
     enters
L4   After a retrain that keeps lock,       High     Exchange words are taken, and Exchange     unit.train (retrain while the peer's last
     discovery completes on the peer's               entered on one, only after a peer training exchange words are on the lanes, second
     trailing exchange words of the round            word of the round, and seen is sent only   request after the peer's first flit, seen
     before, so one request costs two                after such a word                          against peer training words), unit.trainb
     retrains and in build B the two ends                                                       (input replay, retrain after lock loss,
     can retrain each other for ever                                                            seen of the receiving end),
                                                                                                top.retrain_twice, top_b.handshake_loop,
                                                                                                model mc_link (cover of a stale exchange
                                                                                                word, seen fault copy)
L5   Orphan tails after an initialization,  Medium   A discard raises a receive marked          unit.rxbuf (orphan_stream, release_stream,
     or two release records in a payload,            discarded that mc_credgen applies as a     release_pair), unit.credgen (discard),
     leave the record FIFO slower than they          receive and a free at once, a release      unit.pack (release stream),
     arrive, so good flits are refused and           raises its event at its check, a payload   top.orphan_tails, top_b.orphan_tails,
     replayed on a clean link                        carries at most one release, and the       top.release_burst, top_b.release_burst,
                                                     record FIFO holds only cells and aborts    model mc_credit
T3   RELEASE_IDLE written to zero leaves    Low      The scan and the offer require release on, unit.txcred (release off at full size)
     channels already idle releasing credit          a copy of the epoch's nonzero length
S8   A sideband reset alone clears the core High     The core half takes the sideband reset     unit.sbfc (18 sideband resets between core
     half of each crossing in mid-cycle,             through a synchronizer on the core clock   clock edges)
     which can mix two frames after their            and enters reset at a clock edge
     CRC check or drop a NAK or credit take
     under core registers
T4   With RELEASE_FLOOR written below 2, a  Medium   mc_txcred releases only above a floor of   unit.txcred (release at floors 0 and 1,
     release can take the credit that made           max(RELEASE_FLOOR, 2), so the credit of    every release leaves the floor)
     an empty channel ready before its               one full beat stays until the channel
     first beat is staged, and its second            sends
     beat then holds s_tready for every
     channel
L6   A trailing exchange word of the peer's Medium   Seen is read from training words alone,    unit.train (exchange words with seen set,
     previous round with seen set moves a            and the build B transmitting end takes     retrain with the peer's last exchange
     side whose discovery completes on it            only kind 0 as a training frame, so a      words on the lanes), unit.trainb (the same
     to Exchange before a peer training              reserved kind marks nothing                at the receiving end, reserved frame kinds
     word of the new round                                                                      at the transmitting end),
                                                                                                top.retrain_seen_exchange,
                                                                                                top_b.retrain_seen_exchange
==== ====================================== ======== ========================================== ==========================================
