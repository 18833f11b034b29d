// =============================================================================
// tb_sideband.svh : sideband frame decoder, checker and error injector
// =============================================================================

// CRC-8, polynomial 0x07, preset zero, bytes of bits 55:0 from byte 0 up,
// each byte most significant bit first
function automatic bit [7:0] tb_frame_crc(bit [55:0] body);
  bit [7:0] crc = '0;
  for (int byte_index = 0; byte_index < 7; byte_index++)
  for (int b = 7; b >= 0; b--) begin
    bit feedback = crc[7] ^ body[8*byte_index+b];
    crc = {crc[6:0], 1'b0};
    if (feedback) crc ^= 8'h07;
  end
  return crc;
endfunction

localparam bit [3:0] SbAckOnly = 4'h1;
localparam bit [3:0] SbOneCred = 4'h2;
localparam bit [3:0] SbTwoCred = 4'h3;
localparam bit [3:0] SbTrain = 4'h8;

// =============================================================================
// Error injection on the data wires
// =============================================================================

class tb_sideband_errors;

  // Knobs
  int unsigned     frames_to_hit;
  int unsigned     frame_pct;
  bit              all_frames;

  // Frame in progress at the receiving end
  int              edge_index     = -1;
  bit              hit;
  int unsigned     hit_edge;
  int unsigned     hit_wire;

  longint unsigned frames_hit;

  // One bit of one edge per hit frame, so that the CRC-8 always sees it
  function bit [SbWires-1:0] flip(bit rising, bit sync);
    bit [SbWires-1:0] mask = '0;
    if (rising && sync) begin
      edge_index = 0;
      hit = all_frames || frames_to_hit > 0 || (frame_pct != 0 && ($urandom % 100) < frame_pct);
      if (hit) begin
        if (frames_to_hit > 0) frames_to_hit--;
        frames_hit++;
        hit_edge = $urandom % 16;
        hit_wire = $urandom % SbWires;
      end
    end else if (edge_index < 0) begin
      return '0;
    end
    if (hit && edge_index == int'(hit_edge)) mask[hit_wire] = 1'b1;
    edge_index++;
    if (edge_index == 16) edge_index = -1;
    return mask;
  endfunction
endclass

// =============================================================================
// Frame decoder
// =============================================================================

class tb_sideband_monitor;
  string                       name;
  bit                          checking;
  bit                          trace;

  // Forward wire monitor, which holds sequence and credit state
  tb_wire_monitor              mon;
  tb_wire_monitor              shadow;
  tb_sb_checker                checks;
  int unsigned                 lane_delay               = 96;

  // Frame assembly
  int                          edge_index               = -1;
  bit              [     63:0] bits;
  bit              [     63:0] last_frame;
  bit                          seen_frame;

  // Counts
  longint unsigned             frames;
  longint unsigned             good;
  longint unsigned             bad_crc;
  longint unsigned             bad_type;
  longint unsigned             cut;
  longint unsigned             gap_edges;
  longint unsigned             training;
  longint unsigned             normal;
  longint unsigned             credit_updates;
  longint unsigned             chan_updates     [ 256];
  longint                      last_frame_cycle;
  longint                      nak_cycles       [   $];
  longint                      good_cycles      [   $];

  // Sideband view of the epoch
  bit                          synced;
  bit                          prev_active;
  int unsigned                 seen_epoch;
  bit                          hold_normal              = 1;
  bit                          rx_reset_seen;
  longint                      frame_left_ps;
  bit              [ChanW-1:0] held_chan        [   $];
  bit              [CredW-1:0] held_limit       [   $];

  // Acknowledge check
  longint                      hist_abs         [4096];
  int unsigned                 hist_epoch       [4096];
  longint                      sent_cycle       [4096];
  longint                      prev_next_abs;
  bit                          ack_valid;
  longint                      last_ack_abs;
  longint unsigned             acks_checked;
  longint                      ack_lags         [   $];

  function new(string name, bit checking);
    this.name     = name;
    this.checking = checking;
  endfunction

  // ===========================================================================
  // Edges
  // ===========================================================================

  // A frame of 16 edges waits with edge_index at 16 and counts only if the
  // next rising edge carries a sync. A frame cut by a reset of the framer is
  // padded with zeros, and its CRC-8 can still match. The caller gives the
  // time at which the edge left mc_top_rx.
  function void edge_in(bit rising, bit sync, bit [SbWires-1:0] data, longint left_ps);
    if (edge_index == 16) begin
      edge_index = -1;
      if (rising && sync) frame_done(bits);
      else cut++;
    end
    if (rising && sync) begin
      if (edge_index >= 0) cut++;
      edge_index = 0;
      bits = '0;
    end else if (edge_index < 0) begin
      if (seen_frame) gap_edges++;
      return;
    end else if (rising && edge_index % 2 != 0) begin
      edge_index = -1;
      cut++;
      return;
    end
    bits[4*edge_index+:4] = data;
    edge_index++;
    if (edge_index == 16) begin
      seen_frame    = 1;
      frame_left_ps = left_ps;
    end
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  function void frame_done(bit [63:0] frame);
    bit [3:0] frame_type = frame[3:0];
    bit current;
    frames++;
    last_frame = frame;
    last_frame_cycle = tb_cycle;
    if (tb_frame_crc(frame[55:0]) != frame[63:56]) begin
      bad_crc++;
      return;
    end
    if (!(frame_type inside {SbAckOnly, SbOneCred, SbTwoCred, SbTrain})) begin
      bad_type++;
      return;
    end
    good++;
    good_cycles.push_back(tb_cycle);
    if (frame_type == SbTrain) begin
      if (trace) $display("[%0d] %s: training frame %h", tb_cycle, name, frame);
      training++;
      synced = 1;
      if (rx_reset_seen) begin
        hold_normal   = 1;
        rx_reset_seen = 0;
      end
      ack_valid = 0;
      held_chan.delete();
      held_limit.delete();
      return;
    end
    normal++;
    if (frame[4]) nak_cycles.push_back(tb_cycle);
    if (!checking) return;
    if (frame[55]) tb_fail($sformatf("%s: reserved frame bit set in %h", name, frame));

    // mc_top_tx applies a frame to its current epoch until training frames
    // arrive. After a core reset of mc_top_rx alone, a normal frame ahead of
    // the first training frame was built before the reset, even when its last
    // edges left during it, so it still belongs to the old epoch.
    current = !mon.expect_init || !hold_normal;
    if (trace)
      $display("[%0d] %s: frame %h left at %0d ps, current %0d", tb_cycle, name, frame,
               frame_left_ps, current);
    process_ack(frame[14:5], current);
    if (frame_type != SbAckOnly) credit(frame[22:15], frame[34:23], current);
    if (frame_type == SbTwoCred) credit(frame[42:35], frame[54:43], current);
  endfunction

  // Core resets as seen at the pins. A reset of mc_top_tx holds every later
  // normal frame for the next epoch, and a reset of mc_top_rx alone holds
  // those behind its first training frame.
  function void core_reset(bit at_tx, longint now_ps);
    if (trace) $display("[%0d] %s: core reset of %s at %0d ps", tb_cycle, name,
                        at_tx ? "mc_top_tx" : "mc_top_rx", now_ps);
    hold_normal   = at_tx;
    rx_reset_seen = !at_tx;
  endfunction

  // mc_top_tx applies the credits of every good normal frame, also those that
  // mc_top_rx sends after mc_top_tx has started to retrain
  function void credit(bit [ChanW-1:0] chan, bit [CredW-1:0] limit, bit current);
    credit_updates++;
    chan_updates[chan]++;
    if (!current) begin
      held_chan.push_back(chan);
      held_limit.push_back(limit);
    end else begin
      mon.limit_update(tb_cycle, chan, limit);
    end
  endfunction

  // The receiver's E is bounded by the flits that left mc_top_tx at least a
  // lane delay ago, and it never moves back within an epoch
  function longint bound_at(longint cycle);
    if (cycle < 0 || hist_epoch[cycle%4096] != mon.epoch) return 0;
    return hist_abs[cycle%4096];
  endfunction

  function void process_ack(bit [SeqW-1:0] ack, bit current);
    int unsigned back;
    longint ack_abs;
    longint bound;
    if (!synced || !mon.active || !current) return;
    back = (mon.next_seq - ack) % 1024;
    if (back > CFG_B.replay_window)
      tb_fail($sformatf(
              "%s: acknowledge %0d is ahead of the next sequence %0d sent", name, ack, mon.next_seq
              ));
    ack_abs = mon.next_abs - back;
    bound   = bound_at(tb_cycle - lane_delay);
    if (ack_abs > bound)
      tb_fail($sformatf(
              "%s: acknowledge %0d releases %0d flits, but only %0d can have reached mc_top_rx",
              name,
              ack,
              ack_abs,
              bound
              ));
    if (ack_valid && ack_abs < last_ack_abs)
      tb_fail($sformatf("%s: acknowledge %0d moved back by %0d", name, ack, last_ack_abs - ack_abs
              ));
    if (ack_valid && ack_abs - last_ack_abs < 4096)
      for (longint s = last_ack_abs; s < ack_abs; s++)
      ack_lags.push_back(tb_cycle - (sent_cycle[s%4096] + lane_delay));
    last_ack_abs = ack_abs;
    ack_valid = 1;
    acks_checked++;
    mon.ack_update(ack);
  endfunction

  // ===========================================================================
  // Core cycle
  // ===========================================================================

  function void core_step(longint cycle);
    if (!checking) return;

    // A new epoch clears the limits of the old one, then takes the updates
    // that arrived after the receiver's training frames
    if (mon.epoch != seen_epoch) begin
      seen_epoch    = mon.epoch;
      hold_normal   = 0;
      rx_reset_seen = 0;
      ack_valid     = 0;
      prev_next_abs = 0;
      foreach (mon.limit[c]) begin
        mon.limit[c]      = 0;
        mon.limit_abs[c]  = 0;
        mon.sent_valid[c] = 0;
      end
      mon.watches.delete();
      shadow.epoch = mon.epoch;

      // The return direction carries no flits, so its monitor is paired with
      // the forward one here and the record check of the wire monitor runs
      shadow.expect_init = 0;
      shadow.init_owed   = 0;
      foreach (held_chan[i]) mon.limit_update(cycle, held_chan[i], held_limit[i]);
      held_chan.delete();
      held_limit.delete();
    end
    if (prev_active && !mon.active) synced = 0;
    prev_active = mon.active;

    // Flits sent, by absolute sequence
    for (longint s = prev_next_abs; s < mon.next_abs && s - prev_next_abs < 4096; s++)
    sent_cycle[s%4096] = cycle;
    prev_next_abs = mon.next_abs;
    hist_abs[cycle%4096] = mon.next_abs;
    hist_epoch[cycle%4096] = mon.epoch;
  endfunction

  function longint max_ack_lag(int unsigned from);
    longint lag = 0;
    for (int i = from; i < ack_lags.size(); i++) if (ack_lags[i] > lag) lag = ack_lags[i];
    return lag;
  endfunction

  function void report();
    if (checks != null) checks.finish();
    $display(
        "%s: frames %0d good %0d bad crc %0d bad type %0d cut %0d gap edges %0d training %0d normal %0d naks %0d acks checked %0d credit updates %0d",
        name, frames, good, bad_crc, bad_type, cut, gap_edges, training, normal, nak_cycles.size(),
        acks_checked, credit_updates);
  endfunction
endclass
