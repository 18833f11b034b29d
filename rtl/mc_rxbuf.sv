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

  typedef enum logic {
    K_CELL  = 1'b0,
    K_ABORT = 1'b1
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

  // Copies of the parsed channels, one for each group of table reads. The
  // record's own channel serves the compares and the open bits.
  localparam int unsigned CopyCredit = 0;  // unused credit
  localparam int unsigned CopyEvent = 1;  // mc_credgen tables through evt
  localparam int unsigned CopyPlace = 2;  // placement state
  localparam int unsigned CopyRead = 3;  // reader and link tables
  localparam int unsigned Copies = 4;

  logic       [       1:0]      prs_valid;
  mc_record_t [       1:0]      prs_rec;
  mc_chan_t   [Copies-1:0][1:0] prs_chan;
  logic                         prs_overrun;

  mc_rxbuf_parse #(
      .Copies(Copies)
  ) u_parse (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (link.init),
      .acc_valid  (acc_valid),
      .acc_payload(acc_payload),
      .rec_valid  (prs_valid),
      .rec        (prs_rec),
      .rec_chan   (prs_chan),
      .overrun    (prs_overrun)
  );

  // ===========================================================================
  // Credit and packet checks
  // ===========================================================================

  localparam int unsigned UseW = UnusedW + 1;
  localparam int unsigned Lag = 2;
  localparam int unsigned Terms = 2 * Lag + 1;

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
  taken_t [      Lag-1:0][        1:0] lag_q;
  taken_t [          1:0]              taken_now;
  count_t [          1:0]              need;
  use_t   [          1:0]              total;
  logic   [          1:0]              fits_alone;
  logic                                fits_behind;
  logic                                rel_first;
  logic   [          1:0]              open_upd;
  logic   [          1:0]              open_val;
  logic   [          1:0]              recv;
  logic   [          1:0]              disc;
  logic   [          1:0]              drop;
  logic   [          1:0]              keep_rec;
  logic   [          1:0]              rel_keep;
  logic   [          1:0]              use_rec;
  logic   [          1:0]              abort_rec;
  logic   [          1:0]              enter;
  kind_e  [          1:0]              kind;
  logic   [          1:0]              dec_n;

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

  // Credit a record needs, plus the credit used on evt in this cycle and the
  // two before, which unused_q does not show yet
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      mc_chan_t             chan;
      count_t   [Terms-1:0] term;
      chan = prs_rec[i].hdr.chan;
      term = '0;

      for (int l = 0; l < int'(Lag); l++) begin
        for (int k = 0; k < 2; k++) begin
          term[2*l+k] = (lag_q[l][k].valid && lag_q[l][k].chan == chan) ? lag_q[l][k].count : '0;
        end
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
    left0         = use_t'(unused_q[prs_chan[CopyCredit][0]]);
    left1         = use_t'(unused_q[prs_chan[CopyCredit][1]]);
    fits_alone[0] = left0 >= total[0];
    fits_alone[1] = left1 >= total[1];
    fits_behind   = left1 >= total[1] + use_t'(need[0]);
  end

  // One release event exists per cycle. It belongs to the first record when
  // that is a release, known from the header alone, so a second release of
  // the cycle is dropped.
  assign rel_first = prs_valid[0] && rec_is_release(prs_rec[0].hdr);

  always_comb begin
    logic first_open;
    open_upd   = '0;
    open_val   = '0;
    recv       = '0;
    disc       = '0;
    drop       = '0;
    keep_rec   = '0;
    rel_keep   = '0;
    use_rec    = '0;
    abort_rec  = '0;
    first_open = 1'b0;

    for (int i = 0; i < 2; i++) begin
      mc_rec_hdr_t hdr;
      logic        same;
      logic        is_open;
      logic        credit;
      hdr     = prs_rec[i].hdr;
      same    = (i == 1) && (hdr.chan == prs_rec[0].hdr.chan);
      is_open = (same && open_upd[0]) ? first_open : open_q[hdr.chan[ChanIdxW-1:0]];
      credit  = (same && use_rec[0]) ? fits_behind : fits_alone[i];

      if (prs_valid[i] && !link.init) begin
        if (!credit) begin
          drop[i] = 1'b1;
        end else if (rec_is_release(hdr)) begin
          if (i == 1 && rel_first) drop[i] = 1'b1;
          else rel_keep[i] = 1'b1;
        end else if (hdr.sop && is_open) begin
          drop[i] = 1'b1;
        end else if (!hdr.sop && !is_open) begin
          recv[i] = 1'b1;
          disc[i] = 1'b1;
        end else begin
          recv[i]     = 1'b1;
          keep_rec[i] = 1'b1;
          open_upd[i] = 1'b1;
          open_val[i] = !hdr.eop;
        end

        // A data record lost from an open packet closes the packet as
        // aborted, through an entry in the place of the record
        if (drop[i] && !rec_is_release(hdr) && is_open) begin
          abort_rec[i] = 1'b1;
          open_upd[i]  = 1'b1;
        end
      end
      if (i == 0) first_open = open_val[0];
      use_rec[i] = keep_rec[i] || rel_keep[i];
    end

    // Cells and aborts enter the record FIFO, the first record ahead
    enter = keep_rec | abort_rec;
    dec_n = 2'(enter[0]) + 2'(enter[1]);
    for (int i = 0; i < 2; i++) kind[i] = abort_rec[i] ? K_ABORT : K_CELL;
  end

  // The unused credit is registered to keep its lookup out of the event
  // path. mc_credgen shows an event two cycles after it is on evt, so behind
  // this register the check lacks the events of its own cycle and the two
  // before. A discard leaves the unused credit as it is.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      taken_now[i] = '{valid: use_rec[i], chan: prs_rec[i].hdr.chan, count: need[i]};
    end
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
  logic        [Plans-1:0][1:0] plan_valid;
  src_t        [Plans-1:0][1:0] plan_src;
  logic        [Plans-1:0]      plan_sel;
  logic        [      1:0]      plan_idx;
  src_t        [      1:0]      cand_src;
  mc_rec_hdr_t [ Srcs-1:0]      src_hdr;

  always_comb begin
    src_rec[SrcFifo0] = fifo_q[0].rec;
    src_rec[SrcFifo1] = fifo_q[1].rec;
    src_rec[SrcRec0]  = prs_rec[0];
    src_rec[SrcRec1]  = prs_rec[1];
    for (int j = 0; j < int'(Srcs); j++) src_hdr[j] = src_rec[j].hdr;
    src_hdr[SrcRec0].chan = prs_chan[CopyPlace][0];
    src_hdr[SrcRec1].chan = prs_chan[CopyPlace][1];
  end

  // Plan p assumes keep_rec == p. Records that followed an initialization
  // wait until the aborts are placed.
  always_comb begin
    for (int p = 0; p < int'(Plans); p++) begin
      logic [1:0] keep;
      logic [1:0] n;
      src_t       dec_src;
      src_t [1:0] slot_src;
      keep    = 2'(p);
      n       = 2'(keep[0]) + 2'(keep[1]);
      dec_src = keep[0] ? src_t'(SrcRec0) : src_t'(SrcRec1);

      if (fifo_cnt_q != '0) slot_src[0] = src_t'(SrcFifo0);
      else slot_src[0] = dec_src;
      if (fifo_cnt_q >= FifoCntW'(2)) slot_src[1] = src_t'(SrcFifo1);
      else if (fifo_cnt_q == FifoCntW'(1)) slot_src[1] = dec_src;
      else slot_src[1] = src_t'(SrcRec1);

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

  logic       [      1:0]      cell_taken;
  ptr_t       [      1:0]      alloc_ptr;
  logic       [      1:0]      wr_data;
  logic       [      1:0]      beat_done;
  beat_desc_t [      1:0]      beat_new;
  mc_chan_t   [      1:0]      beat_chan;
  beat_src_t  [      1:0]      beat_src;
  logic       [Plans-1:0][1:0] plan_done;
  logic       [Plans-1:0][1:0] plan_take;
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
    src_chan[SrcFifo0] = fifo_q[0].rec.hdr.chan;
    src_chan[SrcFifo1] = fifo_q[1].rec.hdr.chan;
    src_chan[SrcRec0]  = prs_chan[CopyRead][0];
    src_chan[SrcRec1]  = prs_chan[CopyRead][1];
    src_chan[Srcs]     = close_chan;
  end

  mc_rxbuf_place #(
      .CFG(CFG)
  ) u_place (
      .clk        (clk),
      .rst_n      (rst_n),
      .src_hdr    (src_hdr),
      .plan_valid (plan_valid),
      .plan_src   (plan_src),
      .plan_sel   (plan_sel),
      .cand_src   (cand_src),
      .sweep_now  (close_now),
      .sweep_chan (close_chan),
      .read_banks (read_banks),
      .rd_free    (rd_free),
      .rd_free_ptr(rd_free_ptr),
      .cell_taken (cell_taken),
      .alloc_ptr  (alloc_ptr),
      .wr_data    (wr_data),
      .beat_done  (beat_done),
      .beat_new   (beat_new),
      .beat_chan  (beat_chan),
      .beat_src   (beat_src),
      .plan_done  (plan_done),
      .plan_take  (plan_take),
      .sweep_done (close_done),
      .sweep_empty(close_empty),
      .sweep_cls  (close_cls)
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

  // The FIFO entries taken in a cycle do not depend on the check. Slot 0
  // takes entry 0 and slot 1 entry 1 in every plan, so plan 0, which places
  // no parsed record, counts them. Only the count waits for the check.
  logic   [          1:0] fifo_pops;
  logic   [ FifoCntW-1:0] fifo_left;
  logic   [    Plans-1:0] plan_direct0;
  logic                   first_rec0;
  logic   [          1:0] n_take;
  logic   [          1:0] n_push;
  entry_t [          1:0] push_ent;
  entry_t [FifoDepth+1:0] fifo_ahead;

  always_comb begin
    fifo_pops                 = 2'(plan_take[0][0]) + 2'(plan_take[0][1]) + 2'(head_abort);
    fifo_left                 = fifo_cnt_q - FifoCntW'(fifo_pops);
    fifo_ahead                = '0;
    fifo_ahead[FifoDepth-1:0] = fifo_q;
  end

  // Parsed record 0 placed without a FIFO entry, for each plan
  always_comb begin
    for (int p = 0; p < int'(Plans); p++) begin
      plan_direct0[p] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (plan_take[p][s] && plan_src[p][s] == src_t'(SrcRec0)) plan_direct0[p] = 1'b1;
      end
    end
  end

  // The check outcome picks the first pushed record. The second push is
  // always record 1.
  always_comb begin
    n_take      = 2'(cell_taken[0]) + 2'(cell_taken[1]) + 2'(head_abort);
    n_push      = dec_n - (n_take - fifo_pops);
    first_rec0  = enter[0] && !plan_direct0[plan_idx];
    push_ent[1] = '{kind: kind[1], rec: prs_rec[1]};
    if (first_rec0) push_ent[0] = '{kind: kind[0], rec: prs_rec[0]};
    else push_ent[0] = push_ent[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_cnt_q <= '0;
      barrier_q  <= '0;
    end else begin
      fifo_cnt_q <= fifo_left + FifoCntW'(n_push);
      if (link.init) barrier_q <= fifo_left;
      else if (barrier_q >= FifoCntW'(fifo_pops)) barrier_q <= barrier_q - FifoCntW'(fifo_pops);
      else barrier_q <= '0;
    end
  end

  // Entries below fifo_left shift by fifo_pops, the next two take the pushed
  // records. Entries beyond the new count hold nothing and are written anyway.
  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(FifoDepth); e++) begin
      if (FifoCntW'(e) < fifo_left) fifo_q[e] <= fifo_ahead[e+int'(fifo_pops)];
      else if (FifoCntW'(e) == fifo_left) fifo_q[e] <= push_ent[0];
      else fifo_q[e] <= push_ent[1];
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

  // ===========================================================================
  // Credit events and room
  // ===========================================================================

  // Reader frees leave one cycle late from a register, to keep the grant
  // off the event lookups of mc_credgen. A second free comes only with a
  // first one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_evt_q <= '0;
    end else begin
      late_evt_q.free_valid <= rd_credit;
      late_evt_q.free_chan  <= {rd_free_chan, rd_free_chan};
    end
  end

  // Receives, discards and the release leave in the cycle of their check.
  // The release channel and count come from the parsed headers, ahead of the
  // check outcome.
  always_comb begin
    logic rel_sel;
    rel_sel        = !rel_first;
    evt            = late_evt_q;
    evt.recv_valid = recv;
    evt.recv_chan  = prs_chan[CopyEvent];
    evt.recv_disc  = disc;
    evt.rel_valid  = rel_keep != '0;
    evt.rel_chan   = prs_chan[CopyEvent][rel_sel];
    evt.rel_count  = need[rel_sel];
  end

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
      if (drop != '0) drop_chan <= drop[0] ? prs_chan[CopyEvent][0] : prs_chan[CopyEvent][1];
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

  // The FIFO entries that the chosen plan places are the ones counted out
  a_pops_of_plan :
  assert property (@(posedge clk) disable iff (!rst_n)
    2'(cell_taken[0] && cand_src[0] < src_t'(SrcRec0)) +
    2'(cell_taken[1] && cand_src[1] < src_t'(SrcRec0)) +
    2'(head_abort) == fifo_pops);

  // No release of the epoch before an initialization reaches mc_credgen after
  // the pulse, because the pulse empties the parse register
  a_init_no_release :
  assert property (@(posedge clk) disable iff (!rst_n) link.init |=> !evt.rel_valid);

  // Cells held plus credit advertised and unused, over all channels, never
  // exceed the buffer. The credit is the check's own view, U less the takes
  // that U does not show yet. The taken cells are a running count, but U is
  // an input that can move on every channel in one cycle, so it is summed.
  // Cell entries of the record FIFO will take a cell each.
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
      for (int k = 0; k < 2; k++) begin
        if (lag_q[l][k].valid) credit_left -= int'(lag_q[l][k].count);
      end
    end
    for (int e = 0; e < int'(FifoDepth); e++) begin
      if (FifoCntW'(e) < fifo_cnt_q && fifo_q[e].kind == K_CELL) cells_ahead += 1;
    end
  end

  a_cells_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) cells_ahead + credit_left <= int'(Cells));

  a_cells_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cells_used_q >= 0 && cells_used_q <= int'(Cells));
`endif

endmodule
