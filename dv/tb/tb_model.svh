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
