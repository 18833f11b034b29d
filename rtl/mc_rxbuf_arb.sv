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
    output logic             pick,
    output logic             grant_valid,
    output mc_chan_t         grant_chan,
    output logic     [N-1:0] has_beat
);

  localparam int unsigned NearW = 2;
  localparam int unsigned NearMax = 3;
  localparam int unsigned Slots = 3;

  typedef logic [CntW-1:0] count_t;
  typedef logic [NearW-1:0] near_t;

  function automatic near_t clip(logic [CntW:0] value);
    return (value > (CntW + 1)'(NearMax)) ? near_t'(NearMax) : near_t'(value);
  endfunction

  // ===========================================================================
  // Per-channel near counts
  // ===========================================================================

  // The pick reads only a two-bit count per channel, the beats not yet
  // picked saturated at three. The full count is kept by index and updated a
  // cycle after its events, and each update refreshes the near count of its
  // channel. A near count is never above the true count and is zero exactly
  // when the true count is zero.
  near_t    [      N-1:0] near_q;
  count_t                 count_q   [N];
  logic     [        1:0] inc_q;
  mc_chan_t [        1:0] inc_chan_q;

  logic     [      N-1:0] pick_oh;
  logic     [1:0][N-1:0] inc_oh;

  always_comb begin
    for (int c = 0; c < int'(N); c++) has_beat[c] = near_q[c] != '0;
  end

  mc_rxbuf_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(2)
  ) u_inc_dec (
      .valid(inc_valid),
      .index(inc_chan),
      .hit  (inc_oh)
  );

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic     [N-1:0] eligible;
  logic     [N-1:0] lat_req;
  logic     [N-1:0] request;
  logic     [N-1:0] masked;
  logic     [N-1:0] pool;
  logic     [N-1:0] above;
  logic     [N-1:0] lat_mask_q;
  logic     [N-1:0] bulk_mask_q;
  logic             pick_lat;
  logic             pick_any;
  mc_chan_t         pick_chan;

  always_comb begin
    eligible = chan_ready & has_beat;
    lat_req  = eligible & head_lat;
    pick_lat = |lat_req;
    request  = pick_lat ? lat_req : eligible;
    masked   = request & (pick_lat ? lat_mask_q : bulk_mask_q);
    pool     = (|masked) ? masked : request;
    pick_any = (|request) && !hold;

    // Bits above the lowest pool bit, as a parallel prefix OR
    above    = pool << 1;
    for (int l = 1; l < int'(N); l = l * 2) above = above | (above << l);
    pick_oh = pick_any ? (pool & ~above) : '0;

    pick      = pick_any;
    pick_chan = '0;
    for (int c = 0; c < int'(N); c++) begin
      if (pick_oh[c]) pick_chan = pick_chan | mc_chan_t'(c);
    end
  end

  // ===========================================================================
  // Count update
  // ===========================================================================

  // Slot 0 is last cycle's grant, slots 1 and 2 last cycle's new beats. The
  // first slot naming a channel applies all of that channel's events.
  logic     [Slots-1:0]         ev_valid;
  mc_chan_t [Slots-1:0]         ev_chan;
  logic     [Slots-1:0]         owner;
  count_t   [Slots-1:0]         new_count;
  near_t    [Slots-1:0]         new_near;
  logic     [Slots-1:0][N-1:0] upd_oh;

  always_comb begin
    ev_valid   = {inc_q[1], inc_q[0], grant_valid};
    ev_chan[0] = grant_chan;
    ev_chan[1] = inc_chan_q[0];
    ev_chan[2] = inc_chan_q[1];

    for (int s = 0; s < int'(Slots); s++) begin
      logic [CntW:0] total;
      owner[s] = ev_valid[s];
      for (int j = 0; j < s; j++) if (ev_valid[j] && ev_chan[j] == ev_chan[s]) owner[s] = 1'b0;

      total = (CntW + 1)'(count_q[ev_chan[s]]);
      for (int j = 0; j < int'(Slots); j++) begin
        if (ev_valid[j] && ev_chan[j] == ev_chan[s]) begin
          if (j == 0) total = total - 1'b1;
          else total = total + 1'b1;
        end
      end
      new_count[s] = count_t'(total);
      new_near[s]  = clip(total);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  mc_rxbuf_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(Slots)
  ) u_upd_dec (
      .valid(owner),
      .index(ev_chan),
      .hit  (upd_oh)
  );

  for (genvar c = 0; c < N; c++) begin : g_chan
    logic [Slots-1:0] sel;
    near_t            base;
    logic [  NearW:0] sum;

    // New beats of this cycle count at once, so a beat written into an idle
    // channel is eligible in the next cycle.
    always_comb begin
      for (int s = 0; s < int'(Slots); s++) sel[s] = upd_oh[s][c];
      base = near_q[c];
      for (int s = 0; s < int'(Slots); s++) if (sel[s]) base = new_near[s];
      sum = (NearW + 1)'(base) + (NearW + 1)'(inc_oh[0][c]) + (NearW + 1)'(inc_oh[1][c]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        near_q[c]  <= '0;
        count_q[c] <= '0;
      end else begin
        near_q[c] <= clip((CntW + 1)'(sum)) - near_t'(pick_oh[c]);
        for (int s = 0; s < int'(Slots); s++) if (sel[s]) count_q[c] <= new_count[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_mask_q  <= '0;
      bulk_mask_q <= '0;
      grant_valid <= 1'b0;
      grant_chan  <= '0;
      inc_q       <= '0;
      inc_chan_q  <= '0;
    end else begin
      // Round robin restarts above the channel just served
      if (pick_any && pick_lat) lat_mask_q <= above;
      if (pick_any && !pick_lat) bulk_mask_q <= above;

      grant_valid <= pick_any;
      grant_chan  <= pick_chan;
      inc_q       <= inc_valid;
      inc_chan_q  <= inc_chan;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_oh));

  a_grant_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pick_any |-> |(pick_oh & has_beat));

  for (genvar s = 0; s < Slots; s++) begin : g_slot_check
    a_count_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
      owner[s] |-> new_count[s] <= count_t'(CFG.rx_cells));
  end

`ifndef SYNTHESIS
  // The near count is never above the count of beats not yet picked, and is
  // zero only when that count is zero
  for (genvar c = 0; c < N; c++) begin : g_check
    int unsigned pending;

    always_comb begin
      pending = int'(count_q[c]) + int'(inc_q[0] && inc_chan_q[0] == mc_chan_t'(c)) +
                int'(inc_q[1] && inc_chan_q[1] == mc_chan_t'(c)) -
                int'(grant_valid && grant_chan == mc_chan_t'(c));
    end

    a_near_within_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(near_q[c]) <= pending && ((near_q[c] == '0) == (pending == 0)));
  end
`endif

endmodule
