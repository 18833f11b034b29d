// =============================================================================
// mc_rxbuf_out.sv : receive read pipeline and output queue
// =============================================================================

module mc_rxbuf_out
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned Banks = CFG.rx_banks,
    localparam int unsigned Cells = CFG.rx_cells,
    localparam int unsigned PtrW = $clog2(Cells),
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned AddrW = PtrW - BankW,
    localparam int unsigned BeatDescW = 2 * PtrW + 10,
    localparam int unsigned Plans = 4,
    localparam int unsigned SrcW = 2,
    localparam int unsigned BeatSrcs = 5,
    localparam int unsigned BeatSrcW = $clog2(BeatSrcs)
) (
    input  logic                                              clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     [        N-1:0]                          rx_chan_ready,
    input  logic     [          1:0]                          beat_done,
    input  mc_chan_t [          1:0]                          beat_chan,
    input  logic     [          1:0][BeatDescW-1:0]           beat_new,
    input  mc_chan_t [ BeatSrcs-1:0]                          src_chan,
    input  logic     [          1:0][ BeatSrcW-1:0]           beat_src,
    input  logic     [          1:0][     PtrW-1:0]           beat_link,
    input  logic     [    Plans-1:0][          1:0]           plan_done,
    input  logic     [    Plans-1:0][          1:0][SrcW-1:0] plan_src,
    input  logic     [    Plans-1:0]                          plan_sel,
    input  logic                                              close_now,
    input  logic                                              close_beat,
    output logic     [          1:0]                          head_direct,
    input  logic     [        N-1:0]                          flag,
    input  logic     [        N-1:0]                          flag_cls,
    input  logic     [    Cells-1:0]                          tail_abort,
    output logic     [        N-1:0]                          flag_take,
    output logic     [        N-1:0]                          chan_busy,
    output logic                                              link_re,
    output logic     [     PtrW-1:0]                          link_raddr,
    input  logic     [BeatDescW-1:0]                          link_rdata,
    input  mc_cell_t [    Banks-1:0]                          bank_rdata,
    output logic     [          2:0]                          rd_en,
    output logic     [          2:0][     PtrW-1:0]           rd_ptr,
    output logic     [    Banks-1:0]                          read_banks,
    output logic     [          1:0]                          rd_free,
    output logic     [          1:0]                          rd_credit,
    output logic     [          1:0][     PtrW-1:0]           rd_free_ptr,
    output mc_chan_t                                          rd_free_chan,
    output logic                                              m_tvalid,
    input  logic                                              m_tready,
    output logic     [    BeatW-1:0]                          m_tdata,
    output logic     [BeatBytes-1:0]                          m_tkeep,
    output logic                                              m_tlast,
    output logic     [    ChanW-1:0]                          m_tdest,
    output logic     [          1:0]                          m_tuser
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned HalfBytes = BeatBytes / 2;

  typedef logic [PtrW-1:0] ptr_t;

  // Same layout as the descriptor built by the writer in mc_rxbuf
  typedef struct packed {
    ptr_t       cell_a;
    ptr_t       cell_b;
    logic       two;
    logic [4:0] len_m1;
    logic       last;
    logic       aborted;
    logic       marker;
    logic       cls;
  } beat_t;

  typedef struct packed {
    logic [BeatW-1:0]     data;
    logic [BeatBytes-1:0] keep;
    logic                 last;
    mc_chan_t             dest;
    logic [1:0]           user;
  } out_beat_t;

  // Each helper reads one field of the pointer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankW-1:0] bank_of(ptr_t ptr);
    return ptr[PtrW-1:AddrW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [Banks-1:0] bank_bit(ptr_t ptr);
    logic [Banks-1:0] mask;
    mask = '0;
    mask[bank_of(ptr)] = 1'b1;
    return mask;
  endfunction

  function automatic logic [HalfBytes-1:0] half_keep(logic [4:0] len_m1);
    logic [HalfBytes-1:0] keep;
    for (int k = 0; k < int'(HalfBytes); k++) keep[k] = k <= int'(len_m1);
    return keep;
  endfunction

  logic     [N-1:0] has_beat;
  logic             grant_valid;
  mc_chan_t         grant_chan;
  beat_t    [  1:0] written;
  beat_t            stored;

  assign written[0] = beat_t'(beat_new[0]);
  assign written[1] = beat_t'(beat_new[1]);
  assign stored = beat_t'(link_rdata);

  // ===========================================================================
  // Closing beats by source
  // ===========================================================================

  // The check selects its plan late, so the per-channel enables of the
  // closing beats are decoded from the registered channel of each source and
  // the plan choice only gates them
  localparam int unsigned CloseSrc = BeatSrcs - 1;

  logic [BeatSrcs-1:0][       N-1:0] src_oh;
  logic [BeatSrcs-1:0]               src_empty;
  logic [BeatSrcs-1:0]               src_read;
  logic [         1:0][BeatSrcs-1:0] done_src;
  logic [         1:0][BeatSrcs-1:0] direct_src;
  logic                              second_same;
  logic [         1:0][       N-1:0] inc_oh;

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(BeatSrcs)
  ) u_src_dec (
      .valid('1),
      .index(src_chan),
      .hit  (src_oh)
  );

  // The second of two beats of one channel always links behind the first
  logic [Plans-1:0] plan_same;

  always_comb begin
    for (int p = 0; p < int'(Plans); p++) begin
      plan_same[p] = plan_done[p][0] && src_chan[plan_src[p][0]] == src_chan[plan_src[p][1]];
    end
  end

  always_comb begin
    done_src    = '0;
    direct_src  = '0;
    second_same = 1'b0;
    if (close_now) begin
      done_src[0][CloseSrc]   = close_beat;
      direct_src[0][CloseSrc] = close_beat && src_empty[CloseSrc];
    end else begin
      for (int p = 0; p < int'(Plans); p++) begin
        if (plan_sel[p] && plan_done[p][1] && plan_same[p]) second_same = 1'b1;
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < int'(CloseSrc); j++) begin
            if (plan_sel[p] && plan_done[p][i] && plan_src[p][i] == SrcW'(j)) begin
              done_src[i][j]   = 1'b1;
              direct_src[i][j] = src_empty[j] && !(i == 1 && plan_same[p]);
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      head_direct[i] = |direct_src[i];
      inc_oh[i]      = '0;
      for (int j = 0; j < int'(BeatSrcs); j++) begin
        if (done_src[i][j]) inc_oh[i] = inc_oh[i] | src_oh[j];
      end
    end
  end

  // ===========================================================================
  // Output arbiter
  // ===========================================================================

  beat_t               head_q     [N];
  logic  [      N-1:0] has_two;
  logic                grant_lat;
  logic                ahead_cls;
  logic                arb_hold;
  logic                pick;
  logic                pop;
  logic  [OutCntW-1:0] resv_q;
  logic                out_full;
  beat_t               cur;
  logic                cur_shared;

  assign pop        = m_tvalid && m_tready;
  assign out_full   = (resv_q - OutCntW'(pop)) >= OutCntW'(OutDepth);
  assign cur_shared = grant_valid && cur.two && (bank_of(cur.cell_a) == bank_of(cur.cell_b));

  // A shared-bank pair reads its second cell in the next cycle
  assign arb_hold   = out_full || cur_shared;

  // The beats of a channel wait behind its flag beat
  logic flag_grant;

  mc_rxbuf_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .chan_ready (rx_chan_ready & ~flag),
      .flag_req   (rx_chan_ready & flag),
      .flag_cls   (flag_cls),
      .hold       (arb_hold),
      .inc_oh     (inc_oh),
      .inc_cls    ({written[1].cls, written[0].cls}),
      .ahead_cls  (ahead_cls),
      .pick       (pick),
      .grant_valid(grant_valid),
      .grant_chan (grant_chan),
      .grant_lat  (grant_lat),
      .flag_grant (flag_grant),
      .flag_take  (flag_take),
      .has_beat   (has_beat),
      .has_two    (has_two)
  );

  assign chan_busy = has_beat;

  // Class of the beat two behind the granted one. A beat that closes with two
  // beats of its channel not yet picked ahead of it is recorded at the first
  // cell of the earlier one, before the reader gets there.
  logic [BeatSrcs-1:0] src_one;
  logic [BeatSrcs-1:0] src_two;
  logic [         1:0] beat_far;

  always_comb begin
    for (int j = 0; j < int'(BeatSrcs); j++) begin
      src_one[j] = has_beat[src_chan[j][ChanIdxW-1:0]];
      src_two[j] = has_two[src_chan[j][ChanIdxW-1:0]];
    end
    beat_far[0] = |(done_src[0] & src_two);
    beat_far[1] = second_same ? |(done_src[1] & src_one) : |(done_src[1] & src_two);
  end

  mc_rxbuf_ahead #(
      .CFG(CFG)
  ) u_ahead (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_done(beat_done),
      .beat_chan(beat_chan),
      .beat_cls ({written[1].cls, written[0].cls}),
      .beat_link(beat_link),
      .beat_far (beat_far),
      .read_ptr (cur.cell_a),
      .ahead_cls(ahead_cls)
  );

  // ===========================================================================
  // Flag beats
  // ===========================================================================

  // A flag beat takes the grant slot of its pick but reads no cell and frees
  // nothing. Its class is looked up in the grant cycle, which is safe because
  // the flag of the channel is still set at the pick and a new flag cannot
  // be written before the next cycle.
  beat_t flag_beat;

  always_comb begin
    flag_beat         = '0;
    flag_beat.last    = 1'b1;
    flag_beat.aborted = 1'b1;
    flag_beat.marker  = 1'b1;
    flag_beat.cls     = flag_cls[grant_chan[ChanIdxW-1:0]];
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  logic     prev_valid_q;
  mc_chan_t prev_chan_q;
  logic     fwd_hit_q;
  beat_t    fwd_beat_q;
  beat_t    next_beat;
  logic     back_to_back;
  logic     head_upd;
  logic     sec_valid_q;
  ptr_t     sec_ptr_q;

  assign next_beat = fwd_hit_q ? fwd_beat_q : stored;
  assign back_to_back = grant_valid && prev_valid_q && (prev_chan_q == grant_chan);
  assign cur = back_to_back ? next_beat : head_q[grant_chan[ChanIdxW-1:0]];
  assign head_upd     = prev_valid_q &&
                        (has_beat[prev_chan_q[ChanIdxW-1:0]] ||
                         (grant_valid && grant_chan == prev_chan_q));

  // Every source that can close a beat looks up its channel by a registered
  // number, so the late placement only selects the result
  always_comb begin
    for (int j = 0; j < int'(BeatSrcs); j++) begin
      src_empty[j] = !has_beat[src_chan[j][ChanIdxW-1:0]] &&
                     !(grant_valid && grant_chan == src_chan[j]);
    end
  end

  assign link_re    = grant_valid;
  assign link_raddr = cur.cell_a;

  // A beat closed in the read cycle on the channel being read is linked behind
  // its last beat, and that link is forwarded when the read is of that beat.
  // The channel compare stands for the address compare of the link write, so
  // the tail lookup of the writer stays off this path.
  logic [1:0] fwd_slot;
  logic       read_last;

  // The beat being read is its channel's last one when no other beat of the
  // channel waits for a pick
  assign read_last = !has_beat[grant_chan[ChanIdxW-1:0]];

  always_comb begin
    for (int j = 0; j < int'(BeatSrcs); j++) src_read[j] = grant_valid && grant_chan == src_chan[j];
    fwd_slot[0] = |(done_src[0] & src_read);
    fwd_slot[1] = |(done_src[1] & src_read) && !fwd_slot[0];
  end

  always_comb begin
    rd_en      = '0;
    rd_ptr[0]  = cur.cell_a;
    rd_ptr[1]  = cur.cell_b;
    rd_ptr[2]  = sec_ptr_q;
    rd_en[0]   = grant_valid;
    rd_en[1]   = grant_valid && cur.two && !cur_shared;
    rd_en[2]   = sec_valid_q;

    // A shared pair reads cell_b from the bank of cell_a, so the bank mask
    // skips the shared-bank compare
    read_banks = '0;
    if (rd_en[0]) read_banks = read_banks | bank_bit(cur.cell_a);
    if (grant_valid && cur.two) read_banks = read_banks | bank_bit(cur.cell_b);
    if (rd_en[2]) read_banks = read_banks | bank_bit(sec_ptr_q);

    rd_free      = '0;
    rd_credit    = '0;
    rd_free_ptr  = '0;
    rd_free_chan = grant_valid ? grant_chan : prev_chan_q;
    if (grant_valid) begin
      rd_free[0]     = 1'b1;
      rd_credit[0]   = 1'b1;
      rd_free_ptr[0] = cur.cell_a;
      rd_free[1]     = rd_en[1];
      rd_credit[1]   = rd_en[1];
      rd_free_ptr[1] = cur.cell_b;
    end else if (sec_valid_q) begin
      rd_free[0]     = 1'b1;
      rd_credit[0]   = 1'b1;
      rd_free_ptr[0] = sec_ptr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_chan_q  <= '0;
      fwd_hit_q    <= 1'b0;
      sec_valid_q  <= 1'b0;
      resv_q       <= '0;
    end else begin
      prev_valid_q <= grant_valid;
      prev_chan_q <= grant_valid ? grant_chan : prev_chan_q;
      fwd_hit_q    <= read_last && (fwd_slot != '0);
      sec_valid_q <= cur_shared;
      resv_q <= resv_q + OutCntW'(pick) - OutCntW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    fwd_beat_q <= fwd_slot[1] ? written[1] : written[0];
    if (cur_shared) sec_ptr_q <= cur.cell_b;
  end

  // Head descriptors: the writer fills an empty channel, the reader advances
  logic [2:0][N-1:0] head_we;

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(1)
  ) u_head_dec (
      .valid(head_upd),
      .index(prev_chan_q),
      .hit  (head_we[0])
  );

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      head_we[1+i] = '0;
      for (int j = 0; j < int'(BeatSrcs); j++) begin
        if (direct_src[i][j]) head_we[1+i] = head_we[1+i] | src_oh[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(N); c++) begin
      if (head_we[0][c]) head_q[c] <= next_beat;
      if (head_we[1][c]) head_q[c] <= written[0];
      if (head_we[2][c]) head_q[c] <= written[1];
    end
  end

  // ===========================================================================
  // Data capture
  // ===========================================================================

  logic      p1_valid_q;
  mc_chan_t  p1_chan_q;
  beat_t     p1_beat_q;
  logic      p1_shared_q;
  logic      p2_valid_q;
  mc_chan_t  p2_chan_q;
  beat_t     p2_beat_q;
  mc_cell_t  p2_low_q;
  logic      p1_abort;
  logic      p2_abort_q;
  logic      push;
  out_beat_t push_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= grant_valid || flag_grant;
      p2_valid_q <= p1_valid_q && p1_shared_q;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      p1_chan_q   <= grant_chan;
      p1_beat_q   <= cur;
      p1_shared_q <= cur_shared;
    end else if (flag_grant) begin
      p1_chan_q   <= grant_chan;
      p1_beat_q   <= flag_beat;
      p1_shared_q <= 1'b0;
    end
    if (p1_valid_q && p1_shared_q) begin
      p2_chan_q  <= p1_chan_q;
      p2_beat_q  <= p1_beat_q;
      p2_low_q   <= bank_rdata[bank_of(p1_beat_q.cell_a)];
      p2_abort_q <= p1_abort;
    end
  end

  // A beat closed as the last one of an aborted packet after it was written
  assign p1_abort = tail_abort[p1_beat_q.cell_a];

  always_comb begin
    beat_t    bt;
    mc_cell_t low;
    mc_cell_t high;
    bt             = p2_valid_q ? p2_beat_q : p1_beat_q;
    push           = p2_valid_q || (p1_valid_q && !p1_shared_q);
    push_beat.dest = p2_valid_q ? p2_chan_q : p1_chan_q;
    low            = p2_valid_q ? p2_low_q : bank_rdata[bank_of(bt.cell_a)];
    high           = bank_rdata[bank_of(bt.cell_b)];
    if (bt.marker) begin
      push_beat.data = '0;
      push_beat.keep = '0;
    end else if (bt.two) begin
      push_beat.data = {high, low};
      push_beat.keep = {half_keep(bt.len_m1), {HalfBytes{1'b1}}};
    end else begin
      push_beat.data = {{CellW{1'b0}}, low};
      push_beat.keep = {{HalfBytes{1'b0}}, half_keep(bt.len_m1)};
    end
    push_beat.last = bt.last || (p2_valid_q ? p2_abort_q : p1_abort);
    push_beat.user = {bt.aborted || (p2_valid_q ? p2_abort_q : p1_abort), bt.cls};
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================

  out_beat_t [OutDepth-1:0] out_q;
  logic      [ OutCntW-1:0] out_cnt_q;
  logic      [ OutCntW-1:0] out_slot;

  assign out_slot = out_cnt_q - OutCntW'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_cnt_q <= '0;
    else out_cnt_q <= out_cnt_q + OutCntW'(push) - OutCntW'(pop);
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < int'(OutDepth); i++) begin
      if (push && (out_slot == OutCntW'(i))) out_q[i] <= push_beat;
      else if (pop && (i + 1 < int'(OutDepth))) out_q[i] <= out_q[i+1];
    end
  end

  assign m_tvalid = out_cnt_q != '0;
  assign m_tdata  = out_q[0].data;
  assign m_tkeep  = out_q[0].keep;
  assign m_tlast  = out_q[0].last;
  assign m_tdest  = out_q[0].dest;
  assign m_tuser  = out_q[0].user;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_head_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_upd |-> !(head_direct[0] && beat_chan[0] == prev_chan_q) &&
                 !(head_direct[1] && beat_chan[1] == prev_chan_q));

  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> out_slot < OutCntW'(OutDepth));

  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && !m_tready |=> m_tvalid && $stable(
      out_q[0]
  ));

  // The enables by source name the beats that the placement closes
  for (genvar i = 0; i < 2; i++) begin : g_check
    a_done_src :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_src[i] == (beat_done[i] ? BeatSrcs'(1) << beat_src[i] : '0));
  end

  // The arbiter acts on the class of the beat that it picks
  a_pick_class :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> cur.cls == grant_lat);

  a_shared_gap :
  assert property (@(posedge clk) disable iff (!rst_n) cur_shared |=> !grant_valid);

  a_flag_slot :
  assert property (@(posedge clk) disable iff (!rst_n) flag_grant |-> !grant_valid && !sec_valid_q);

  // A flag beat is picked by its own class as well
  a_flag_class :
  assert property (@(posedge clk) disable iff (!rst_n) flag_grant |-> flag_beat.cls == grant_lat);

endmodule
