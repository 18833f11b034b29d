// =============================================================================
// tb_sb_monitor.svh : sideband acknowledge and credit checks against the lanes
// =============================================================================

// CRC-8 of a frame, polynomial 0x07, zero preset, no reflection, seven bytes
// from byte 0, each taken most significant bit first
function automatic bit [7:0] tb_sb_crc8(bit [55:0] body);
  bit [7:0] crc = 8'h00;
  for (int k = 0; k < 7; k++) begin
    crc ^= body[8*k+:8];
    repeat (8) crc = crc[7] ? {crc[6:0], 1'b0} ^ 8'h07 : {crc[6:0], 1'b0};
  end
  return crc;
endfunction

function automatic bit tb_sb_frame_good(bit [63:0] frame);
  return tb_sb_crc8(frame[55:0]) == frame[63:56] && frame[3:0] inside {4'h1, 4'h2, 4'h3, 4'h8};
endfunction

// =============================================================================
// Frame assembly at one end of the wires
// =============================================================================

// Edge k of a frame carries bits 4k+3:4k. A frame of 16 edges counts only
// when the next rising edge carries a sync, because the head of a frame cut
// by a framer reset is padded with zeros and its CRC-8 can still match.
class tb_sb_assembler;
  int              edge_index = -1;
  bit [63:0]       bits;
  longint unsigned cut;

  function bit edge_in(bit rising, bit sync, bit [SbWires-1:0] data, output bit [63:0] frame);
    bit done = 0;
    frame = '0;
    if (edge_index == 16) begin
      edge_index = -1;
      if (rising && sync) begin
        frame = bits;
        done  = 1;
      end else begin
        cut++;
      end
    end
    if (rising && sync) begin
      if (edge_index >= 0) cut++;
      edge_index = 0;
      bits = '0;
    end else if (edge_index < 0) begin
      return done;
    end else if (rising != (edge_index % 2 == 0)) begin
      edge_index = -1;
      cut++;
      return done;
    end
    bits[4*edge_index+:4] = data;
    edge_index++;
    return done;
  endfunction
endclass

// =============================================================================
// Checker
// =============================================================================

class tb_sb_checker extends tb_wire_tap;
  // Signed, so that differences of counts compare as signed values
  localparam longint      Window     = CFG_B.replay_window;
  localparam longint      RxCells    = CFG_B.rx_cells;
  localparam int unsigned History    = 4096;
  localparam int unsigned SeqRing    = 1024;
  localparam int unsigned LaneDepth  = 512;

  // Cycles from a flit's last lane word at mc_top_rx to the decision of
  // mc_rxchk, and the error-free time before a bad flit after which no older
  // NAK can still be outstanding (NAK timer of 512 cycles and its crossing)
  localparam longint      RxchkCycles = 6;
  localparam longint      NakQuiet    = 1024;

  tb_wire_monitor  mon;
  tb_lane_model    lane;
  tb_axis_sink     sink;
  int unsigned     wire_cycles;
  bit              trace;

  tb_sb_assembler  sent_frames = new();
  tb_sb_assembler  seen_frames = new();

  // ===========================================================================
  // State at mc_top_rx, from the frames as sent
  // ===========================================================================

  int unsigned     rx_epoch;
  bit              rx_init_owed = 1;
  bit              rx_lost = 1;
  int unsigned     pair_epoch;
  bit [CredW-1:0]  adv_limit[256];
  longint          adv_abs[256];
  bit              adv_seen[256];
  longint          held_cells[256];
  longint          freed[256];
  longint          window_sum;
  bit              ack_valid;
  longint          last_ack_abs;

  // ===========================================================================
  // State at mc_top_tx, from the good frames as received
  // ===========================================================================

  bit              init_pending = 1;
  bit              holding = 1;
  bit [63:0]       held_frames[$];
  bit              exp_valid;
  bit [SeqW-1:0]   last_exp;
  bit [CredW-1:0]  tx_limit[256];
  longint          tx_limit_abs[256];
  longint          used_abs[256];
  longint          good_ack_abs;

  // ===========================================================================
  // Flits in order at mc_top_rx, from the lanes
  // ===========================================================================

  longint          good_cycle[SeqRing];
  longint          good_abs[SeqRing];
  longint          hit_arrival[SeqRing];
  longint          error_before[SeqRing];
  longint          last_error_arrival = -NakQuiet;
  longint          in_order;
  bit              column_hit;
  longint unsigned prev_flits;
  longint unsigned prev_data;
  longint unsigned prev_replayed;
  longint unsigned prev_beats;
  longint          last_data_abs = -1;
  bit              last_was_replay;
  longint          hist_in_order[History];
  int unsigned     hist_epoch[History];

  // ===========================================================================
  // Counts
  // ===========================================================================

  longint unsigned frames_sent;
  longint unsigned frames_seen;
  longint unsigned frames_dropped;
  longint unsigned limits_checked;
  longint unsigned buffer_checks;
  longint          buffer_peak;
  longint unsigned acks_checked;
  longint unsigned naks_checked;
  longint unsigned naks_exact;
  longint unsigned records_checked;
  longint unsigned window_checks;
  longint unsigned go_backs_checked;
  longint unsigned dropped_while_checking;

  function new();
    foreach (good_abs[i]) good_abs[i] = -1;
    foreach (hit_arrival[i]) hit_arrival[i] = -1;
    foreach (hist_epoch[i]) hist_epoch[i] = '1;
  endfunction

  // ===========================================================================
  // Pins
  // ===========================================================================

  function void sent_edge(bit rising, bit sync, bit [SbWires-1:0] data);
    bit [63:0] frame;
    if (sent_frames.edge_in(rising, sync, data, frame)) sent_frame(frame);
  endfunction

  // The deframer of mc_top_tx waits for the next sync after its own reset
  function void seen_edge(bit rising, bit sync, bit [SbWires-1:0] data, bit in_reset);
    bit [63:0] frame;
    if (in_reset) begin
      seen_frames.edge_index = -1;
      return;
    end
    if (seen_frames.edge_in(rising, sync, data, frame)) seen_frame(frame);
  endfunction

  function void core_reset(bit at_tx);
    init_pending = 1;
    if (at_tx) holding = 1;
    else rx_lost = 1;
    if (trace) $display("[%0d] sideband checks: core reset of %s", tb_cycle,
                        at_tx ? "mc_top_tx" : "mc_top_rx");
  endfunction

  // ===========================================================================
  // Frames as sent by mc_top_rx
  // ===========================================================================

  function void sent_frame(bit [63:0] frame);
    frames_sent++;
    if (!tb_sb_frame_good(frame))
      tb_fail($sformatf("sideband: mc_top_rx sent frame %h with a bad CRC-8 or type", frame));
    if (frame[3:0] == 4'h8) begin
      if (frame[55:28] != '0)
        tb_fail($sformatf("sideband: reserved bits of training frame %h set", frame));
      // An exchange frame with req or grant shows that mc_top_rx initializes
      if (frame[5:4] == 2'd1 && (frame[15] || frame[16])) rx_init_owed = 1;
      return;
    end
    if (frame[55]) tb_fail($sformatf("sideband: reserved bit of frame %h set", frame));
    if (rx_init_owed) start_rx_epoch();
    check_ack(frame[14:5], frame[4]);
    if (frame[3:0] != 4'h1) advertised(frame[22:15], frame[34:23]);
    if (frame[3:0] == 4'h3) advertised(frame[42:35], frame[54:43]);
  endfunction

  // Cells held at the initialization stay charged to their channels, unless
  // mc_top_rx itself was reset, which empties its buffer
  function void start_rx_epoch();
    rx_epoch++;
    rx_init_owed = 0;
    pair_epoch   = mon.init_owed || mon.expect_init ? mon.epoch + 1 : mon.epoch;
    ack_valid    = 0;
    window_sum   = 0;
    foreach (adv_seen[c]) begin
      adv_seen[c] = 0;
      freed[c]    = rx_lost ? 0 : -held_cells[c];
    end
    $display("[%0d] sideband checks: epoch %0d of mc_top_rx, paired with lane epoch %0d",
             tb_cycle, rx_epoch, pair_epoch);
  endfunction

  // A channel counts in the window sum from its first limit of the epoch
  function void advertised(bit [ChanW-1:0] chan, bit [CredW-1:0] value);
    bit [CredW-1:0] step;
    limits_checked++;
    if (!adv_seen[chan]) begin
      adv_seen[chan]  = 1;
      adv_limit[chan] = value;
      adv_abs[chan]   = value;
      window_sum += adv_abs[chan] - freed[chan];
    end else begin
      step = value - adv_limit[chan];
      if (step >= 2048)
        tb_fail($sformatf("sideband: chan %0d limit moved back from %0d to %0d", chan,
                          adv_limit[chan], value));
      adv_limit[chan] = value;
      adv_abs[chan] += step;
      window_sum += step;
    end
    buffer_checks++;
    if (window_sum > buffer_peak) buffer_peak = window_sum;
    if (window_sum > RxCells)
      tb_fail($sformatf("sideband: cells held plus advertised and unused reach %0d, buffer %0d (chan %0d limit %0d)",
                        window_sum, RxCells, chan, value));
  endfunction

  function void cells_freed(int unsigned chan, int unsigned count, bit held);
    if (held) held_cells[chan] -= count;
    freed[chan] += count;
    if (adv_seen[chan]) window_sum -= count;
  endfunction

  // A NAK names E of mc_top_rx. After a flit that arrived with a bit error,
  // with no error for NakQuiet cycles before it, E stays at that flit until
  // its replayed copy arrives, and the NAK it raises must name exactly that
  // flit, the first one not received in order.
  function bit nak_is_exact(longint first_missing, longint left);
    int unsigned slot = first_missing % SeqRing;
    if (first_missing >= mon.next_abs || good_abs[slot] != first_missing) return 0;
    if (hit_arrival[slot] < 0 || hit_arrival[slot] + RxchkCycles > left) return 0;
    return hit_arrival[slot] - error_before[slot] >= NakQuiet;
  endfunction

  // The acknowledge is E of mc_top_rx, which never passes the flits that
  // reached it in order and never moves back. A NAK carries the same E.
  function void check_ack(bit [SeqW-1:0] ack, bit nak);
    longint left = tb_cycle - wire_cycles;
    longint back;
    longint ack_abs;
    longint bound;
    if (pair_epoch > mon.epoch) begin
      if (ack != 0)
        tb_fail($sformatf("sideband: acknowledge %0d before the first flit of the epoch", ack));
      acks_checked++;
      return;
    end
    if (pair_epoch < mon.epoch) return;
    back = (mon.next_seq - ack) % 1024;
    if (back > Window)
      tb_fail($sformatf("sideband: acknowledge %0d outside the window of next sequence %0d", ack,
                        mon.next_seq));
    ack_abs = mon.next_abs - back;
    bound   = left >= 0 && hist_epoch[left%History] == mon.epoch ? hist_in_order[left%History] : 0;
    if (ack_abs > bound)
      tb_fail($sformatf("sideband: %s %0d passes flit %0d, the first not received in order",
                        nak ? "NAK" : "acknowledge", ack, bound % 1024));
    if (ack_valid && ack_abs < last_ack_abs)
      tb_fail($sformatf("sideband: acknowledge %0d moved back by %0d", ack, last_ack_abs - ack_abs));
    if (nak && nak_is_exact(bound, left)) begin
      naks_exact++;
      if (ack_abs != bound)
        tb_fail($sformatf("sideband: NAK %0d names flit %0d, but the first flit not received in order is %0d",
                          ack, ack_abs, bound));
    end
    if (nak) naks_checked++;
    last_ack_abs = ack_abs;
    ack_valid    = 1;
    acks_checked++;
  endfunction

  // ===========================================================================
  // Frames as received by mc_top_tx
  // ===========================================================================

  // Frames after a training frame are held while the lanes train or an
  // initialization is owed, and applied when flits start again
  function void seen_frame(bit [63:0] frame);
    frames_seen++;
    if (!tb_sb_frame_good(frame)) begin
      frames_dropped++;
      if (!holding) dropped_while_checking++;
      return;
    end
    if (frame[3:0] == 4'h8) begin
      if (init_pending || !mon.active) begin
        holding = 1;
        held_frames.delete();
      end
      if (frame[5:4] == 2'd1 && !frame[15]) begin
        exp_valid = 1;
        last_exp  = frame[27:18];
        if (!holding) acknowledged(last_exp);
      end
      return;
    end
    if (holding) held_frames.push_back(frame);
    else apply_frame(frame);
  endfunction

  function void apply_frame(bit [63:0] frame);
    acknowledged(frame[14:5]);
    if (frame[3:0] != 4'h1) tx_credit(frame[22:15], frame[34:23]);
    if (frame[3:0] == 4'h3) tx_credit(frame[42:35], frame[54:43]);
  endfunction

  // mc_replay takes an acknowledge inside its window
  function void acknowledged(bit [SeqW-1:0] ack);
    longint back = (mon.next_seq - ack) % 1024;
    longint ack_abs = mon.next_abs - back;
    if (back > Window) return;
    if (ack_abs > good_ack_abs) good_ack_abs = ack_abs;
  endfunction

  // mc_txcred takes a limit that moves forward by 1 to 2,047
  function void tx_credit(bit [ChanW-1:0] chan, bit [CredW-1:0] value);
    bit [CredW-1:0] step = value - tx_limit[chan];
    if (step == 0 || step >= 2048) return;
    tx_limit[chan] = value;
    tx_limit_abs[chan] += step;
  endfunction

  // ===========================================================================
  // Lane monitor taps
  // ===========================================================================

  virtual function void activated(longint cycle, bit new_epoch);
    if (new_epoch) begin
      foreach (tx_limit[c]) begin
        tx_limit[c]     = 0;
        tx_limit_abs[c] = 0;
        used_abs[c]     = 0;
      end
      foreach (good_abs[i]) good_abs[i] = -1;
      good_ack_abs    = 0;
      in_order        = 0;
      last_data_abs   = -1;
      last_was_replay = 0;
      init_pending    = 0;
      if (rx_lost) foreach (held_cells[c]) held_cells[c] = 0;
      rx_lost = 0;
    end else if (exp_valid) begin
      acknowledged(last_exp);
    end
    foreach (held_frames[i]) apply_frame(held_frames[i]);
    held_frames.delete();
    holding = 0;
  endfunction

  virtual function void records_sent(int unsigned chan, int unsigned count, bit is_release);
    used_abs[chan] += count;
    records_checked++;
    if (used_abs[chan] > tx_limit_abs[chan])
      tb_fail($sformatf("sideband: chan %0d used %0d credits, the good frames gave a limit of %0d",
                        chan, used_abs[chan], tx_limit_abs[chan]));
    if (is_release) cells_freed(chan, count, 0);
    else held_cells[chan] += count;
  endfunction

  virtual function void tail_discarded(int unsigned chan);
    cells_freed(chan, 1, 1);
  endfunction

  // ===========================================================================
  // Core cycle, after the lane model and the sink have stepped
  // ===========================================================================

  function void core_step(longint cycle, bit [FlitW-1:0] tx_data, bit [7:0] out_dest,
                          bit [BeatBytes-1:0] out_keep);
    int unsigned slot = (lane.wr_ptr + LaneDepth - 1) % LaneDepth;
    mc_link_hdr_t hdr;
    longint abs_seq;

    // Bit errors of the lane model, by comparing its input with the port
    if (lane.line_valid[0][slot]) begin
      if (mon.col_role inside {ColFlit, ColUnknown}) begin
        for (int n = 0; n < Lanes; n++)
          if (lane.line_data[n][slot] != tx_data[n*LaneW+:LaneW]) column_hit = 1;
      end else begin
        column_hit = 0;
      end
    end

    // Flit decoded in this cycle
    if (mon.flits != prev_flits) begin
      hdr = mon.slot_hdr;
      if (mon.data_flits != prev_data) begin
        abs_seq = mon.next_abs - 1;
        window_checks++;
        if (abs_seq - good_ack_abs >= Window)
          tb_fail($sformatf("sideband: new flit %0d with %0d outstanding since the last good acknowledge",
                            hdr.seq, abs_seq - good_ack_abs));
        good_abs[abs_seq%SeqRing]     = abs_seq;
        good_cycle[abs_seq%SeqRing]   = column_hit ? -1 : cycle;
        hit_arrival[abs_seq%SeqRing]  = column_hit ? cycle + longint'(lane.delay) - 1 : -1;
        error_before[abs_seq%SeqRing] = last_error_arrival;
        last_was_replay = 0;
        last_data_abs   = abs_seq;
      end else if (mon.replayed_flits != prev_replayed) begin
        abs_seq = mon.next_abs - longint'((mon.next_seq - hdr.seq) % 1024);
        if (!last_was_replay || abs_seq != last_data_abs + 1) begin
          go_backs_checked++;
          if (abs_seq > good_ack_abs)
            tb_fail($sformatf("sideband: go-back-N from flit %0d, past the last good acknowledge %0d",
                              hdr.seq, good_ack_abs % 1024));
        end
        if (!column_hit && good_abs[abs_seq%SeqRing] == abs_seq &&
            good_cycle[abs_seq%SeqRing] < 0)
          good_cycle[abs_seq%SeqRing] = cycle;
        last_was_replay = 1;
        last_data_abs   = abs_seq;
      end
      if (column_hit) last_error_arrival = cycle + longint'(lane.delay) - 1;
      column_hit = 0;
    end
    prev_flits    = mon.flits;
    prev_data     = mon.data_flits;
    prev_replayed = mon.replayed_flits;

    // Flits whose good copy has had the lane delay to reach mc_top_rx
    while (in_order < mon.next_abs && good_abs[in_order%SeqRing] == in_order &&
           good_cycle[in_order%SeqRing] >= 0 &&
           good_cycle[in_order%SeqRing] + longint'(lane.delay) - 1 <= cycle)
      in_order++;
    hist_in_order[cycle%History] = in_order;
    hist_epoch[cycle%History]    = mon.epoch;

    // Cells delivered at the output
    if (sink.beats_delivered != prev_beats)
      cells_freed(out_dest, ($countones(out_keep) + CellBytes - 1) / CellBytes, 1);
    prev_beats = sink.beats_delivered;
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================

  function void finish();
    $display("sideband checks: frames sent %0d seen %0d dropped %0d (%0d while applied) cut %0d/%0d, limits %0d, buffer sums %0d (peak %0d of %0d), acks %0d, NAKs %0d (%0d exact), records %0d (wire monitor %0d), new flits %0d, go-back-N %0d",
             frames_sent, frames_seen, frames_dropped, dropped_while_checking, sent_frames.cut,
             seen_frames.cut, limits_checked, buffer_checks, buffer_peak, RxCells, acks_checked,
             naks_checked, naks_exact, records_checked, mon.credit_checks, window_checks, go_backs_checked);
    if (limits_checked == 0 || acks_checked == 0 || records_checked == 0 || window_checks == 0)
      tb_fail("sideband checks did not run");
  endfunction
endclass
