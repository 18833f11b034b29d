// =============================================================================
// mc_rxbuf.sv : receive cell buffer and output arbiter
// =============================================================================

module mc_rxbuf
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type link_t = mc_link_ctl_t,
    parameter type evt_t = mc_rx_evt_t,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned UnusedW = CFG.cred_bits - 1
) (
    input  logic                                     clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the initialization pulse is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_t                                    link,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     acc_valid,
    input  mc_payload_t                              acc_payload,
    output logic                                     room,
    input  logic        [        N-1:0][UnusedW-1:0] unused,
    output evt_t                                     evt,
    output logic                                     m_tvalid,
    input  logic                                     m_tready,
    output logic        [    BeatW-1:0]              m_tdata,
    output logic        [BeatBytes-1:0]              m_tkeep,
    output logic                                     m_tlast,
    output logic        [    ChanW-1:0]              m_tdest,
    output logic        [          1:0]              m_tuser,
    input  logic        [        N-1:0]              rx_chan_ready,
    output logic                                     drop_evt,
    output logic                                     drop_second,
    output mc_chan_t                                 drop_chan,
    output logic                                     sweep_busy
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned Banks = CFG.rx_banks;
  localparam int unsigned Cells = CFG.rx_cells;
  localparam int unsigned BankDepth = Cells / Banks;
  localparam int unsigned PtrW = $clog2(Cells);
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned AddrW = PtrW - BankW;
  localparam int unsigned BeatDescW = 2 * PtrW + 10;
  localparam int unsigned FifoDepth = CFG.rx_rec_fifo_depth;
  localparam int unsigned FifoCntW = $clog2(FifoDepth + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [Banks-1:0] bank_mask_t;
  typedef logic [BeatDescW-1:0] beat_desc_t;

  typedef enum logic [2:0] {
    K_CELL  = 3'd0,
    K_REL   = 3'd1,
    K_DISC  = 3'd2,
    K_VOID  = 3'd3,
    K_ABORT = 3'd4
  } kind_e;

  typedef struct packed {
    kind_e      kind;
    mc_record_t rec;
  } entry_t;

  // Each helper reads one field of the pointer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankW-1:0] bank_of(ptr_t ptr);
    return ptr[PtrW-1:AddrW];
  endfunction

  function automatic logic [AddrW-1:0] addr_of(ptr_t ptr);
    return ptr[AddrW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest channel with its bit set, as a binary tree of 2:1 choices. Node n
  // of a level overwrites entry n, after its children 2n and 2n+1 are read.
  function automatic mc_chan_t lowest_chan(logic [N-1:0] mask);
    logic [N-1:0]            any;
    logic [N-1:0][ChanW-1:0] index;
    any   = mask;
    index = '0;
    for (int l = 1; l <= int'(ChanW); l++) begin
      for (int n = 0; n < int'(N >> l); n++) begin
        index[n] = any[2*n] ? index[2*n] : (index[2*n+1] | ChanW'(1 << (l - 1)));
        any[n]   = any[2*n] || any[2*n+1];
      end
    end
    return index[0];
  endfunction

  // ===========================================================================
  // Parser
  // ===========================================================================

  logic       [1:0] prs_valid;
  mc_record_t [1:0] prs_rec;
  logic             prs_overrun;

  mc_rxbuf_parse u_parse (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (link.init),
      .acc_valid  (acc_valid),
      .acc_payload(acc_payload),
      .rec_valid  (prs_valid),
      .rec        (prs_rec),
      .overrun    (prs_overrun)
  );

  // ===========================================================================
  // Credit and packet checks
  // ===========================================================================

  localparam int unsigned UseW = UnusedW + 1;
  localparam int unsigned Lag = 2;
  localparam int unsigned Terms = 3 * Lag + FifoDepth + 2;

  typedef logic [UseW-1:0] use_t;
  typedef logic [5:0] count_t;

  typedef struct packed {
    logic     valid;
    mc_chan_t chan;
    count_t   count;
  } taken_t;

  entry_t [FifoDepth-1:0]              fifo_q;
  logic   [ FifoCntW-1:0]              fifo_cnt_q;
  evt_t                                late_evt_q;
  logic   [        N-1:0]              open_q;
  logic   [        N-1:0]              abort_req_q;
  logic   [        N-1:0][UnusedW-1:0] unused_q;
  taken_t [      Lag-1:0][        2:0] lag_q;
  taken_t [          2:0]              taken_now;
  count_t [          1:0]              need;
  use_t   [          1:0]              total;
  logic   [          1:0]              fits_alone;
  logic                                fits_behind;
  logic   [          1:0]              open_upd;
  logic   [          1:0]              open_val;
  logic   [          1:0]              recv;
  logic   [          1:0]              drop;
  logic   [          1:0]              keep_rec;
  logic   [          1:0]              abort_rec;
  logic   [          1:0]              enter;
  kind_e  [          1:0]              kind;
  logic   [          1:0]              dec_n;
  entry_t [          1:0]              dec_ent;

  // Balanced adder tree, node n adds nodes 2n and 2n+1
  function automatic use_t add_terms(count_t [Terms-1:0] term);
    use_t [2*Terms-1:1] node;
    for (int t = 0; t < int'(Terms); t++) node[int'(Terms)+t] = use_t'(term[t]);
    for (int n = int'(Terms) - 1; n >= 1; n--) node[n] = node[2*n] + node[2*n+1];
    return node[1];
  endfunction

  // A release uses its whole count at once, every other record one credit
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      need[i] = rec_is_release(prs_rec[i].hdr) ? count_t'(prs_rec[i].hdr.len_m1) + 6'd1 : 6'd1;
    end
  end

  // Credit a record needs, plus the credit used ahead of it that unused_q
  // does not show yet: receives and releases on evt in this cycle and the two
  // before, and the releases still waiting in the record FIFO
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      mc_chan_t             chan;
      count_t   [Terms-1:0] term;
      chan = prs_rec[i].hdr.chan;
      term = '0;

      for (int l = 0; l < int'(Lag); l++) begin
        for (int k = 0; k < 3; k++) begin
          term[3*l+k] = (lag_q[l][k].valid && lag_q[l][k].chan == chan) ? lag_q[l][k].count : '0;
        end
      end
      term[3*Lag] = (late_evt_q.rel_valid && late_evt_q.rel_chan == chan) ?
          late_evt_q.rel_count : '0;
      for (int e = 0; e < int'(FifoDepth); e++) begin
        term[3*Lag+1+e] = (FifoCntW'(e) < fifo_cnt_q && fifo_q[e].kind == K_REL &&
                           fifo_q[e].rec.hdr.chan == chan) ?
            count_t'(fifo_q[e].rec.hdr.len_m1) + 6'd1 : '0;
      end
      term[Terms-1] = need[i];
      total[i] = add_terms(term);
    end
  end

  // Both answers for the second record are ready before the first record's
  // outcome selects one
  always_comb begin
    use_t left0;
    use_t left1;
    left0         = use_t'(unused_q[prs_rec[0].hdr.chan]);
    left1         = use_t'(unused_q[prs_rec[1].hdr.chan]);
    fits_alone[0] = left0 >= total[0];
    fits_alone[1] = left1 >= total[1];
    fits_behind   = left1 >= total[1] + use_t'(need[0]);
  end

  always_comb begin
    logic first_open;
    open_upd   = '0;
    open_val   = '0;
    recv       = '0;
    drop       = '0;
    keep_rec   = '0;
    abort_rec  = '0;
    kind       = {K_CELL, K_CELL};
    first_open = 1'b0;

    for (int i = 0; i < 2; i++) begin
      mc_rec_hdr_t hdr;
      logic        same;
      logic        is_open;
      logic        credit;
      hdr     = prs_rec[i].hdr;
      same    = (i == 1) && (hdr.chan == prs_rec[0].hdr.chan);
      is_open = (same && open_upd[0]) ? first_open : open_q[hdr.chan[ChanIdxW-1:0]];
      credit  = (same && keep_rec[0]) ? fits_behind : fits_alone[i];

      if (prs_valid[i] && !link.init) begin
        if (!credit) begin
          drop[i] = 1'b1;
        end else if (rec_is_release(hdr)) begin
          keep_rec[i] = 1'b1;
          kind[i]     = K_REL;
        end else if (hdr.sop && is_open) begin
          drop[i] = 1'b1;
        end else if (!hdr.sop && !is_open) begin
          recv[i]     = 1'b1;
          keep_rec[i] = 1'b1;
          kind[i]     = K_DISC;
        end else begin
          recv[i]     = 1'b1;
          keep_rec[i] = 1'b1;
          kind[i]     = K_CELL;
          open_upd[i] = 1'b1;
          open_val[i] = !hdr.eop;
        end

        // A data record lost from an open packet closes the packet as
        // aborted, through an entry in the place of the record
        if (drop[i] && !rec_is_release(hdr) && is_open) begin
          abort_rec[i] = 1'b1;
          kind[i]      = K_ABORT;
          open_upd[i]  = 1'b1;
        end
      end
      if (i == 0) first_open = open_val[0];
    end

    // Kept records and aborts move to the front
    enter   = keep_rec | abort_rec;
    dec_n   = 2'(enter[0]) + 2'(enter[1]);
    dec_ent = '0;
    if (enter[0]) begin
      dec_ent[0] = '{kind: kind[0], rec: prs_rec[0]};
      dec_ent[1] = '{kind: kind[1], rec: prs_rec[1]};
    end else begin
      dec_ent[0] = '{kind: kind[1], rec: prs_rec[1]};
    end
  end

  // The unused credit is registered to keep its lookup out of the event
  // path. mc_credgen shows an event two cycles after it is on evt, so behind
  // this register the check lacks the events of its own cycle and the two
  // before.
  always_comb begin
    taken_now[0] = '{valid: recv[0], chan: prs_rec[0].hdr.chan, count: count_t'(1)};
    taken_now[1] = '{valid: recv[1], chan: prs_rec[1].hdr.chan, count: count_t'(1)};
    taken_now[2] = '{
        valid: late_evt_q.rel_valid,
        chan: late_evt_q.rel_chan,
        count: late_evt_q.rel_count
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unused_q <= '0;
      lag_q    <= '0;
    end else begin
      unused_q <= unused;
      lag_q    <= {lag_q[Lag-2:0], taken_now};
    end
  end

  // ===========================================================================
  // Record FIFO
  // ===========================================================================

  // Entry 0 is the head, so the two oldest records come straight from
  // registers
  logic [FifoCntW-1:0] barrier_q;
  logic                sweep_pend;
  logic                head_abort;

  assign sweep_pend = |abort_req_q;

  // ===========================================================================
  // Candidates for each check outcome
  // ===========================================================================

  // The check outcome arrives late, behind the credit lookup. Placement is
  // therefore planned for all four keep outcomes of the two parsed records,
  // from registers only, and the outcome just selects one plan.
  localparam int unsigned SrcFifo0 = 0;
  localparam int unsigned SrcFifo1 = 1;
  localparam int unsigned SrcRec0 = 2;
  localparam int unsigned SrcRec1 = 3;
  localparam int unsigned Srcs = 4;
  localparam int unsigned Plans = 4;

  typedef logic [$clog2(Srcs)-1:0] src_t;
  typedef logic [$clog2(Srcs+1)-1:0] beat_src_t;

  mc_record_t  [ Srcs-1:0]      src_rec;
  kind_e                        rec0_kind;
  kind_e       [      1:0]      rec1_kind;
  logic        [Plans-1:0][1:0] plan_valid;
  logic        [Plans-1:0][1:0] plan_release;
  logic        [Plans-1:0][1:0] plan_discard;
  logic        [Plans-1:0][1:0] plan_void;
  src_t        [Plans-1:0][1:0] plan_src;
  logic        [Plans-1:0]      plan_sel;
  logic        [      1:0]      plan_idx;
  src_t        [      1:0]      cand_src;
  mc_rec_hdr_t [ Srcs-1:0]      src_hdr;

  // Kinds of kept records. The second record sees the first one's open bit
  // only when the first is kept as a cell.
  always_comb begin
    mc_rec_hdr_t hdr0;
    mc_rec_hdr_t hdr1;
    logic        same;
    logic        open1;
    hdr0      = prs_rec[0].hdr;
    hdr1      = prs_rec[1].hdr;
    same      = hdr1.chan == hdr0.chan;
    rec0_kind = rec_is_release(hdr0) ? K_REL :
                (hdr0.sop || open_q[hdr0.chan[ChanIdxW-1:0]]) ? K_CELL : K_DISC;
    for (int k = 0; k < 2; k++) begin
      open1 = (same && k == 1 && rec0_kind == K_CELL) ? !hdr0.eop : open_q[hdr1.chan[ChanIdxW-1:0]];
      rec1_kind[k] = rec_is_release(hdr1) ? K_REL : (hdr1.sop || open1) ? K_CELL : K_DISC;
    end
  end

  always_comb begin
    src_rec[SrcFifo0] = fifo_q[0].rec;
    src_rec[SrcFifo1] = fifo_q[1].rec;
    src_rec[SrcRec0]  = prs_rec[0];
    src_rec[SrcRec1]  = prs_rec[1];
    for (int j = 0; j < int'(Srcs); j++) src_hdr[j] = src_rec[j].hdr;
  end

  // Plan p assumes keep_rec == p. Records that followed an initialization
  // wait until the aborts are placed.
  always_comb begin
    for (int p = 0; p < int'(Plans); p++) begin
      logic  [1:0] keep;
      logic  [1:0] n;
      kind_e [1:0] dec_kind;
      src_t        dec_src;
      src_t  [1:0] slot_src;
      kind_e [1:0] slot_kind;
      keep        = 2'(p);
      n           = 2'(keep[0]) + 2'(keep[1]);
      dec_src     = keep[0] ? src_t'(SrcRec0) : src_t'(SrcRec1);
      dec_kind[0] = keep[0] ? rec0_kind : rec1_kind[0];
      dec_kind[1] = rec1_kind[keep[0]];

      if (fifo_cnt_q != '0) begin
        slot_src[0]  = src_t'(SrcFifo0);
        slot_kind[0] = fifo_q[0].kind;
      end else begin
        slot_src[0]  = dec_src;
        slot_kind[0] = dec_kind[0];
      end
      if (fifo_cnt_q >= FifoCntW'(2)) begin
        slot_src[1]  = src_t'(SrcFifo1);
        slot_kind[1] = fifo_q[1].kind;
      end else if (fifo_cnt_q == FifoCntW'(1)) begin
        slot_src[1]  = dec_src;
        slot_kind[1] = dec_kind[0];
      end else begin
        slot_src[1]  = src_t'(SrcRec1);
        slot_kind[1] = dec_kind[1];
      end

      plan_src[p]      = slot_src;
      plan_valid[p][0] = (fifo_cnt_q != '0) || (n != '0);
      plan_valid[p][1] = (32'(fifo_cnt_q) + 32'(n)) >= 2;
      if (sweep_pend) begin
        plan_valid[p][0] = barrier_q >= FifoCntW'(1);
        plan_valid[p][1] = barrier_q >= FifoCntW'(2);
      end

      // Nothing is placed beside an abort entry, so the records behind it
      // stay behind the close
      if (fifo_cnt_q >= FifoCntW'(2) && fifo_q[1].kind == K_ABORT) plan_valid[p][1] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        plan_release[p][s] = slot_kind[s] == K_REL;
        plan_discard[p][s] = slot_kind[s] == K_DISC;
        plan_void[p][s]    = slot_kind[s] == K_VOID;
      end
    end
  end

  // A cycle that makes an abort entry places only FIFO entries, and its
  // kept records join the FIFO behind the entries ahead of them
  always_comb begin
    plan_idx = (abort_rec != '0) ? 2'd0 : keep_rec;
    plan_sel = '0;
    plan_sel[plan_idx] = 1'b1;
  end

  // ===========================================================================
  // Read side seen by the writer
  // ===========================================================================

  bank_mask_t                  read_banks;
  logic       [      2:0]      rd_en;
  ptr_t       [      2:0]      rd_ptr;
  logic       [      1:0]      rd_free;
  logic       [      1:0]      rd_credit;
  ptr_t       [      1:0]      rd_free_ptr;
  mc_chan_t                    rd_free_chan;

  // ===========================================================================
  // Cell placement
  // ===========================================================================

  logic       [      1:0]      take;
  logic       [      1:0]      cell_taken;
  ptr_t       [      1:0]      alloc_ptr;
  logic       [      1:0]      wr_data;
  logic       [      1:0]      beat_done;
  beat_desc_t [      1:0]      beat_new;
  mc_chan_t   [      1:0]      beat_chan;
  beat_src_t  [      1:0]      beat_src;
  logic       [Plans-1:0][1:0] plan_done;
  logic       [Plans-1:0]      plan_rel_take;
  mc_chan_t   [Plans-1:0]      plan_rel_chan;
  logic       [Plans-1:0][4:0] plan_rel_len_m1;
  logic       [Plans-1:0][1:0] plan_disc_free;
  mc_chan_t   [Plans-1:0][1:0] plan_disc_chan;
  logic                        disc_wait;
  logic                        sweep_now;
  logic                        close_now;
  mc_chan_t                    close_chan;
  logic                        close_done;
  logic                        close_empty;
  logic                        close_beat;
  logic                        close_cls;

  // Close one aborted packet per cycle once the records ahead are placed,
  // either of the sweep or of the abort entry at the FIFO head
  assign sweep_now  = sweep_pend && (barrier_q == '0);
  assign head_abort = !sweep_now && (fifo_cnt_q != '0) && (fifo_q[0].kind == K_ABORT);
  assign close_now  = sweep_now || head_abort;
  assign close_chan = sweep_now ? lowest_chan(abort_req_q) : fifo_q[0].rec.hdr.chan;
  assign close_beat = close_done && !close_empty;

  // Channels that can close a beat: the four candidate sources and the close
  mc_chan_t [Srcs:0] src_chan;

  always_comb begin
    for (int j = 0; j < int'(Srcs); j++) src_chan[j] = src_hdr[j].chan;
    src_chan[Srcs] = close_chan;
  end

  mc_rxbuf_place #(
      .CFG(CFG)
  ) u_place (
      .clk            (clk),
      .rst_n          (rst_n),
      .src_hdr        (src_hdr),
      .plan_valid     (plan_valid),
      .plan_release   (plan_release),
      .plan_discard   (plan_discard),
      .plan_void      (plan_void),
      .plan_src       (plan_src),
      .plan_sel       (plan_sel),
      .cand_src       (cand_src),
      .sweep_now      (close_now),
      .sweep_chan     (close_chan),
      .read_banks     (read_banks),
      .rd_free        (rd_free),
      .rd_credit      (rd_credit),
      .rd_free_ptr    (rd_free_ptr),
      .take           (take),
      .cell_taken     (cell_taken),
      .alloc_ptr      (alloc_ptr),
      .wr_data        (wr_data),
      .beat_done      (beat_done),
      .beat_new       (beat_new),
      .beat_chan      (beat_chan),
      .beat_src       (beat_src),
      .plan_done      (plan_done),
      .plan_rel_take  (plan_rel_take),
      .plan_rel_chan  (plan_rel_chan),
      .plan_rel_len_m1(plan_rel_len_m1),
      .plan_disc_free (plan_disc_free),
      .plan_disc_chan (plan_disc_chan),
      .disc_wait      (disc_wait),
      .sweep_done     (close_done),
      .sweep_empty    (close_empty),
      .sweep_cls      (close_cls)
  );

  // ===========================================================================
  // Beat linking
  // ===========================================================================

  logic       [1:0] head_direct;
  ptr_t       [1:0] beat_link;
  logic             link_re;
  ptr_t             link_raddr;
  beat_desc_t       link_rdata;
  ptr_t             close_tail;

  mc_rxbuf_link #(
      .CFG(CFG)
  ) u_link (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_done  (beat_done),
      .beat_chan  (beat_chan),
      .beat_new   (beat_new),
      .src_chan   (src_chan),
      .beat_src   (beat_src),
      .head_direct(head_direct),
      .link_waddr (beat_link),
      .link_re    (link_re),
      .link_raddr (link_raddr),
      .link_rdata (link_rdata),
      .close_tail (close_tail)
  );

  // ===========================================================================
  // Record FIFO registers
  // ===========================================================================

  logic   [          1:0] n_take;
  logic   [          1:0] fifo_pops;
  logic   [          1:0] dec_used;
  logic   [          1:0] n_push;
  entry_t [FifoDepth+1:0] fifo_ahead;

  always_comb begin
    n_take     = 2'(take[0]) + 2'(take[1]) + 2'(head_abort);
    fifo_pops  = (32'(n_take) > 32'(fifo_cnt_q)) ? 2'(fifo_cnt_q) : n_take;
    dec_used   = n_take - fifo_pops;
    n_push     = dec_n - dec_used;
    fifo_ahead = '0;
    fifo_ahead[FifoDepth-1:0] = fifo_q;

    // A release still queued at an initialization returns credit of the
    // epoch that the pulse closes. It is kept in order but raises no event,
    // and the check no longer counts it.
    if (link.init) begin
      for (int e = 0; e < int'(FifoDepth); e++) begin
        if (fifo_ahead[e].kind == K_REL) fifo_ahead[e].kind = K_VOID;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_cnt_q <= '0;
      barrier_q  <= '0;
    end else begin
      fifo_cnt_q <= fifo_cnt_q - FifoCntW'(fifo_pops) + FifoCntW'(n_push);
      if (link.init) barrier_q <= fifo_cnt_q - FifoCntW'(fifo_pops);
      else if (barrier_q >= FifoCntW'(fifo_pops)) barrier_q <= barrier_q - FifoCntW'(fifo_pops);
      else barrier_q <= '0;
    end
  end

  // Entry e takes the record at position e + fifo_pops, either still held or
  // pushed in this cycle
  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(FifoDepth); e++) begin
      int from;
      from = e + int'(fifo_pops);
      if (from < int'(fifo_cnt_q)) begin
        fifo_q[e] <= fifo_ahead[from];
      end else if (from < int'(fifo_cnt_q) + int'(n_push)) begin
        fifo_q[e] <= dec_ent[1'(int'(dec_used) + from - int'(fifo_cnt_q))];
      end
    end
  end

  // ===========================================================================
  // Open and abort bits
  // ===========================================================================

  // Channel sources, the second record after the first
  localparam int unsigned ChanOpen0 = 0;
  localparam int unsigned ChanOpen1 = 1;
  localparam int unsigned ChanAbort = 2;
  localparam int unsigned ChanSrcs = 3;

  logic [ChanSrcs-1:0][N-1:0] chan_hit;
  logic [       N-1:0]        open_next;

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(ChanSrcs)
  ) u_chan_dec (
      .valid({close_done && sweep_now, open_upd[1], open_upd[0]}),
      .index({close_chan, prs_rec[1].hdr.chan, prs_rec[0].hdr.chan}),
      .hit  (chan_hit)
  );

  for (genvar c = 0; c < int'(N); c++) begin : g_open_next
    assign open_next[c] = chan_hit[ChanOpen1][c] ? open_val[1] :
                          chan_hit[ChanOpen0][c] ? open_val[0] : open_q[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      abort_req_q <= '0;
    end else if (link.init) begin
      open_q      <= '0;
      abort_req_q <= (abort_req_q | open_q) & ~chan_hit[ChanAbort];
    end else begin
      open_q      <= open_next;
      abort_req_q <= abort_req_q & ~chan_hit[ChanAbort];
    end
  end

  // Registered for the training state machine, one cycle behind the abort
  // bits. The next link.init comes many cycles after the one that sets them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_busy <= 1'b0;
    else sweep_busy <= sweep_pend;
  end

  // ===========================================================================
  // Cell RAM banks
  // ===========================================================================

  logic     [Banks-1:0]            bank_ce;
  logic     [Banks-1:0]            bank_we;
  logic     [Banks-1:0][AddrW-1:0] bank_addr;
  mc_cell_t [Banks-1:0]            bank_wdata;
  mc_cell_t [Banks-1:0]            bank_rdata;

  always_comb begin
    bank_ce    = '0;
    bank_we    = '0;
    bank_addr  = '0;
    bank_wdata = '0;
    for (int r = 0; r < 3; r++) begin
      if (rd_en[r]) begin
        bank_ce[bank_of(rd_ptr[r])]   = 1'b1;
        bank_addr[bank_of(rd_ptr[r])] = addr_of(rd_ptr[r]);
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (wr_data[s]) begin
        bank_ce[bank_of(alloc_ptr[s])]    = 1'b1;
        bank_we[bank_of(alloc_ptr[s])]    = 1'b1;
        bank_addr[bank_of(alloc_ptr[s])]  = addr_of(alloc_ptr[s]);
        bank_wdata[bank_of(alloc_ptr[s])] = src_rec[cand_src[s]].data;
      end
    end
  end

  for (genvar b = 0; b < int'(Banks); b++) begin : g_bank
    mc_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(CellW)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_ce[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // ===========================================================================
  // Output path
  // ===========================================================================

  logic disc_wait_q;

  // ===========================================================================
  // Abort flags and aborted tail beats
  // ===========================================================================

  logic [    N-1:0] chan_busy;
  logic [    N-1:0] flag;
  logic [    N-1:0] flag_cls;
  logic [    N-1:0] flag_take;
  logic [Cells-1:0] tail_abort;

  mc_rxbuf_abort #(
      .CFG(CFG)
  ) u_abort (
      .clk        (clk),
      .rst_n      (rst_n),
      .close_valid(close_done && close_empty),
      .close_chan (close_chan),
      .close_cls  (close_cls),
      .close_held (chan_busy[close_chan[ChanIdxW-1:0]]),
      .close_tail (close_tail),
      .alloc      (cell_taken),
      .alloc_ptr  (alloc_ptr),
      .flag_take  (flag_take),
      .flag       (flag),
      .flag_cls   (flag_cls),
      .tail_abort (tail_abort)
  );

  mc_rxbuf_out #(
      .CFG(CFG)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_chan_ready(rx_chan_ready),
      .beat_done    (beat_done),
      .beat_chan    (beat_chan),
      .beat_new     (beat_new),
      .src_chan     (src_chan),
      .beat_src     (beat_src),
      .beat_link    (beat_link),
      .plan_done    (plan_done),
      .plan_src     (plan_src),
      .plan_sel     (plan_sel),
      .close_now    (close_now),
      .close_beat   (close_beat),
      .head_direct  (head_direct),
      .disc_wait    (disc_wait_q),
      .flag         (flag),
      .flag_cls     (flag_cls),
      .tail_abort   (tail_abort),
      .flag_take    (flag_take),
      .chan_busy    (chan_busy),
      .link_re      (link_re),
      .link_raddr   (link_raddr),
      .link_rdata   (link_rdata),
      .bank_rdata   (bank_rdata),
      .rd_en        (rd_en),
      .rd_ptr       (rd_ptr),
      .read_banks   (read_banks),
      .rd_free      (rd_free),
      .rd_credit    (rd_credit),
      .rd_free_ptr  (rd_free_ptr),
      .rd_free_chan (rd_free_chan),
      .m_tvalid     (m_tvalid),
      .m_tready     (m_tready),
      .m_tdata      (m_tdata),
      .m_tkeep      (m_tkeep),
      .m_tlast      (m_tlast),
      .m_tdest      (m_tdest),
      .m_tuser      (m_tuser)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) disc_wait_q <= 1'b0;
    else disc_wait_q <= disc_wait;
  end

  // ===========================================================================
  // Credit events and room
  // ===========================================================================

  // Free and release events are formed for every plan ahead of the check,
  // which then selects one set.
  evt_t [Plans-1:0] plan_evt;
  logic [      1:0] disc_free;

  always_comb begin
    for (int p = 0; p < int'(Plans); p++) begin
      logic slot;
      plan_evt[p] = '0;

      slot        = '0;
      for (int i = 0; i < 2; i++) begin
        if (rd_credit[i]) begin
          plan_evt[p].free_valid[slot] = 1'b1;
          plan_evt[p].free_chan[slot]  = rd_free_chan;
          slot                         = slot + 1'b1;
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (plan_disc_free[p][s]) begin
          plan_evt[p].free_valid[slot] = 1'b1;
          plan_evt[p].free_chan[slot]  = plan_disc_chan[p][s];
          slot                         = slot + 1'b1;
        end
      end

      // A release placed in the pulse cycle was checked before it
      plan_evt[p].rel_valid = plan_rel_take[p] && !link.init;
      plan_evt[p].rel_chan  = plan_rel_chan[p];
      plan_evt[p].rel_count = 6'(plan_rel_len_m1[p]) + 6'd1;
    end
  end

  // Free and release events leave one cycle late from registers, to keep the
  // grant and the placement off the event lookups of mc_credgen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) late_evt_q <= '0;
    else late_evt_q <= plan_evt[plan_idx];
  end

  always_comb begin
    evt            = late_evt_q;
    evt.recv_valid = recv;
    evt.recv_chan  = {prs_rec[1].hdr.chan, prs_rec[0].hdr.chan};
  end

  assign disc_free = plan_disc_free[plan_idx];

  // Two more records must fit behind everything already accepted
  always_comb begin
    int unsigned pending;
    pending = 32'(fifo_cnt_q) + 32'(prs_valid[0]) + 32'(prs_valid[1]) +
              (acc_valid ? 32'd2 : 32'd0) + 32'd2;
    room = pending <= FifoDepth;
  end

  // ===========================================================================
  // Drop report
  // ===========================================================================

  // Both drops of a cycle are reported together, so a burst of any length is
  // counted in full and nothing waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_evt    <= 1'b0;
      drop_second <= 1'b0;
      drop_chan   <= '0;
    end else begin
      drop_evt    <= drop != '0;
      drop_second <= drop == 2'b11;
      if (drop != '0) drop_chan <= drop[0] ? prs_rec[0].hdr.chan : prs_rec[1].hdr.chan;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(fifo_cnt_q) + 32'(n_push) - 32'(fifo_pops) <= FifoDepth);

  a_no_write_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_we & read_banks) == '0);

  a_parse_two_ends :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_overrun);

  // A new initialization would mix its aborts with the records that wait
  // behind the sweep
  a_init_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) link.init |-> !sweep_pend);

  a_free_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(rd_credit[0]) + 32'(rd_credit[1]) + 32'(disc_free[0]) + 32'(disc_free[1]) <= 2);

  // No release of the epoch before an initialization reaches mc_credgen after
  // the pulse. Everything placed in the pulse cycle and every entry ahead of
  // the barrier was checked before it.
  function automatic logic release_ahead(entry_t [FifoDepth-1:0] entries,
                                         logic [FifoCntW-1:0] ahead);
    release_ahead = 1'b0;
    for (int e = 0; e < int'(FifoDepth); e++) begin
      if (FifoCntW'(e) < ahead && entries[e].kind == K_REL) release_ahead = 1'b1;
    end
  endfunction

  a_init_no_release :
  assert property (@(posedge clk) disable iff (!rst_n) link.init |=> !evt.rel_valid);

  a_barrier_no_release :
  assert property (@(posedge clk) disable iff (!rst_n) !release_ahead(fifo_q, barrier_q));

  // Cells held plus credit advertised and unused, over all channels, never
  // exceed the buffer. The credit is the check's own view, U less the takes
  // that U does not show yet. The taken cells are a running count, but U is
  // an input that can move on every channel in one cycle, so it is summed.
  // Data records in the record FIFO will take a cell each.
`ifndef SYNTHESIS
  int cells_used_q;
  int cells_ahead;
  int credit_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_used_q <= 0;
    end else begin
      cells_used_q <= cells_used_q + int'(cell_taken[0]) + int'(cell_taken[1]) -
                      int'(rd_free[0]) - int'(rd_free[1]);
    end
  end

  always_comb begin
    cells_ahead = cells_used_q;
    credit_left = 0;
    for (int c = 0; c < int'(N); c++) credit_left += int'(unused_q[c]);
    for (int l = 0; l < int'(Lag); l++) begin
      for (int k = 0; k < 3; k++) begin
        if (lag_q[l][k].valid) credit_left -= int'(lag_q[l][k].count);
      end
    end
    if (late_evt_q.rel_valid) credit_left -= int'(late_evt_q.rel_count);
    for (int e = 0; e < int'(FifoDepth); e++) begin
      if (FifoCntW'(e) < fifo_cnt_q && fifo_q[e].kind == K_CELL) cells_ahead += 1;
      if (FifoCntW'(e) < fifo_cnt_q && fifo_q[e].kind == K_REL)
        credit_left -= int'(fifo_q[e].rec.hdr.len_m1) + 1;
    end
  end

  a_cells_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) cells_ahead + credit_left <= int'(Cells));

  a_cells_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cells_used_q >= 0 && cells_used_q <= int'(Cells));
`endif

endmodule
