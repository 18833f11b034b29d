// =============================================================================
// tb_wire.svh : flit decoder and protocol checker on a transmit port
// =============================================================================

class tb_credit_watch;
  int unsigned  chan;
  longint       required;
  longint       start_cycle;
endclass

// Listener on the record stream and activations of one monitor, used by the
// build B sideband monitor and left null in build A
class tb_wire_tap;
  virtual function void activated(longint cycle, bit new_epoch);
  endfunction
  virtual function void records_sent(int unsigned chan, int unsigned count, bit is_release);
  endfunction
  virtual function void tail_discarded(int unsigned chan);
  endfunction
endclass

class tb_wire_monitor;
  int unsigned      dir;
  tb_wire_tap       tap;
  tb_link_model     model;
  tb_wire_monitor   peer;

  tb_lane_model     lanes;

  // Link state as seen on the wire
  bit               active;
  bit               blind;
  bit               expect_init = 1;
  bit               init_owed = 1;
  bit               resume_first;
  bit               resume_seen;
  mc_link_hdr_t     resume_hdr;
  bit [PayW-1:0]    early[int];
  longint unsigned  early_flits;
  bit               trace;
  int unsigned      train_run;
  int unsigned      epoch;
  longint           activations;

  // Lane layout of the current activation
  int unsigned      used_lanes = Lanes;
  int unsigned      slot_cols = 1;
  int unsigned      width_code = 3;
  int unsigned      tx_lane[Lanes];
  bit [Lanes-1:0]   lane_used = '1;
  bit [FlitW-1:0]   held_cols[$];
  longint           held_cycles[$];

  // Current flit slot and the role of the last column, read by the lane model
  bit [FlitW-1:0]   slot_flit;
  int unsigned      slot_col;
  longint           slot_start_cycle;
  mc_link_hdr_t     slot_hdr;
  bit [1:0]         slot_new_cred;
  tb_col_e          col_role;
  int unsigned      col_index;

  // Markers
  longint unsigned  slots_since_marker;
  longint unsigned  markers;

  // Sequence and replay
  int unsigned      window = CFG_A.replay_window;
  int unsigned      next_seq;
  longint           next_abs;
  bit [PayW-1:0]    stored[1024];
  longint           acked_abs;
  int unsigned      last_ack;
  bit               ack_seen;

  // Credits for records carried in this direction (limits come from the peer)
  bit [CredW-1:0]   limit[256];
  bit [CredW-1:0]   last_sent[256];
  bit               sent_valid[256];
  longint           limit_abs[256];
  bit [CredW-1:0]   consumed[256];
  longint           consumed_abs[256];
  tb_credit_watch   watches[$];
  longint           credit_samples[$];

  // Paired checks, in all and since the last reset of either instance
  longint unsigned  ack_checks;
  longint unsigned  credit_checks;
  longint unsigned  ack_checks_since_reset;
  longint unsigned  credit_checks_since_reset;

  // Record parser
  bit               rec_open;
  bit [7:0]         rec_chan;
  bit               rec_sop;
  bit               rec_eop;
  bit               rec_cls;
  int unsigned      rec_len;
  byte unsigned     rec_data[$];
  longint           last_sop_flit_cycle;

  // Packets on the wire
  tb_packet         wire_pkt[256];
  int unsigned      wire_off[256];
  bit               resync[256];

  // Statistics
  longint unsigned  flits;
  longint unsigned  data_flits;
  longint unsigned  replayed_flits;
  bit               last_data_replayed;
  longint unsigned  idle_flits;
  longint unsigned  idle_in_replay;
  longint unsigned  nak_flits;
  longint unsigned  train_words;
  longint unsigned  user_bytes;
  longint unsigned  records;
  longint unsigned  chan_records[256];
  longint unsigned  releases;
  longint unsigned  init_words;
  longint unsigned  seq_wraps;
  longint unsigned  tail_discards;
  longint           last_flit_cycle;

  function new(int unsigned dir, tb_link_model model);
    this.dir   = dir;
    this.model = model;
    foreach (tx_lane[k]) tx_lane[k] = k;
  endfunction

  // ===========================================================================
  // Epochs
  // ===========================================================================

  virtual function void start_epoch(longint cycle);
    epoch++;
    next_seq  = 0;
    next_abs  = 0;
    acked_abs = 0;
    ack_seen  = 0;
    rec_open  = 0;
    rec_data.delete();
    early.delete();
    resume_first = 0;
    foreach (consumed[c]) begin
      consumed[c]     = 0;
      consumed_abs[c] = 0;
      wire_pkt[c]     = null;
      resync[c]       = 1;
    end

    // Limits carried by this direction describe the peer's records
    foreach (peer.limit[c]) begin
      peer.limit[c]      = 0;
      peer.limit_abs[c]  = 0;
      peer.sent_valid[c] = 0;
    end
    peer.watches.delete();
    model.epoch_started(dir, epoch);
    expect_init = 0;
    init_owed   = 0;
    $display("[%0d] wire %0d: epoch %0d starts", cycle, dir, epoch);
  endfunction

  // ===========================================================================
  // Credit limits carried by the peer direction
  // ===========================================================================

  // Sent limits must never move back within an epoch. The accepted limit
  // follows the transmitter's window, which ignores a limit still behind zero
  // after a one-sided reset.
  function void limit_update(longint cycle, bit [7:0] chan, bit [CredW-1:0] value);
    bit [CredW-1:0] step_size;
    if (sent_valid[chan] && CredW'(value - last_sent[chan]) >= 2048)
      tb_fail($sformatf("dir %0d chan %0d: advertised limit moved back from %0d to %0d",
                        dir, chan, last_sent[chan], value));
    last_sent[chan]  = value;
    sent_valid[chan] = 1;
    step_size = value - limit[chan];
    if (step_size == 0 || step_size >= 2048) return;
    limit[chan] = value;
    limit_abs[chan] += step_size;
    for (int i = 0; i < watches.size(); i++) begin
      if (watches[i].chan == chan && limit_abs[chan] >= watches[i].required) begin
        longint lag = cycle - watches[i].start_cycle;
        credit_samples.push_back(lag < 0 ? 0 : lag);
        watches.delete(i);
        i--;
      end
    end
  endfunction

  // A cell of chan was freed at the receiver: its credit must reach a header
  function void watch_credit(longint cycle, int unsigned chan, longint cells_since_base,
                             longint base);
    tb_credit_watch w = new();
    w.chan        = chan;
    w.required    = base + cells_since_base;
    w.start_cycle = cycle;
    if (limit_abs[chan] >= w.required) credit_samples.push_back(0);
    else watches.push_back(w);
  endfunction

  function void consume(bit [7:0] chan, int unsigned count);
    bit [CredW-1:0] avail = limit[chan] - consumed[chan];
    if (paired()) begin
      credit_checks++;
      credit_checks_since_reset++;
      if (avail < count || avail >= 2048)
        tb_fail($sformatf("dir %0d chan %0d: %0d records sent with %0d credits left (limit %0d consumed %0d)",
                          dir, chan, count, avail, limit[chan], consumed[chan]));
    end
    consumed[chan] += CredW'(count);
    consumed_abs[chan] += count;
  endfunction

  // Both sides initialize in one handshake, and neither goes active while a
  // request is unanswered. The current epochs of the two directions belong
  // together once neither sender owes an initialization, whatever their
  // counts, which drift apart when a reset comes before one direction has
  // started the epoch of the reset before.
  function bit paired();
    return !peer.blind && !init_owed && !peer.init_owed && !expect_init && !peer.expect_init;
  endfunction

  // Peer acknowledge for flits of this direction
  function void ack_update(bit [SeqW-1:0] ack);
    int unsigned back = (next_seq - ack) % 1024;
    longint abs_ack = next_abs - back;
    if (abs_ack > acked_abs) acked_abs = abs_ack;
  endfunction

  // ===========================================================================
  // Records
  // ===========================================================================

  function void record_start(bit [7:0] chan, bit sop);
    if (sop && wire_pkt[chan] != null)
      tb_fail($sformatf("dir %0d chan %0d: SOP inside open packet (%s)",
                        dir, chan, wire_pkt[chan].describe()));
  endfunction

  function void record_end(longint cycle);
    tb_packet p;
    records++;
    user_bytes += rec_len;

    // Packet association, by class and first record
    if (rec_sop) begin
      p = model.wire_sop(dir, rec_chan, rec_cls, rec_data, rec_eop);
      if (p == null)
        tb_fail($sformatf("dir %0d chan %0d: SOP record matches no accepted packet (cls %0d, %0d bytes)",
                          dir, rec_chan, rec_cls, rec_len));
      p.sop_sent  = 1;
      p.sop_epoch = epoch;
      p.sop_cycle = last_sop_flit_cycle;
      wire_pkt[rec_chan] = p;
      wire_off[rec_chan] = 0;
      resync[rec_chan] = 0;
    end
    p = wire_pkt[rec_chan];
    if (p == null) begin
      if (!resync[rec_chan])
        tb_fail($sformatf("dir %0d chan %0d: record without SOP outside a packet", dir, rec_chan));
      tail_discards++;
      if (tap != null) tap.tail_discarded(rec_chan);
      return;
    end
    if (p.cls != rec_cls)
      tb_fail($sformatf("dir %0d chan %0d: record class %0d, packet class %0d", dir, rec_chan,
                        rec_cls, p.cls));
    for (int k = 0; k < rec_len; k++) begin
      if (wire_off[rec_chan] + k >= p.len || rec_data[k] != p.data[wire_off[rec_chan]+k])
        tb_fail($sformatf("dir %0d chan %0d: record data differs at packet byte %0d (%s)",
                          dir, rec_chan, wire_off[rec_chan] + k, p.describe()));
    end
    wire_off[rec_chan] += rec_len;
    if (rec_eop != (wire_off[rec_chan] == p.len))
      tb_fail($sformatf("dir %0d chan %0d: EOP %0d after %0d of %0d bytes", dir, rec_chan, rec_eop,
                        wire_off[rec_chan], p.len));
    if (rec_eop) begin
      p.eop_cycle = cycle;
      p.eop_abs   = next_abs - 1;
      p.eop_epoch = epoch;
      wire_pkt[rec_chan] = null;
    end
  endfunction

  // Bytes of the open record from pos on, up to its end or the flit's end
  function void take_record_bytes(longint cycle, bit [PayW-1:0] payload, ref int unsigned pos,
                                  ref int unsigned ends);
    while (rec_open && pos < PayBytes) begin
      rec_data.push_back(payload[8*pos+:8]);
      pos++;
      if (rec_data.size() == rec_len) begin
        record_end(cycle);
        rec_open = 0;
        ends++;
      end
    end
  endfunction

  function void parse_payload(longint cycle, bit [PayW-1:0] payload);
    int unsigned pos = 0;
    int unsigned ends = 0;

    // Record continued from the previous flit
    take_record_bytes(cycle, payload, pos, ends);

    // New records
    while (pos < PayBytes) begin
      bit [7:0] first = payload[8*pos+:8];
      mc_rec_hdr_t hdr;
      if (first == 8'h00) break;
      if (pos == PayBytes - 1)
        tb_fail($sformatf("dir %0d: record header straddles two flits", dir));
      hdr = mc_rec_hdr_t'({payload[8*(pos+1)+:8], first});
      pos += RecHdrBytes;
      if (rec_is_release(hdr)) begin
        releases++;
        if (tap != null) tap.records_sent(hdr.chan, hdr.len_m1 + 1, 1);
        consume(hdr.chan, hdr.len_m1 + 1);
        ends++;
        if (wire_pkt[hdr.chan] != null)
          tb_fail($sformatf("dir %0d chan %0d: release record inside a packet", dir, hdr.chan));
        continue;
      end
      if (!hdr.eop && hdr.len_m1 != 5'd31)
        tb_fail($sformatf("dir %0d chan %0d: non-final record of %0d bytes", dir, hdr.chan,
                          hdr.len_m1 + 1));
      if (tap != null) tap.records_sent(hdr.chan, 1, 0);
      consume(hdr.chan, 1);
      chan_records[hdr.chan]++;
      record_start(hdr.chan, hdr.sop);
      if (hdr.sop) last_sop_flit_cycle = slot_start_cycle;
      rec_open = 1;
      rec_chan = hdr.chan;
      rec_sop  = hdr.sop;
      rec_eop  = hdr.eop;
      rec_cls  = hdr.cls;
      rec_len  = hdr.len_m1 + 1;
      rec_data.delete();
      take_record_bytes(cycle, payload, pos, ends);
    end
    if (ends > 2) tb_fail($sformatf("dir %0d: %0d records end in one flit", dir, ends));
  endfunction

  // ===========================================================================
  // Lane layout
  // ===========================================================================

  // Width and lane order that the lane set gives, as the training chapter
  // states: x8 on all lanes, x4 on the four lowest, x2 on the two lowest
  static function int unsigned layout_of(bit [Lanes-1:0] healthy, ref int unsigned order[$]);
    int unsigned count = $countones(healthy);
    int unsigned used = count == Lanes ? Lanes : count >= 4 ? 4 : count >= 2 ? 2 : 0;
    order.delete();
    for (int p = 0; p < Lanes && order.size() < used; p++) if (healthy[p]) order.push_back(p);
    return used;
  endfunction

  function bit [FlitW-1:0] assemble(int unsigned used, ref int unsigned order[$]);
    bit [FlitW-1:0] flit = '0;
    for (int w = 0; w < Lanes; w++)
      flit[w*LaneW+:LaneW] = held_cols[w/used][order[w%used]*LaneW+:LaneW];
    return flit;
  endfunction

  function bit flit_good(bit [FlitW-1:0] flit);
    return 32'(tb_flit_crc(flit[CrcLo-1:0])) == flit[FlitW-1:CrcLo] &&
           flit[3:0] inside {FT_IDLE, FT_DATA, FT_IDLE_NAK, FT_DATA_NAK};
  endfunction

  // The first flit after training picks the layout. The lane set of the lane
  // model is tried first, then every other width.
  function bit choose_layout(longint cycle);
    bit [Lanes-1:0] healthy = '1;
    bit [Lanes-1:0] sets[$];
    if (lanes != null) foreach (lanes.killed[n]) healthy[n] = !lanes.killed[n];
    sets.push_back(healthy);
    sets.push_back('1);
    sets.push_back(8'h0F);
    sets.push_back(8'h03);
    foreach (sets[i]) begin
      int unsigned order[$];
      int unsigned used = layout_of(sets[i], order);
      if (used == 0 || held_cols.size() < Lanes / used) continue;
      if (!flit_good(assemble(used, order))) continue;
      used_lanes = used;
      slot_cols  = Lanes / used;
      lane_used  = '0;
      foreach (order[k]) begin
        tx_lane[k] = order[k];
        lane_used[order[k]] = 1;
      end
      width_code = used == 8 ? 3 : used == 4 ? 2 : 1;
      return 1;
    end
    if (held_cols.size() >= Lanes / 2)
      tb_fail($sformatf("dir %0d: first %0d columns after training form no flit at any width",
                        dir, held_cols.size()));
    return 0;
  endfunction

  function void activate(longint cycle);
    string order = "";
    for (int k = 0; k < used_lanes; k++) order = {order, $sformatf(" %0d", tx_lane[k])};
    active = 1;
    activations++;
    slot_col = 0;
    slots_since_marker = 0;
    train_run = 0;
    $display("[%0d] wire %0d: flits at x%0d on transmit lanes%s", cycle, dir, used_lanes, order);
    if (!blind) begin
      if (init_owed || expect_init) start_epoch(cycle);
      else begin
        $display("[%0d] wire %0d: flits resume without initialization", cycle, dir);
        resume_first = 1;
      end
      if (tap != null) tap.activated(cycle, !resume_first);
    end
  endfunction

  // ===========================================================================
  // Columns
  // ===========================================================================

  function void step(longint cycle, bit valid, bit [FlitW-1:0] column);
    col_role = ColNone;
    if (!valid) return;

    // Training, and the columns that open a stream
    if (!active) begin
      if (column[3:0] == FT_TRAIN) begin
        if (held_cols.size() != 0)
          tb_fail($sformatf("dir %0d: training after %0d columns that form no flit", dir,
                            held_cols.size()));
        train_words++;
        col_role = ColTrain;
        training_column(column);
        return;
      end
      held_cols.push_back(column);
      held_cycles.push_back(cycle);
      col_role = ColUnknown;
      if (!choose_layout(cycle)) return;
      activate(cycle);
      while (held_cols.size() > 0) begin
        data_column(held_cycles.pop_front(), held_cols.pop_front());
        if (!active) break;
      end
      held_cols.delete();
      held_cycles.delete();
      return;
    end
    data_column(cycle, column);
  endfunction

  // A reset of the sender can cut a flit that spans several columns, and the
  // sender starts again at a column boundary
  function void sender_reset();
    slot_col  = 0;
    init_owed = 1;
    ack_checks_since_reset         = 0;
    credit_checks_since_reset      = 0;
    peer.ack_checks_since_reset    = 0;
    peer.credit_checks_since_reset = 0;
  endfunction

  // An exchange word with req or grant set shows that its sender owes an
  // initialization, so its next activation starts an epoch. Every lane of a
  // column carries the same message, and the first valid word is taken.
  function void training_column(bit [FlitW-1:0] column);
    for (int p = 0; p < Lanes; p++) begin
      bit [LaneW-1:0] word = column[p*LaneW+:LaneW];
      bit [27:0] message = word[55:28];
      if (tb_word_kind(word) < 0) continue;
      if (message[1:0] == 2'd1 && (message[11] || message[12])) begin
        if (!init_owed) init_words++;
        init_owed = 1;
      end
      return;
    end
  endfunction

  function void data_column(longint cycle, bit [FlitW-1:0] column);
    bit [LaneW-1:0] first = column[tx_lane[0]*LaneW+:LaneW];

    // Markers and training start a flit slot
    if (slot_col == 0 && first[3:0] == FT_TRAIN) begin
      if (first[15:4] == MarkerPattern) begin
        marker_column(cycle, column);
        return;
      end
      train_words++;
      train_run++;
      col_role = ColTrain;
      training_column(column);
      if (train_run >= 2) begin
        active = 0;
        $display("[%0d] wire %0d: training, next sequence %0d", cycle, dir, next_seq);
      end
      return;
    end
    train_run = 0;

    // Lanes outside the layout carry zero in data mode
    for (int p = 0; p < Lanes; p++)
      if (!lane_used[p] && column[p*LaneW+:LaneW] != '0)
        tb_fail($sformatf("dir %0d: unused transmit lane %0d carries %h in data mode", dir, p,
                          column[p*LaneW+:LaneW]));

    for (int k = 0; k < used_lanes; k++)
      slot_flit[(slot_col*used_lanes+k)*LaneW+:LaneW] = column[tx_lane[k]*LaneW+:LaneW];
    col_role  = ColFlit;
    col_index = slot_col;
    if (slot_col == 0) begin
      slot_start_cycle = cycle;
      slot_hdr = mc_link_hdr_t'(slot_flit[63:0]);
      slot_new_cred[0] = !peer.sent_valid[slot_hdr.cred0.chan] ||
                         peer.last_sent[slot_hdr.cred0.chan] != slot_hdr.cred0.limit;
      slot_new_cred[1] = !peer.sent_valid[slot_hdr.cred1.chan] ||
                         peer.last_sent[slot_hdr.cred1.chan] != slot_hdr.cred1.limit;
    end
    slot_col++;
    if (slot_col < slot_cols) return;

    // Flit slot complete
    slot_col = 0;
    slots_since_marker++;
    if (slots_since_marker > MarkerInterval)
      tb_fail($sformatf("dir %0d: no marker after %0d flit slots", dir, MarkerInterval));
    if (!blind) decode_flit(cycle, slot_flit);
  endfunction

  function void marker_column(longint cycle, bit [FlitW-1:0] column);
    markers++;
    col_role = ColMarker;
    train_run = 0;
    for (int p = 0; p < Lanes; p++) begin
      bit [LaneW-1:0] word = column[p*LaneW+:LaneW];
      if (!lane_used[p] && word != '0)
        tb_fail($sformatf("dir %0d: unused transmit lane %0d carries %h in a marker column", dir,
                          p, word));
    end
    for (int k = 0; k < used_lanes; k++)
      if (column[tx_lane[k]*LaneW+:LaneW] != tb_marker_word(k))
        tb_fail($sformatf("dir %0d: marker of logical lane %0d is %h, expected %h", dir, k,
                          column[tx_lane[k]*LaneW+:LaneW], tb_marker_word(k)));
    if (slots_since_marker != MarkerInterval)
      tb_fail($sformatf("dir %0d: marker after %0d flit slots, expected %0d", dir,
                        slots_since_marker, MarkerInterval));
    slots_since_marker = 0;
  endfunction

  // ===========================================================================
  // Flits
  // ===========================================================================

  function bit [PayW-1:0] payload_of(bit [FlitW-1:0] flit);
    return flit[CrcLo-1:HdrBytes*8];
  endfunction

  virtual function void decode_flit(longint cycle, bit [FlitW-1:0] flit);
    mc_link_hdr_t hdr;
    bit [PayW-1:0] payload;
    bit [31:0] crc;
    hdr = mc_link_hdr_t'(flit[63:0]);
    if (trace) $display("[%0d] wire %0d: type %h seq %0d ack %0d", cycle, dir, hdr.ftype, hdr.seq, hdr.ack);
    flits++;
    last_flit_cycle = cycle;

    // CRC
    crc = 32'(tb_flit_crc(flit[CrcLo-1:0]));
    if (crc != flit[FlitW-1:CrcLo])
      tb_fail($sformatf("dir %0d: flit CRC %h, expected %h", dir, flit[FlitW-1:CrcLo], crc));
    if (!(hdr.ftype inside {FT_IDLE, FT_DATA, FT_IDLE_NAK, FT_DATA_NAK}))
      tb_fail($sformatf("dir %0d: flit type %h", dir, hdr.ftype));
    if (hdr.ftype[FtNakBit]) nak_flits++;

    // Acknowledge for the peer direction
    if (paired()) begin
      ack_checks++;
      ack_checks_since_reset++;
      if (ack_seen && ((hdr.ack - last_ack) % 1024) >= 512)
        tb_fail($sformatf("dir %0d: acknowledge moved back from %0d to %0d", dir, last_ack, hdr.ack));
      if (((peer.next_seq - hdr.ack) % 1024) > peer.window)
        tb_fail($sformatf("dir %0d: acknowledge %0d beyond next sequence %0d", dir, hdr.ack,
                          peer.next_seq));
      peer.ack_update(hdr.ack);
    end
    last_ack = hdr.ack;
    ack_seen = 1;

    // Credit updates for the peer direction
    peer.limit_update(cycle, hdr.cred0.chan, hdr.cred0.limit);
    peer.limit_update(cycle, hdr.cred1.chan, hdr.cred1.limit);

    // Sequence
    payload = flit[CrcLo-1:HdrBytes*8];

    // The flit held in the replay output register when the link went down
    // leaves first after a resume, and may be ahead of flits that were lost
    // in the framer and lanes. It must equal what the resend brings.
    if (resume_first) begin
      int unsigned ahead = (hdr.seq - next_seq) % 1024;
      resume_first = 0;
      resume_seen  = 1;
      resume_hdr   = hdr;
      if (ahead >= 1 && ahead <= 8) begin
        early_flits++;
        $display("[%0d] wire %0d: first flit after the resume is %s %0d, %0d ahead of the next sequence",
                 cycle, dir, hdr.ftype[FtDataBit] ? "data" : "idle", hdr.seq, ahead);
        if (hdr.ftype[FtDataBit]) early[int'(hdr.seq)] = payload_of(flit);
        else idle_flits++;
        return;
      end
    end

    if (!hdr.ftype[FtDataBit]) begin
      idle_flits++;
      // During a go-back-N an idle flit names the next flit to be resent
      if (((next_seq - hdr.seq) % 1024) > window)
        tb_fail($sformatf("dir %0d: idle flit sequence %0d, next is %0d", dir, hdr.seq, next_seq));
      if (hdr.seq != SeqW'(next_seq)) idle_in_replay++;
      return;
    end
    if (hdr.seq == SeqW'(next_seq)) begin
      data_flits++;
      last_data_replayed = 0;
      if (early.exists(int'(hdr.seq))) begin
        if (early[int'(hdr.seq)] != payload)
          tb_fail($sformatf("dir %0d: flit %0d differs from its copy sent ahead after the resume",
                            dir, hdr.seq));
        early.delete(int'(hdr.seq));
      end
      stored[next_seq] = payload;
      next_seq = (next_seq + 1) % 1024;
      if (next_seq == 0) seq_wraps++;
      next_abs++;
      parse_payload(cycle, payload);
    end else begin
      int unsigned back = (next_seq - hdr.seq) % 1024;
      if (back > window)
        tb_fail($sformatf("dir %0d: data flit sequence %0d, next is %0d", dir, hdr.seq, next_seq));
      if (stored[hdr.seq] != payload)
        tb_fail($sformatf("dir %0d: replayed flit %0d differs from the original", dir, hdr.seq));
      replayed_flits++;
      last_data_replayed = 1;
    end
  endfunction
endclass
