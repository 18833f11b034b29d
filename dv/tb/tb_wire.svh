// =============================================================================
// tb_wire.svh : flit decoder and protocol checker on a transmit port
// =============================================================================

class tb_credit_watch;
  int unsigned  chan;
  longint       required;
  longint       start_cycle;
endclass

class tb_wire_monitor;
  int unsigned      dir;
  tb_link_model     model;
  tb_wire_monitor   peer;

  // Link state as seen on the wire
  bit               active;
  bit               blind;
  bit               expect_init = 1;
  int unsigned      train_run;
  int unsigned      epoch;
  longint           activations;

  // Sequence and replay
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
  longint unsigned  idle_flits;
  longint unsigned  idle_in_replay;
  longint unsigned  nak_flits;
  longint unsigned  train_words;
  longint unsigned  user_bytes;
  longint unsigned  records;
  longint unsigned  releases;
  longint unsigned  seq_wraps;
  longint unsigned  tail_discards;
  longint           last_flit_cycle;

  function new(int unsigned dir, tb_link_model model);
    this.dir   = dir;
    this.model = model;
  endfunction

  // ===========================================================================
  // Epochs
  // ===========================================================================

  function void start_epoch(longint cycle);
    epoch++;
    next_seq  = 0;
    next_abs  = 0;
    acked_abs = 0;
    ack_seen  = 0;
    rec_open  = 0;
    rec_data.delete();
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
    if (peer.epoch == epoch && !peer.blind && (avail < count || avail >= 2048))
      tb_fail($sformatf("dir %0d chan %0d: %0d records sent with %0d credits left (limit %0d consumed %0d)",
                        dir, chan, count, avail, limit[chan], consumed[chan]));
    consumed[chan] += CredW'(count);
    consumed_abs[chan] += count;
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

  function void parse_payload(longint cycle, bit [PayW-1:0] payload);
    int unsigned pos = 0;
    int unsigned ends = 0;

    // Record continued from the previous flit
    while (rec_open && pos < PayBytes) begin
      rec_data.push_back(payload[8*pos+:8]);
      pos++;
      if (rec_data.size() == rec_len) begin
        record_end(cycle);
        rec_open = 0;
        ends++;
      end
    end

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
        consume(hdr.chan, hdr.len_m1 + 1);
        ends++;
        if (wire_pkt[hdr.chan] != null)
          tb_fail($sformatf("dir %0d chan %0d: release record inside a packet", dir, hdr.chan));
        continue;
      end
      if (!hdr.eop && hdr.len_m1 != 5'd31)
        tb_fail($sformatf("dir %0d chan %0d: non-final record of %0d bytes", dir, hdr.chan,
                          hdr.len_m1 + 1));
      consume(hdr.chan, 1);
      record_start(hdr.chan, hdr.sop);
      if (hdr.sop) last_sop_flit_cycle = cycle;
      rec_open = 1;
      rec_chan = hdr.chan;
      rec_sop  = hdr.sop;
      rec_eop  = hdr.eop;
      rec_cls  = hdr.cls;
      rec_len  = hdr.len_m1 + 1;
      rec_data.delete();
      while (rec_open && pos < PayBytes) begin
        rec_data.push_back(payload[8*pos+:8]);
        pos++;
        if (rec_data.size() == rec_len) begin
          record_end(cycle);
          rec_open = 0;
          ends++;
        end
      end
    end
    if (ends > 2) tb_fail($sformatf("dir %0d: %0d records end in one flit", dir, ends));
  endfunction

  // ===========================================================================
  // Flits
  // ===========================================================================

  function void step(longint cycle, bit valid, bit [FlitW-1:0] column);
    mc_link_hdr_t hdr;
    bit [PayW-1:0] payload;
    bit [31:0] crc;
    if (!valid || blind) return;
    hdr = mc_link_hdr_t'(column[63:0]);

    // Training words and markers
    if (column[3:0] == FT_TRAIN) begin
      train_words++;
      train_run++;
      if (train_run >= 2) active = 0;
      return;
    end
    if (!active) begin
      active = 1;
      activations++;
      if (expect_init) start_epoch(cycle);
      else $display("[%0d] wire %0d: flits resume without initialization", cycle, dir);
    end
    train_run = 0;
    flits++;
    last_flit_cycle = cycle;

    // CRC
    crc = 32'(tb_flit_crc(column[CrcLo-1:0]));
    if (crc != column[FlitW-1:CrcLo])
      tb_fail($sformatf("dir %0d: flit CRC %h, expected %h", dir, column[FlitW-1:CrcLo], crc));
    if (!(hdr.ftype inside {FT_IDLE, FT_DATA, FT_IDLE_NAK, FT_DATA_NAK}))
      tb_fail($sformatf("dir %0d: flit type %h", dir, hdr.ftype));
    if (hdr.ftype[FtNakBit]) nak_flits++;

    // Acknowledge for the peer direction
    if (peer.epoch == epoch && !peer.blind) begin
      if (ack_seen && ((hdr.ack - last_ack) % 1024) >= 512)
        tb_fail($sformatf("dir %0d: acknowledge moved back from %0d to %0d", dir, last_ack, hdr.ack));
      if (((peer.next_seq - hdr.ack) % 1024) > 256)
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
    payload = column[CrcLo-1:HdrBytes*8];
    if (!hdr.ftype[FtDataBit]) begin
      idle_flits++;
      // During a go-back-N an idle flit names the next flit to be resent
      if (((next_seq - hdr.seq) % 1024) > 256)
        tb_fail($sformatf("dir %0d: idle flit sequence %0d, next is %0d", dir, hdr.seq, next_seq));
      if (hdr.seq != SeqW'(next_seq)) idle_in_replay++;
      return;
    end
    if (hdr.seq == SeqW'(next_seq)) begin
      data_flits++;
      stored[next_seq] = payload;
      next_seq = (next_seq + 1) % 1024;
      if (next_seq == 0) seq_wraps++;
      next_abs++;
      parse_payload(cycle, payload);
    end else begin
      int unsigned back = (next_seq - hdr.seq) % 1024;
      if (back > 256)
        tb_fail($sformatf("dir %0d: data flit sequence %0d, next is %0d", dir, hdr.seq, next_seq));
      if (stored[hdr.seq] != payload)
        tb_fail($sformatf("dir %0d: replayed flit %0d differs from the original", dir, hdr.seq));
      replayed_flits++;
    end
  endfunction
endclass
