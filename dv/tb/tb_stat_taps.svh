// =============================================================================
// tb_stat_taps.svh : port taps for the statistics tests
// =============================================================================

localparam longint ClockPs = 3000;

// Beats of the cycle that ends at a rising edge, taken at that edge before any
// input changes. The cycle gets the number that tb_cycle has after the edge,
// which is how the APB driver numbers the transfers it completes.
tb_stat_model     stat_model = new();
longint unsigned  stat_errors_seen[2];
longint unsigned  stat_flits_seen[2];
longint unsigned  stat_replayed_seen[2];
int               stat_last_seq[2] = '{-1, -1};
longint unsigned  stat_go_backs[2];
longint unsigned  stat_hit_naks[2];

always @(posedge clk) begin
  longint cycle;
  cycle = ($time + ClockPs / 2) / ClockPs;
  for (int i = 0; i < 2; i++) begin
    if (s_tvalid[i] === 1'b1 && s_tready[i] === 1'b1)
      stat_model.input_beat(i, cycle, s_tdest[i], s_tkeep[i], s_tlast[i]);
    if (m_tvalid[i] === 1'b1 && m_tready[i] === 1'b1)
      stat_model.output_beat(i, cycle, m_tdest[i], m_tkeep[i], m_tlast[i], m_tuser[i][1]);
  end
end

// The rising edge steps the monitor and then the lane model on one column, so
// the falling edge sees the flit decoded from it and whether that column was
// hit. A column is a whole flit at x8, where stats_compare runs.
always @(negedge clk) begin
  for (int d = 0; d < 2; d++) begin
    tb_wire_monitor mon;
    bit decoded, hit;
    int unsigned ahead;
    mon     = env.monitor[d];
    decoded = mon.flits != stat_flits_seen[d];
    hit     = env.lane[d].random_errors != stat_errors_seen[d];
    if (decoded && mon.slot_hdr.ftype inside {FT_DATA, FT_DATA_NAK}) begin
      // A replayed flit at or behind the last data flit starts a go-back
      if (mon.replayed_flits != stat_replayed_seen[d] && stat_last_seq[d] >= 0) begin
        ahead = (int'(mon.slot_hdr.seq) - stat_last_seq[d] + 1024) % 1024;
        if (ahead == 0 || ahead >= 512) stat_go_backs[d]++;
      end
      stat_last_seq[d] = mon.slot_hdr.seq;
    end
    if (decoded && hit && mon.slot_hdr.ftype[FtNakBit]) stat_hit_naks[d]++;
    stat_flits_seen[d]    = mon.flits;
    stat_replayed_seen[d] = mon.replayed_flits;
    stat_errors_seen[d]   = env.lane[d].random_errors;
  end
end
