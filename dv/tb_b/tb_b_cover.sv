// =============================================================================
// tb_b_cover.sv : cover points of the build B testbench
// =============================================================================

module tb_b_cover
  import mc_pkg::*;
  import tb_pkg::*;
(
    input logic clk
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Chans = 256;
  localparam int unsigned BurstFrames = 8;
  localparam int unsigned MinDryChans = 8;
  localparam int unsigned ReplayHold = 64;
  localparam int unsigned NakReplayWindow = 2000;

  // ===========================================================================
  // Events from the forward wire monitor and the sideband decoders
  // ===========================================================================

  logic seq_wrap;
  logic limit_wrap;
  logic nak_frame;
  logic replay;
  logic replay_after_nak;
  logic retrain_in_replay;
  logic width_x4;
  logic width_x2;
  logic crc_burst_dry;
  logic rx_stall_open;
  logic tx_stall_pending;

  longint unsigned seq_wraps_seen;
  longint unsigned replayed_seen;
  longint unsigned bad_seen;
  longint unsigned good_seen;
  int unsigned     naks_seen;
  int unsigned     burst;
  longint          last_nak = -1_000_000;
  longint          last_replay = -1_000_000;
  bit              was_active;
  longint          limit_turns[Chans];
  int unsigned     probe;

  // Bulk channels that have sent records and hold less than a two-record
  // burst of credit, against those that still hold more
  function automatic bit credit_dry();
    int unsigned dry = 0;
    int unsigned wet = 0;
    tb_wire_monitor mon;
    mon = tb_top_b.env.monitor[0];
    for (int c = 0; c < Chans; c++) begin
      if (!mon.sent_valid[c] || mon.consumed_abs[c] == 0) continue;
      if (CredW'(mon.limit[c] - mon.consumed[c]) > 1) wet++;
      else dry++;
    end
    return wet == 0 && dry >= MinDryChans;
  endfunction

  always @(posedge clk) begin
    tb_wire_monitor mon;
    longint         turns;
    mon   = tb_top_b.env.monitor[0];
    probe <= (probe + 1) % Chans;

    // Sequence wrap at 1,024 and limit wrap at 4,096, one channel a cycle
    seq_wrap <= mon.seq_wraps != seq_wraps_seen;
    seq_wraps_seen = mon.seq_wraps;
    turns = mon.limit_abs[probe] / 4096;
    limit_wrap <= turns > limit_turns[probe];
    limit_turns[probe] = turns;

    // NAK frame at the pins of mc_top_tx, and the resend on the lanes
    nak_frame <= tb_top_b.sb_seen.nak_cycles.size() != naks_seen;
    if (tb_top_b.sb_seen.nak_cycles.size() != naks_seen) last_nak = tb_cycle;
    naks_seen = tb_top_b.sb_seen.nak_cycles.size();
    replay <= mon.replayed_flits != replayed_seen;
    replay_after_nak <= mon.replayed_flits != replayed_seen && tb_cycle - last_nak < NakReplayWindow;
    if (mon.replayed_flits != replayed_seen) last_replay = tb_cycle;
    replayed_seen = mon.replayed_flits;

    // Link leaves the active state with a replay in progress
    retrain_in_replay <= was_active && !mon.active && tb_cycle - last_replay < ReplayHold;
    was_active = mon.active;

    // Degraded widths
    width_x4 <= mon.active && mon.width_code == 2;
    width_x2 <= mon.active && mon.width_code == 1;

    // Run of frames with a bad CRC-8 at mc_top_tx while the bulk channels
    // are out of credit
    crc_burst_dry <= 1'b0;
    if (tb_top_b.sb_seen.good != good_seen) burst = 0;
    if (tb_top_b.sb_seen.bad_crc != bad_seen) begin
      if (credit_dry()) burst++;
      else burst = 0;
      if (burst == BurstFrames) crc_burst_dry <= 1'b1;
    end
    good_seen = tb_top_b.sb_seen.good;
    bad_seen  = tb_top_b.sb_seen.bad_crc;

    // Port stalls
    rx_stall_open <= !tb_top_b.rx_chan_ready[probe] && tb_top_b.env.sink[1].open[probe];
    tx_stall_pending <= !tb_top_b.tx_chan_ready[probe] &&
        tb_top_b.env.source[0].pending[probe].size() > 0;
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_seq_wrap: cover property (@(posedge clk) seq_wrap);
  c_limit_wrap: cover property (@(posedge clk) limit_wrap);
  c_nak_frame: cover property (@(posedge clk) nak_frame);
  c_nak_replay: cover property (@(posedge clk) replay_after_nak);
  c_replay: cover property (@(posedge clk) replay);
  c_retrain_in_replay: cover property (@(posedge clk) retrain_in_replay);
  c_degrade_x4: cover property (@(posedge clk) width_x4);
  c_degrade_x2: cover property (@(posedge clk) width_x2);
  c_sb_crc_burst_dry: cover property (@(posedge clk) crc_burst_dry);
  c_rx_stall_open: cover property (@(posedge clk) rx_stall_open);
  c_tx_stall_pending: cover property (@(posedge clk) tx_stall_pending);

endmodule
