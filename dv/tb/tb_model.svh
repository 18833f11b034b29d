// =============================================================================
// tb_model.svh : transaction-level link model and scoreboard
// =============================================================================

class tb_link_model;

  // Accepted packets not yet delivered, and those whose SOP is not on the wire
  tb_packet         expected[2][256][$];
  tb_packet         unsent[2][256][$];
  longint unsigned  serial[2][256];

  // Counts per direction
  longint unsigned  accepted[2];
  longint unsigned  delivered[2];
  longint unsigned  aborted[2];
  longint unsigned  lost[2];
  longint unsigned  delivered_bytes[2];
  longint unsigned  truncated[2];
  longint unsigned  skipped[2];
  int               reset_inst = -1;

  // Port statistics per direction and channel, whatever the delivery rules
  longint unsigned  tx_packets[2][256];
  longint unsigned  tx_bytes[2][256];
  longint unsigned  rx_packets[2][256];
  longint unsigned  rx_bytes[2][256];
  longint unsigned  rx_aborts[2][256];
  longint           last_progress;

  tb_wire_monitor   monitor[2];

  // ===========================================================================
  // Source side
  // ===========================================================================

  function void source_first_beat(tb_packet p);
    p.serial = serial[p.dir][p.chan]++;
    expected[p.dir][p.chan].push_back(p);
    unsent[p.dir][p.chan].push_back(p);
    accepted[p.dir]++;
    last_progress = tb_cycle;
  endfunction

  function void source_last_beat(tb_packet p);
    p.complete = 1;
    tx_packets[p.dir][p.chan]++;
    tx_bytes[p.dir][p.chan] += p.len;
    last_progress = tb_cycle;
  endfunction

  // A packet cut short by a reset of its source can only be aborted or lost
  function void source_truncated(tb_packet p);
    p.optional = 1;
    truncated[p.dir]++;
  endfunction

  // ===========================================================================
  // Reset and initialization rules
  // ===========================================================================

  // Packets of the reset instance that its peer has acknowledged in full are
  // held by the peer and must still be delivered. All others may be lost.
  function void instance_reset(int unsigned inst);
    int unsigned dir = inst;
    reset_inst = inst;
    for (int c = 0; c < 256; c++) begin
      foreach (expected[dir][c][i]) begin
        tb_packet p = expected[dir][c][i];
        p.must_deliver = p.complete && p.eop_abs >= 0 && p.eop_epoch == monitor[dir].epoch &&
                         p.eop_abs < monitor[dir].acked_abs;
        if (!p.must_deliver) p.optional = 1;
      end
      unsent[dir][c].delete();
    end
  endfunction

  // At initialization, packets already started on the wire may lose their
  // tails at the receiver. Packets not started are sent in the new epoch.
  function void epoch_started(int unsigned dir, int unsigned epoch);
    for (int c = 0; c < 256; c++) begin
      foreach (expected[dir][c][i]) begin
        tb_packet p = expected[dir][c][i];
        if (p.sop_sent && p.sop_epoch < epoch && !p.must_deliver) p.optional = 1;
      end
      if (reset_inst >= 0 && dir != reset_inst)
        foreach (unsent[dir][c][i]) unsent[dir][c][i].at_risk = 1;
    end
  endfunction

  // ===========================================================================
  // Wire side
  // ===========================================================================

  // Packets of the surviving side that were accepted before the
  // initialization may lose their head in the flushed transmit pipeline and
  // never show an SOP. Such a packet is skipped and may be lost.
  function tb_packet wire_sop(int unsigned dir, int unsigned chan, bit cls,
                              ref byte unsigned first[$], input bit eop);
    while (unsent[dir][chan].size() > 0) begin
      tb_packet p = unsent[dir][chan][0];
      bit same = p.cls == cls && (eop ? p.len == first.size() : p.len > first.size());
      if (same) foreach (first[k]) if (p.data[k] != first[k]) same = 0;
      if (same) return unsent[dir][chan].pop_front();
      if (!p.at_risk) return null;
      void'(unsent[dir][chan].pop_front());
      p.optional = 1;
      skipped[dir]++;
    end
    return null;
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  function bit packet_matches(tb_packet p, ref byte unsigned bytes[$], input bit cls, input bit abort);
    if (abort) begin
      if (!p.optional || bytes.size() > p.len) return 0;
      foreach (bytes[k]) if (bytes[k] != p.data[k]) return 0;
      return 1;
    end
    if (!p.complete || bytes.size() != p.len || cls != p.cls) return 0;
    foreach (bytes[k]) if (bytes[k] != p.data[k]) return 0;
    return 1;
  endfunction

  function void deliver(int unsigned dir, int unsigned chan, ref byte unsigned bytes[$],
                          input bit cls, input bit abort, input longint cycle);
    last_progress = cycle;
    rx_packets[dir][chan]++;
    rx_bytes[dir][chan] += bytes.size();
    if (abort) rx_aborts[dir][chan]++;
    while (expected[dir][chan].size() > 0) begin
      tb_packet p = expected[dir][chan][0];
      if (packet_matches(p, bytes, cls, abort)) begin
        void'(expected[dir][chan].pop_front());
        if (abort) aborted[dir]++;
        else begin
          delivered[dir]++;
          delivered_bytes[dir] += p.len;
        end
        p.deliver_cycle = cycle;
        return;
      end
      if (!p.optional) begin
        tb_fail($sformatf("dir %0d chan %0d: delivered %0d bytes cls %0d abort %0d, expected %s",
                          dir, chan, bytes.size(), cls, abort, p.describe()));
        return;
      end
      void'(expected[dir][chan].pop_front());
      lost[dir]++;
    end
    tb_fail($sformatf("dir %0d chan %0d: delivered %0d bytes cls %0d abort %0d, none expected",
                      dir, chan, bytes.size(), cls, abort));
  endfunction

  function longint unsigned outstanding(int unsigned dir, bit mandatory_only);
    longint unsigned n = 0;
    for (int c = 0; c < 256; c++)
      foreach (expected[dir][c][i]) if (!mandatory_only || !expected[dir][c][i].optional) n++;
    return n;
  endfunction

  function void report();
    for (int d = 0; d < 2; d++)
      $display("model dir %0d: accepted %0d delivered %0d aborted %0d lost %0d truncated %0d skipped %0d outstanding %0d",
               d, accepted[d], delivered[d], aborted[d], lost[d], truncated[d], skipped[d],
               outstanding(d, 0));
  endfunction
