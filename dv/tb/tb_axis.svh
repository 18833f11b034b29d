// =============================================================================
// tb_axis.svh : AXI4-Stream source driver and sink monitor
// =============================================================================

// =============================================================================
// Source
// =============================================================================

class tb_axis_source;
  int unsigned      inst;
  tb_link_model     model;

  // Pending packets
  tb_packet         pending[256][$];
  tb_packet         urgent[$];
  int unsigned      pending_count;
  int unsigned      rr_next;

  // Knobs
  bit               honor_ready = 1;
  int unsigned      gap_pct;
  bit               hold;
  int unsigned      channels = 256;
  bit               interleave;
  bit               stay_on_channel;

  // Beat in progress
  tb_packet         current;
  int unsigned      beat_index;
  bit               first_presented;

  // Packets left between beats in interleave mode
  tb_packet         parked[256];
  int unsigned      parked_beat[256];
  int unsigned      parked_count;

  // Drive values
  bit               tvalid;
  bit [BeatW-1:0]   tdata;
  bit [63:0]        tkeep;
  bit               tlast;
  bit [7:0]         tdest;
  bit               tuser;

  longint unsigned  beats_accepted;
  longint           last_accept_cycle;

  function new(int unsigned inst, tb_link_model model);
    this.inst  = inst;
    this.model = model;
  endfunction

  // A channel past the DUT's count has no tx_chan_ready bit, and its packet
  // would stall the source for good, so it fails at once
  function void check_chan(tb_packet p);
    if (p.chan >= channels)
      tb_fail($sformatf("inst %0d: packet for chan %0d, the DUT has %0d channels", inst, p.chan,
                        channels));
  endfunction

  function void push(tb_packet p);
    check_chan(p);
    p.dir = inst;
    pending[p.chan].push_back(p);
    pending_count++;
  endfunction

  function void push_urgent(tb_packet p);
    check_chan(p);
    p.dir = inst;
    urgent.push_back(p);
    pending_count++;
  endfunction

  function bit idle();
    return pending_count == 0 && parked_count == 0 && current == null && !tvalid;
  endfunction

  // Drops the packet in progress, whose remaining beats can never be accepted
  function void abandon();
    if (current != null) begin
      if (beat_index > 0) model.source_truncated(current);
      current = null;
    end
    foreach (parked[c]) begin
      if (parked[c] != null) model.source_truncated(parked[c]);
      parked[c] = null;
    end
    parked_count = 0;
    tvalid = 0;
  endfunction

  function void fill_beat();
    int unsigned base = beat_index * BeatBytes;
    int unsigned left = current.len - base;
    tdata = '0;
    for (int k = 0; k < BeatBytes && k < left; k++) tdata[8*k+:8] = current.data[base+k];
    tlast = (left <= BeatBytes);
    tkeep = tlast && left < BeatBytes ? (64'd1 << left) - 64'd1 : '1;
    tdest = current.chan;
    tuser = current.cls;
  endfunction

  function tb_packet pick(bit [255:0] chan_ready);
    tb_packet p;
    if (urgent.size() > 0) begin
      if (!honor_ready || chan_ready[urgent[0].chan]) begin
        p = urgent.pop_front();
        pending_count--;
        return p;
      end
    end
    for (int i = 0; i < 256; i++) begin
      int unsigned c = (rr_next + i) % 256;
      if (pending[c].size() > 0 && (!honor_ready || chan_ready[c])) begin
        p = pending[c].pop_front();
        pending_count--;
        rr_next = (c + 1) % 256;
        return p;
      end
    end
    return null;
  endfunction

  // Next beat in interleave mode, from the next channel in order or, with
  // stay_on_channel set, from the same channel while its bit allows. A parked
  // packet goes ahead of a new one on its own channel.
  function void pick_beat(bit [255:0] chan_ready);
    for (int i = 0; i < 256; i++) begin
      int unsigned c = (rr_next + i) % 256;
      if (honor_ready && !chan_ready[c]) continue;
      if (parked[c] != null) begin
        current      = parked[c];
        beat_index   = parked_beat[c];
        parked[c]    = null;
        parked_count--;
      end else if (pending[c].size() > 0) begin
        current         = pending[c].pop_front();
        beat_index      = 0;
        first_presented = 0;
        pending_count--;
      end else begin
        continue;
      end
      rr_next = stay_on_channel ? c : (c + 1) % 256;
      return;
    end
  endfunction

  // Sampled values are those of the cycle that ends at this edge
  function void step(longint cycle, bit tready, bit [255:0] chan_ready);

    // Handshake
    if (tvalid && current != null && !first_presented && beat_index == 0) begin
      current.present_cycle = cycle;
      first_presented = 1;
    end
    if (tvalid && tready) begin
      beats_accepted++;
      last_accept_cycle = cycle;
      if (beat_index == 0) begin
        current.accept_cycle = cycle;
        model.source_first_beat(current);
      end
      if (tlast) begin
        current.last_accept_cycle = cycle;
        model.source_last_beat(current);
        current = null;
      end else begin
        beat_index++;
        if (interleave) begin
          parked[current.chan]      = current;
          parked_beat[current.chan] = beat_index;
          parked_count++;
          current = null;
        end
      end
      tvalid = 0;
    end

    // Next beat
    if (tvalid || hold) return;
    if (gap_pct != 0 && ($urandom % 100) < gap_pct) return;
    if (current == null && interleave) begin
      pick_beat(chan_ready);
      if (current == null) return;
    end else if (current == null) begin
      if (pending_count == 0) return;
      current = pick(chan_ready);
      if (current == null) return;
      beat_index = 0;
      first_presented = 0;
    end else if (honor_ready && !chan_ready[current.chan]) begin
      return;
    end
    fill_beat();
    tvalid = 1;
  endfunction
endclass

// =============================================================================
// Sink
// =============================================================================

typedef enum int {
  CR_READY,
  CR_RANDOM,
  CR_STALLED
} tb_chan_ready_e;

class tb_axis_sink;
  int unsigned      inst;
  int unsigned      dir;
  tb_link_model     model;

  // Knobs
  int unsigned      ready_pct = 100;
  tb_chan_ready_e   chan_mode[256];
  int unsigned      toggle_pct = 10;
  int unsigned      late_limit = 3;

  // Drive values
  bit               tready = 1;
  bit [255:0]       chan_ready = '1;

  // Packet assembly
  byte unsigned     buffer[256][$];
  bit               open[256];
  bit               open_cls[256];
  int unsigned      late_beats[256];
  int               random_chans[$];

  // Previous cycle, for the stability rule
  bit               prev_stall;
  bit [BeatW-1:0]   prev_data;
  bit [63:0]        prev_keep;
  bit [7:0]         prev_dest;
  bit [1:0]         prev_user;
  bit               prev_last;

  // Credit return watch
  tb_wire_monitor   credit_wire;
  bit               watch[256];
  longint           watch_base_cells[256];
  longint           watch_base_limit[256];

  longint unsigned  beats_delivered;
  longint unsigned  cells_freed[256];
  longint           last_beat_cycle[256];
  longint           last_delivery_cycle;

  function new(int unsigned inst, tb_link_model model);
    this.inst  = inst;
    this.dir   = 1 - inst;
    this.model = model;
    foreach (chan_mode[c]) chan_mode[c] = CR_READY;
  endfunction

  function void set_mode(int unsigned c, tb_chan_ready_e mode);
    chan_mode[c] = mode;
    random_chans.delete();
    foreach (chan_mode[k]) if (chan_mode[k] == CR_RANDOM) random_chans.push_back(k);
    if (mode == CR_READY) chan_ready[c] = 1;
    if (mode == CR_STALLED) chan_ready[c] = 0;
  endfunction

  function void all_ready();
    foreach (chan_mode[c]) chan_mode[c] = CR_READY;
    random_chans.delete();
    chan_ready = '1;
  endfunction

  // Drops partial packets of an instance that was reset
  function void reset_state();
    foreach (open[c]) begin
      open[c] = 0;
      buffer[c].delete();
    end
    prev_stall = 0;
  endfunction

  function void step(longint cycle, bit tvalid, bit [BeatW-1:0] tdata, bit [63:0] tkeep,
                     bit tlast, bit [7:0] tdest, bit [1:0] tuser);
    int unsigned c = tdest;

    // Stability while stalled
    if (prev_stall) begin
      if (!tvalid)
        tb_fail($sformatf("inst %0d m_axis_tvalid dropped before the beat was taken", inst));
      else if (tdata != prev_data || tkeep != prev_keep || tdest != prev_dest ||
               tuser != prev_user || tlast != prev_last)
        tb_fail($sformatf("inst %0d m_axis beat changed while stalled", inst));
    end
    prev_stall = tvalid && !tready;
    prev_data  = tdata;
    prev_keep  = tkeep;
    prev_dest  = tdest;
    prev_user  = tuser;
    prev_last  = tlast;

    // Beat taken
    if (tvalid && tready) begin
      int unsigned bytes;
      beats_delivered++;
      last_delivery_cycle = cycle;
      last_beat_cycle[c] = cycle;
      if (!chan_ready[c]) begin
        late_beats[c]++;
        if (late_beats[c] > late_limit)
          tb_fail($sformatf("inst %0d chan %0d: %0d beats after rx_chan_ready fell, at most %0d",
                            inst, c, late_beats[c], late_limit));
      end
      if (!tlast && tkeep != '1)
        tb_fail($sformatf("inst %0d chan %0d: non-final beat with TKEEP %h", inst, c, tkeep));
      // An aborted packet may close with an empty beat
      if ((tkeep == '0 && !(tlast && tuser[1])) || ((tkeep + 64'd1) & tkeep) != '0)
        tb_fail($sformatf("inst %0d chan %0d: TKEEP %h not contiguous from byte 0", inst, c, tkeep));
      bytes = $countones(tkeep);
      if (!open[c]) begin
        open[c] = 1;
        open_cls[c] = tuser[0];
      end else if (open_cls[c] != tuser[0] && !tuser[1]) begin
        tb_fail($sformatf("inst %0d chan %0d: TUSER class changed inside a packet", inst, c));
      end
      for (int k = 0; k < bytes; k++) buffer[c].push_back(tdata[8*k+:8]);
      cells_freed[c] += (bytes + CellBytes - 1) / CellBytes;
      if (credit_wire != null && watch[c])
        credit_wire.watch_credit(cycle, c, cells_freed[c] - watch_base_cells[c],
                                 watch_base_limit[c]);
      if (tlast) begin
        model.deliver(dir, c, buffer[c], open_cls[c], tuser[1], cycle);
        buffer[c].delete();
        open[c] = 0;
      end
    end

    // Next ready values
    tready = (ready_pct >= 100) || (($urandom % 100) < ready_pct);
    foreach (random_chans[i]) begin
      int unsigned r = random_chans[i];
      if (($urandom % 100) < toggle_pct) chan_ready[r] = !chan_ready[r];
    end
    for (int k = 0; k < 256; k++) if (chan_ready[k]) late_beats[k] = 0;
  endfunction
endclass
