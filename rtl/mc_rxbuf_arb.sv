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
    input  logic                    clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     [N-1:0]        chan_ready,
    input  logic     [N-1:0]        flag_req,
    input  logic     [N-1:0]        flag_cls,
    input  logic                    hold,
    input  logic     [  1:0][N-1:0] inc_oh,
    input  logic     [  1:0]        inc_cls,
    input  logic                    ahead_cls,
    output logic                    pick,
    output logic                    grant_valid,
    output mc_chan_t                grant_chan,
    output logic                    grant_lat,
    output logic                    flag_grant,
    output logic     [N-1:0]        flag_take,
    output logic     [N-1:0]        has_beat,
    output logic     [N-1:0]        has_two
);

  typedef logic [CntW-1:0] count_t;

  // ===========================================================================
  // Pick
  // ===========================================================================

  logic     [N-1:0] head_lat_q;
  logic     [N-1:0] eligible;
  logic     [N-1:0] lat_req;
  logic     [N-1:0] request;
  logic     [N-1:0] masked;
  logic     [N-1:0] pool;
  logic     [N-1:0] above;
  logic     [N-1:0] pick_oh;
  logic     [N-1:0] beat_oh;
  logic     [N-1:0] lat_mask_q;
  logic     [N-1:0] bulk_mask_q;
  logic             pick_lat;
  logic             pick_any;
  logic             pick_flag;
  mc_chan_t         pick_chan;

  // A channel with a flag beat requests with the class of that beat. Its
  // ready bit comes masked, so its own beats wait until the flag is taken.
  always_comb begin
    eligible = (chan_ready & has_beat) | flag_req;
    lat_req  = (chan_ready & has_beat & head_lat_q) | (flag_req & flag_cls);
    pick_lat = |lat_req;
    request  = pick_lat ? lat_req : eligible;
    masked   = request & (pick_lat ? lat_mask_q : bulk_mask_q);
    pool     = (|masked) ? masked : request;
    pick_any = (|request) && !hold;

    // Bits above the lowest pool bit, as a parallel prefix OR
    above    = pool << 1;
    for (int l = 1; l < int'(N); l = l * 2) above = above | (above << l);
    pick_oh   = pick_any ? (pool & ~above) : '0;
    flag_take = pick_oh & flag_req;
    beat_oh   = pick_oh & ~flag_req;
    pick_flag = |flag_take;

    pick      = pick_any;
    pick_chan = '0;
    for (int c = 0; c < int'(N); c++) begin
      if (pick_oh[c]) pick_chan = pick_chan | mc_chan_t'(c);
    end
  end

  // ===========================================================================
  // Per-channel beat counts
  // ===========================================================================

  // Each channel counts its beats not yet picked. The count moves by one
  // step between minus one and plus two, and every outcome is prepared from
  // registers and the new beats, so the late pick only selects among them.
  count_t [N-1:0] count_q;
  logic   [N-1:0] next_lat_q;
  logic   [N-1:0] grant_oh_q;

  for (genvar c = 0; c < N; c++) begin : g_chan
    logic   inc_one;
    logic   inc_two;
    count_t count_inc1;
    count_t count_inc2;
    count_t count_dec1;
    count_t count_pick;
    count_t count_keep;
    logic   busy_pick;
    logic   busy_keep;
    logic   only_head;
    logic   new_first;
    logic   cls_first;
    logic   lat_pick;
    logic   lat_keep;
    logic   next_lat;

    assign has_two[c] = count_q[c] > count_t'(1);

    always_comb begin
      inc_one    = inc_oh[0][c] ^ inc_oh[1][c];
      inc_two    = inc_oh[0][c] & inc_oh[1][c];
      count_inc1 = count_q[c] + count_t'(1);
      count_inc2 = count_q[c] + count_t'(2);
      count_dec1 = count_q[c] - count_t'(1);

      // A beat arriving in the cycle of a pick keeps the channel busy
      if (inc_two) begin
        count_pick = count_inc1;
        count_keep = count_inc2;
      end else if (inc_one) begin
        count_pick = count_q[c];
        count_keep = count_inc1;
      end else begin
        count_pick = count_dec1;
        count_keep = count_q[c];
      end
      busy_pick = inc_two || inc_one || has_two[c];
      busy_keep = inc_two || inc_one || has_beat[c];
    end

    // Class of the head beat and of the beat behind it. A new beat that
    // becomes one of the two is taken directly. The head register of the
    // reader follows a pick by two cycles, so a granted beat instead brings
    // the class of the beat two behind it, which is the beat behind the new
    // head.
    always_comb begin
      only_head = has_beat[c] && !has_two[c];
      new_first = inc_oh[0][c] || inc_oh[1][c];
      cls_first = inc_oh[0][c] ? inc_cls[0] : inc_cls[1];
      lat_pick  = (only_head && new_first) ? cls_first : grant_oh_q[c] ? ahead_cls : next_lat_q[c];
      lat_keep  = (!has_beat[c] && new_first) ? cls_first : head_lat_q[c];
      if (!has_beat[c] && inc_two) next_lat = inc_cls[1];
      else if (only_head && new_first) next_lat = cls_first;
      else if (grant_oh_q[c]) next_lat = ahead_cls;
      else next_lat = next_lat_q[c];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[c]    <= '0;
        has_beat[c]   <= 1'b0;
        head_lat_q[c] <= 1'b0;
        next_lat_q[c] <= 1'b0;
      end else begin
        if (beat_oh[c]) begin
          count_q[c]    <= count_pick;
          has_beat[c]   <= busy_pick;
          head_lat_q[c] <= lat_pick;
        end else begin
          count_q[c]    <= count_keep;
          has_beat[c]   <= busy_keep;
          head_lat_q[c] <= lat_keep;
        end
        next_lat_q[c] <= next_lat;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_mask_q  <= '0;
      bulk_mask_q <= '0;
      grant_valid <= 1'b0;
      grant_chan  <= '0;
      grant_lat   <= 1'b0;
      flag_grant  <= 1'b0;
      grant_oh_q  <= '0;
    end else begin
      // Round robin restarts above the channel just served
      if (pick_any && pick_lat) lat_mask_q <= above;
      if (pick_any && !pick_lat) bulk_mask_q <= above;

      grant_valid <= pick_any && !pick_flag;
      grant_chan  <= pick_chan;
      grant_lat   <= pick_lat;
      flag_grant  <= pick_flag;
      grant_oh_q  <= beat_oh;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_oh));

  a_grant_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pick_any |-> |(pick_oh & (has_beat | flag_req)));

  a_flag_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) (chan_ready & flag_req) == '0);

  for (genvar c = 0; c < N; c++) begin : g_check
    a_count_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[c] <= count_t'(CFG.rx_cells));

    a_busy_flag :
    assert property (@(posedge clk) disable iff (!rst_n) has_beat[c] == (count_q[c] != '0));
  end

endmodule
