// =============================================================================
// mc_rxbuf_arb.sv : receive output arbiter over per-channel beats
// =============================================================================

module mc_rxbuf_arb
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned CntW = $clog2(CFG.rx_cells + 1)
) (
    input  logic             clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     [N-1:0] chan_ready,
    input  logic     [N-1:0] head_lat,
    input  logic             hold,
    input  logic     [  1:0] inc_valid,
    input  mc_chan_t [  1:0] inc_chan,
    input  logic             pop_valid,
    input  mc_chan_t         pop_chan,
    output logic             pick,
    output logic             grant_valid,
    output mc_chan_t         grant_chan,
    output logic     [N-1:0] has_beat
);

  // Beats of one channel picked and not yet accepted at the port
  localparam int unsigned OutLimit = 2;
  localparam int unsigned OutW = $clog2(OutLimit + 1);

  // ===========================================================================
  // Per-channel counts
  // ===========================================================================

  logic [N-1:0][CntW-1:0] beats_q;
  logic [N-1:0][OutW-1:0] outst_q;
  logic [  1:0][   N-1:0] inc_oh;
  logic [N-1:0]           pop_oh;
  logic [N-1:0]           pick_oh;

  always_comb begin
    inc_oh = '0;
    pop_oh = '0;
    inc_oh[0][inc_chan[0]] = inc_valid[0];
    inc_oh[1][inc_chan[1]] = inc_valid[1];
    pop_oh[pop_chan] = pop_valid;
    for (int c = 0; c < int'(N); c++) has_beat[c] = beats_q[c] != '0;
  end

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic     [N-1:0] room_ok;
  logic     [N-1:0] eligible;
  logic     [N-1:0] lat_req;
  logic     [N-1:0] request;
  logic     [N-1:0] masked;
  logic     [N-1:0] pool;
  logic     [N-1:0] lat_mask_q;
  logic     [N-1:0] bulk_mask_q;
  logic             pick_lat;
  logic             pick_any;
  mc_chan_t         pick_chan;

  always_comb begin
    for (int c = 0; c < int'(N); c++) begin
      room_ok[c] = (outst_q[c] < OutW'(OutLimit)) || pop_oh[c];
    end
    eligible  = chan_ready & has_beat & room_ok;
    lat_req   = eligible & head_lat;
    pick_lat  = |lat_req;
    request   = pick_lat ? lat_req : eligible;
    masked    = request & (pick_lat ? lat_mask_q : bulk_mask_q);
    pool      = (|masked) ? masked : request;
    pick_any  = (|request) && !hold;
    pick_oh   = pick_any ? (pool & (~pool + N'(1))) : '0;

    pick      = pick_any;
    pick_chan = '0;
    for (int c = 0; c < int'(N); c++) begin
      if (pick_oh[c]) pick_chan = pick_chan | mc_chan_t'(c);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q     <= '0;
      outst_q     <= '0;
      lat_mask_q  <= '0;
      bulk_mask_q <= '0;
      grant_valid <= 1'b0;
      grant_chan  <= '0;
    end else begin
      for (int c = 0; c < int'(N); c++) begin
        beats_q[c] <= beats_q[c] - CntW'(pick_oh[c]) + CntW'(inc_oh[0][c]) + CntW'(inc_oh[1][c]);
        outst_q[c] <= outst_q[c] + OutW'(pick_oh[c]) - OutW'(pop_oh[c]);
      end

      // Round robin restarts above the channel just served
      if (pick_any && pick_lat) lat_mask_q <= ~(pick_oh | (pick_oh - N'(1)));
      if (pick_any && !pick_lat) bulk_mask_q <= ~(pick_oh | (pick_oh - N'(1)));

      grant_valid <= pick_any;
      grant_chan  <= pick_chan;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_oh));

  a_pop_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> outst_q[pop_chan] != '0);

  a_beats_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    inc_valid[0] |-> beats_q[inc_chan[0]] < CntW'(CFG.rx_cells - 1));

  a_grant_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pick_any |-> |(pick_oh & has_beat));

endmodule