endclass

// =============================================================================
// Channel statistics at the ports
// =============================================================================

typedef struct {
  longint       cycle;
  int unsigned  packets;
  int unsigned  bytes;
  int unsigned  aborts;
} tb_stat_beat_t;

// Every beat at the AXI4-Stream ports of an instance, and the clears applied
// to its counters, so that the value of any counter can be predicted for the
// cycle a read samples it. Side 0 is the input (COUNTER 0 and 1), side 1 the
// output (COUNTER 2 to 4).
class tb_stat_model;
  tb_stat_beat_t    beats[2][2][256][$];
  longint           cleared[2][5][256];

  // Input length as the interface specification defines it
  static function int unsigned input_length(bit [63:0] keep, bit last);
    if (!last) return 64;
    for (int k = 63; k >= 0; k--) if (keep[k]) return k + 1;
    return 1;
  endfunction

  function void input_beat(int unsigned inst, longint cycle, bit [7:0] chan, bit [63:0] keep,
                           bit last);
    tb_stat_beat_t b;
    b.cycle   = cycle;
    b.packets = last;
    b.bytes   = input_length(keep, last);
    b.aborts  = 0;
    beats[inst][0][chan].push_back(b);
  endfunction

  function void output_beat(int unsigned inst, longint cycle, bit [7:0] chan, bit [63:0] keep,
                            bit last, bit aborted);
    tb_stat_beat_t b;
    b.cycle   = cycle;
    b.packets = last;
    b.bytes   = $countones(keep);
    b.aborts  = last && aborted;
    beats[inst][1][chan].push_back(b);
  endfunction

  static function int unsigned field(tb_stat_beat_t b, int unsigned counter);
    case (counter)
      0, 2:    return b.packets;
      1, 3:    return b.bytes;
      default: return b.aborts;
    endcase
  endfunction

  // Value of a counter that counts every beat up to and including cycle upto
  function longint unsigned expected(int unsigned inst, int unsigned counter, int unsigned chan,
                                     longint upto);
    longint unsigned sum = 0;
    int unsigned side = counter < 2 ? 0 : 1;
    foreach (beats[inst][side][chan][i]) begin
      tb_stat_beat_t b = beats[inst][side][chan][i];
      if (b.cycle > cleared[inst][counter][chan] && b.cycle <= upto) sum += field(b, counter);
    end
    return sum;
  endfunction

  // Every beat ever seen, clears ignored
  function longint unsigned total(int unsigned inst, int unsigned counter, int unsigned chan);
    longint unsigned sum = 0;
    int unsigned side = counter < 2 ? 0 : 1;
    foreach (beats[inst][side][chan][i]) sum += field(beats[inst][side][chan][i], counter);
    return sum;
  endfunction

  function void clear(int unsigned inst, int unsigned counter, int unsigned chan, longint upto);
    if (upto > cleared[inst][counter][chan]) cleared[inst][counter][chan] = upto;
  endfunction

  function void clear_channel(int unsigned inst, int unsigned chan, longint upto);
    for (int k = 0; k < 5; k++) clear(inst, k, chan, upto);
  endfunction

  function longint unsigned beat_count(int unsigned inst, int unsigned side);
    longint unsigned n = 0;
    for (int c = 0; c < 256; c++) n += beats[inst][side][c].size();
    return n;
  endfunction
endclass
