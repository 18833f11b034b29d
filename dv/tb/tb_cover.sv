// =============================================================================
// tb_cover.sv : cover points of the build A testbench
// =============================================================================

module tb_cover
  import mc_pkg::*;
  import tb_pkg::*;
(
    input logic clk
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Chans = 256;
  localparam int unsigned ReplayHold = 64;
  localparam int unsigned NakReplayWindow = 2000;

  // ===========================================================================
  // Events per direction, taken from the wire monitors and the port drivers
  // ===========================================================================

  // Direction d is sent by instance d and received by instance 1 - d
  logic [1:0] seq_wrap;
  logic [1:0] limit_wrap;
  logic [1:0] nak_sent;
  logic [1:0] replay;
  logic [1:0] replay_after_nak;
  logic [1:0] retrain_in_replay;
  logic [1:0] width_x4;
  logic [1:0] width_x2;
  logic [1:0] rx_stall_open;
  logic [1:0] tx_stall_pending;
  logic [1:0] latency_in_bulk;

  longint unsigned seq_wraps_seen  [2];
  longint unsigned nak_flits_seen  [2];
  longint unsigned replayed_seen   [2];
  longint          last_replay     [2] = '{-1_000_000, -1_000_000};
  longint          last_nak        [2] = '{-1_000_000, -1_000_000};
  bit              was_active      [2];
  longint          limit_turns     [2][Chans];
  bit              bulk_open       [2][Chans];
  int unsigned     bulk_open_count [2];
  int unsigned     probe;

  always @(posedge clk) begin
    probe <= (probe + 1) % Chans;
    for (int d = 0; d < 2; d++) begin
      tb_wire_monitor mon;
      tb_wire_monitor back;
      tb_axis_sink    sink;
      tb_axis_source  source;
      int unsigned    rx;
      longint         turns;
      mon    = tb_top.env.monitor[d];
      back   = tb_top.env.monitor[1-d];
      sink   = tb_top.env.sink[1-d];
      source = tb_top.env.source[d];
      rx     = 1 - d;

      // Sequence wrap at 1,024 and limit wrap at 4,096, one channel a cycle
      seq_wrap[d] <= mon.seq_wraps != seq_wraps_seen[d];
      seq_wraps_seen[d] = mon.seq_wraps;
      turns = mon.limit_abs[probe] / 4096;
      limit_wrap[d] <= turns > limit_turns[d][probe];
      limit_turns[d][probe] = turns;

      // NAK flits leave instance rx on the back wire and the resend follows
      // on this wire
      nak_sent[d] <= back.nak_flits != nak_flits_seen[d];
      if (back.nak_flits != nak_flits_seen[d]) last_nak[d] = tb_cycle;
      nak_flits_seen[d] = back.nak_flits;
      replay[d] <= mon.replayed_flits != replayed_seen[d];
      replay_after_nak[d] <= mon.replayed_flits != replayed_seen[d] &&
          tb_cycle - last_nak[d] < NakReplayWindow;
      if (mon.replayed_flits != replayed_seen[d]) last_replay[d] = tb_cycle;
      replayed_seen[d] = mon.replayed_flits;

      // Link leaves the active state with a replay in progress
      retrain_in_replay[d] <= was_active[d] && !mon.active &&
          tb_cycle - last_replay[d] < ReplayHold;
      was_active[d] = mon.active;

      // Degraded widths
      width_x4[d] <= mon.active && mon.width_code == 2;
      width_x2[d] <= mon.active && mon.width_code == 1;

      // Consumer stalls a channel with part of a packet delivered
      rx_stall_open[d] <= !tb_top.rx_chan_ready[rx][probe] && sink.open[probe];

      // Transmitter holds back a channel with packets waiting for it
      tx_stall_pending[d] <= !tb_top.tx_chan_ready[d][probe] && source.pending[probe].size() > 0;

      // Latency-class beat at the output while a bulk packet is open
      latency_in_bulk[d] <= 1'b0;
      if (tb_top.m_tvalid[rx] && tb_top.m_tready[rx] && tb_top.rst_n[rx]) begin
        int unsigned dest;
        bit          cls;
        dest = tb_top.m_tdest[rx];
        cls  = tb_top.m_tuser[rx][0];
        if (cls && bulk_open_count[d] > (bulk_open[d][dest] ? 1 : 0)) latency_in_bulk[d] <= 1'b1;
        if (bulk_open[d][dest]) bulk_open_count[d]--;
        bulk_open[d][dest] = !cls && !tb_top.m_tlast[rx];
        if (bulk_open[d][dest]) bulk_open_count[d]++;
      end
      if (!tb_top.rst_n[rx]) begin
        foreach (bulk_open[d][c]) bulk_open[d][c] = 0;
        bulk_open_count[d] = 0;
      end
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  for (genvar d = 0; d < 2; d++) begin : g_dir
    c_seq_wrap: cover property (@(posedge clk) seq_wrap[d]);
    c_limit_wrap: cover property (@(posedge clk) limit_wrap[d]);
    c_nak_sent: cover property (@(posedge clk) nak_sent[d]);
    c_nak_replay: cover property (@(posedge clk) replay_after_nak[d]);
    c_replay: cover property (@(posedge clk) replay[d]);
    c_retrain_in_replay: cover property (@(posedge clk) retrain_in_replay[d]);
    c_degrade_x4: cover property (@(posedge clk) width_x4[d]);
    c_degrade_x2: cover property (@(posedge clk) width_x2[d]);
    c_rx_stall_open: cover property (@(posedge clk) rx_stall_open[d]);
    c_tx_stall_pending: cover property (@(posedge clk) tx_stall_pending[d]);
    c_latency_in_bulk: cover property (@(posedge clk) latency_in_bulk[d]);
  end

endmodule
