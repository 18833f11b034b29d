// =============================================================================
// mc_rxbuf.sv : receive cell buffer and output arbiter
// =============================================================================

module mc_rxbuf
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type link_t = mc_link_ctl_t,
    parameter type evt_t = mc_rx_evt_t,
    localparam int unsigned N = CFG.channels
) (
    input  logic                        clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the initialization pulse is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_t                       link,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        acc_valid,
    input  mc_payload_t                 acc_payload,
    output logic                        room,
    input  logic        [        N-1:0] avail_ge1,
    input  logic        [        N-1:0] avail_ge2,
    output evt_t                        evt,
    output logic                        m_tvalid,
    input  logic                        m_tready,
    output logic        [    BeatW-1:0] m_tdata,
    output logic        [BeatBytes-1:0] m_tkeep,
    output logic                        m_tlast,
    output logic        [    ChanW-1:0] m_tdest,
    output logic        [          1:0] m_tuser,
    input  logic        [        N-1:0] rx_chan_ready,
    output logic                        drop_evt,
    output mc_chan_t                    drop_chan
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
  localparam int unsigned FifoDepth = CFG.rx_rec_fifo_depth;
  localparam int unsigned FifoCntW = $clog2(FifoDepth + 1);
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned DropW = 4;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [Banks-1:0] bank_mask_t;

  // One output beat: one cell, or two cells of the same packet
  typedef struct packed {
    ptr_t       cell_a;
    ptr_t       cell_b;
    logic       two;
    logic [4:0] len_m1;   // data bytes of the last cell minus one
    logic       last;
    logic       aborted;
    logic       marker;   // no data, closes an aborted packet
    logic       cls;
  } beat_t;

  typedef enum logic [1:0] {
    K_CELL = 2'd0,
    K_REL  = 2'd1,
    K_DISC = 2'd2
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

  function automatic bank_mask_t bank_bit(ptr_t ptr);
    bank_mask_t mask;
    mask = '0;
    mask[bank_of(ptr)] = 1'b1;
    return mask;
  endfunction

  // Entry index past the end of the record FIFO, at most one turn ahead
  function automatic logic [FifoPtrW-1:0] fifo_wrap(int unsigned pos);
    return FifoPtrW'((pos >= FifoDepth) ? pos - FifoDepth : pos);
  endfunction

  // Lowest free address of a bank, as a binary tree of 2:1 choices. Node n
  // of a level overwrites entry n, after its children 2n and 2n+1 are read.
  function automatic logic [AddrW-1:0] lowest_free(logic [BankDepth-1:0] mask);
    logic [BankDepth-1:0]            any;
    logic [BankDepth-1:0][AddrW-1:0] index;
    any   = mask;
    index = '0;
    for (int l = 1; l <= int'(AddrW); l++) begin
      for (int n = 0; n < int'(BankDepth >> l); n++) begin
        index[n] = any[2*n] ? index[2*n] : (index[2*n+1] | AddrW'(1 << (l - 1)));
        any[n]   = any[2*n] || any[2*n+1];
      end
    end
    return index[0];
  endfunction

  // Lowest channel with its bit set, the same tree over the channels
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

  // First set bit of mask at or after start, wrapping
  function automatic logic [BankW-1:0] first_bank(bank_mask_t mask, logic [BankW-1:0] start);
    logic [BankW-1:0] found;
    logic             hit;
    found = '0;
    hit   = 1'b0;
    for (int i = 0; i < int'(Banks); i++) begin
      logic [BankW-1:0] b;
      b = start + BankW'(i);
      if (!hit && mask[b]) begin
        found = b;
        hit   = 1'b1;
      end
    end
    return found;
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

  logic   [N-1:0] open_q;
  logic   [N-1:0] abort_req_q;
  logic   [  1:0] open_upd;
  logic   [  1:0] open_val;
  logic   [  1:0] recv;
  logic   [  1:0] drop;
  logic   [  1:0] keep_rec;
  kind_e  [  1:0] kind;
  logic   [  1:0] dec_n;
  entry_t [  1:0] dec_ent;

  always_comb begin
    logic first_open;
    open_upd   = '0;
    open_val   = '0;
    recv       = '0;
    drop       = '0;
    keep_rec   = '0;
    kind       = {K_CELL, K_CELL};
    first_open = 1'b0;

    for (int i = 0; i < 2; i++) begin
      mc_rec_hdr_t hdr;
      logic        same;
      logic        is_open;
      logic        credit;
      hdr     = prs_rec[i].hdr;
      same    = (i == 1) && (hdr.chan == prs_rec[0].hdr.chan);
      is_open = (same && open_upd[0]) ? first_open : open_q[hdr.chan];
      credit  = (same && recv[0]) ? avail_ge2[hdr.chan] : avail_ge1[hdr.chan];

      if (prs_valid[i] && !link.init) begin
        if (rec_is_release(hdr)) begin
          keep_rec[i] = 1'b1;
          kind[i]     = K_REL;
        end else if (!credit || (hdr.sop && is_open)) begin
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
      end
      if (i == 0) first_open = open_val[0];
    end

    // Kept records move to the front
    dec_n   = 2'(keep_rec[0]) + 2'(keep_rec[1]);
    dec_ent = '0;
    if (keep_rec[0]) begin
      dec_ent[0] = '{kind: kind[0], rec: prs_rec[0]};
      dec_ent[1] = '{kind: kind[1], rec: prs_rec[1]};
    end else begin
      dec_ent[0] = '{kind: kind[1], rec: prs_rec[1]};
    end
  end

  // ===========================================================================
  // Record FIFO
  // ===========================================================================

  entry_t [FifoDepth-1:0] fifo_q;
  logic   [ FifoPtrW-1:0] fifo_head_q;
  logic   [ FifoCntW-1:0] fifo_cnt_q;
  logic   [ FifoCntW-1:0] barrier_q;
  logic   [          1:0] cand_valid;
  entry_t [          1:0] cand;
  logic                   sweep_pend;
  logic   [ FifoPtrW-1:0] head_next;

  assign sweep_pend = |abort_req_q;
  assign head_next  = (fifo_head_q == FifoPtrW'(FifoDepth - 1)) ? '0 : fifo_head_q + 1'b1;

  always_comb begin
    cand[0] = (fifo_cnt_q != '0) ? fifo_q[fifo_head_q] : dec_ent[0];
    if (fifo_cnt_q >= FifoCntW'(2)) cand[1] = fifo_q[head_next];
    else if (fifo_cnt_q == FifoCntW'(1)) cand[1] = dec_ent[0];
    else cand[1] = dec_ent[1];

    cand_valid[0] = (fifo_cnt_q != '0) || (dec_n != '0);
    cand_valid[1] = (32'(fifo_cnt_q) + 32'(dec_n)) >= 2;

    // Records that followed an initialization wait until the aborts are placed
    if (sweep_pend) begin
      cand_valid[0] = barrier_q >= FifoCntW'(1);
      cand_valid[1] = barrier_q >= FifoCntW'(2);
    end
  end

  // ===========================================================================
  // Read side seen by the writer
  // ===========================================================================

  bank_mask_t read_banks;
  logic [2:0] rd_en;
  ptr_t [2:0] rd_ptr;
  logic [1:0] rd_free;
  logic [1:0] rd_credit;
  ptr_t [1:0] rd_free_ptr;
  mc_chan_t rd_free_chan;
  logic [1:0] rd_frees;

  assign rd_frees = 2'(rd_credit[0]) + 2'(rd_credit[1]);

  // ===========================================================================
  // Free bitmaps
  // ===========================================================================

  // One bit per cell, indexed by the cell pointer, so bank b holds bits
  // b*BankDepth up to (b+1)*BankDepth-1
  logic       [Cells-1:0]            free_q;
  logic       [Banks-1:0][AddrW-1:0] free_addr;
  bank_mask_t                        bank_free;
  logic       [BankW-1:0]            rot_q;

  always_comb begin
    for (int b = 0; b < int'(Banks); b++) begin
      bank_free[b] = |free_q[b*BankDepth+:BankDepth];
      free_addr[b] = lowest_free(free_q[b*BankDepth+:BankDepth]);
    end
  end

  // ===========================================================================
  // Per-channel write state
  // ===========================================================================

  logic     [N-1:0] half_q;
  ptr_t             pend_q     [N];
  logic     [N-1:0] cls_q;
  ptr_t             tail_q     [N];

  // ===========================================================================
  // Cell placement
  // ===========================================================================

  logic     [  1:0] take;
  logic     [  1:0] alloc;
  ptr_t     [  1:0] alloc_ptr;
  logic     [  1:0] wr_data;
  logic     [  1:0] set_half;
  logic     [  1:0] clr_half;
  logic     [  1:0] beat_done;
  beat_t    [  1:0] beat_new;
  mc_chan_t [  1:0] beat_chan;
  logic             rel_take;
  mc_chan_t         rel_chan;
  logic     [  4:0] rel_len_m1;
  logic     [  1:0] disc_free;
  mc_chan_t [  1:0] disc_chan;
  logic             disc_wait;
  logic             sweep_now;
  mc_chan_t         sweep_chan;
  logic             sweep_done;

  always_comb begin
    bank_mask_t             used;
    logic       [BankW-1:0] bank;
    logic       [      1:0] slots;
    logic                   stop;
    logic                   chain;
    mc_chan_t               chain_chan;
    logic                   chain_half;
    ptr_t                   chain_pend;

    take       = '0;
    alloc      = '0;
    alloc_ptr  = '0;
    wr_data    = '0;
    set_half   = '0;
    clr_half   = '0;
    beat_done  = '0;
    beat_new   = '0;
    beat_chan  = '0;
    rel_take   = 1'b0;
    rel_chan   = '0;
    rel_len_m1 = '0;
    disc_free  = '0;
    disc_chan  = '0;
    disc_wait  = 1'b0;
    sweep_done = 1'b0;
    used       = read_banks;
    bank       = '0;
    slots      = 2'd2 - rd_frees;
    stop       = 1'b0;
    chain      = 1'b0;
    chain_chan = '0;
    chain_half = 1'b0;
    chain_pend = '0;

    sweep_now  = sweep_pend && (barrier_q == '0);
    sweep_chan = lowest_chan(abort_req_q);

    // Close one aborted packet per cycle, with a marker beat if no cell is left
    if (sweep_now) begin
      beat_chan[0]        = sweep_chan;
      beat_new[0].last    = 1'b1;
      beat_new[0].aborted = 1'b1;
      beat_new[0].cls     = cls_q[sweep_chan];
      if (half_q[sweep_chan]) begin
        beat_new[0].cell_a = pend_q[sweep_chan];
        beat_new[0].len_m1 = 5'(CellBytes - 1);
        beat_done[0]       = 1'b1;
        clr_half[0]        = 1'b1;
        sweep_done         = 1'b1;
      end else if ((bank_free & ~used) != '0) begin
        bank               = first_bank(bank_free & ~used, rot_q);
        alloc[0]           = 1'b1;
        alloc_ptr[0]       = {bank, free_addr[bank]};
        beat_new[0].cell_a = alloc_ptr[0];
        beat_new[0].marker = 1'b1;
        beat_done[0]       = 1'b1;
        sweep_done         = 1'b1;
      end
    end

    for (int s = 0; s < 2; s++) begin
      mc_chan_t   chan;
      logic       half;
      ptr_t       pend;
      logic       closes;
      bank_mask_t avoid;
      bank_mask_t allowed;
      chan    = cand[s].rec.hdr.chan;
      half    = (chain && chain_chan == chan) ? chain_half : half_q[chan];
      pend    = (chain && chain_chan == chan) ? chain_pend : pend_q[chan];
      closes  = half || cand[s].rec.hdr.eop;
      avoid   = half ? bank_bit(pend) : '0;
      allowed = bank_free & ~used & ~avoid;

      // Share the first cell's bank only when no other bank has a free cell
      if (half && ((bank_free & ~avoid) == '0)) allowed = bank_free & ~used;

      if (!stop && !sweep_now && cand_valid[s]) begin
        case (cand[s].kind)
          K_REL: begin
            if (!rel_take) begin
              take[s] = 1'b1;
              rel_take = 1'b1;
              rel_chan = chan;
              rel_len_m1 = cand[s].rec.hdr.len_m1;
            end
          end
          K_DISC: begin
            if (slots != '0) begin
              take[s]      = 1'b1;
              disc_free[s] = 1'b1;
              disc_chan[s] = chan;
              slots        = slots - 1'b1;
            end else if (s == 0) begin
              disc_wait = 1'b1;
            end
          end
          default: begin
            if (allowed != '0) begin
              bank         = first_bank(allowed, rot_q);
              used[bank]   = 1'b1;
              take[s]      = 1'b1;
              alloc[s]     = 1'b1;
              wr_data[s]   = 1'b1;
              alloc_ptr[s] = {bank, free_addr[bank]};
              chain        = 1'b1;
              chain_chan   = chan;
              chain_half   = !closes;
              chain_pend   = alloc_ptr[s];
              set_half[s]  = !closes;
              clr_half[s]  = half;
              if (closes) begin
                beat_done[s]       = 1'b1;
                beat_chan[s]       = chan;
                beat_new[s].cell_a = half ? pend : alloc_ptr[s];
                beat_new[s].cell_b = alloc_ptr[s];
                beat_new[s].two    = half;
                beat_new[s].len_m1 = cand[s].rec.hdr.len_m1;
                beat_new[s].last   = cand[s].rec.hdr.eop;
                beat_new[s].cls    = cand[s].rec.hdr.cls;
              end
            end
          end
        endcase
      end
      if (!take[s]) stop = 1'b1;
    end
  end

  // ===========================================================================
  // Beat linking
  // ===========================================================================

  // A beat's descriptor is stored at the first cell of the beat before it.
  // Into an empty channel with no read in flight it goes to the head register.
  // Two beats can close in one cycle, so the links are kept in two register
  // files and a flag per cell tells which one holds the newer word.
  logic  [      1:0] head_direct;
  logic  [      1:0] link_we;
  ptr_t  [      1:0] link_waddr;
  logic              link_re;
  ptr_t              link_raddr;
  beat_t [      1:0] link_word;
  beat_t             link_rdata;
  logic  [Cells-1:0] link_sel_q;
  logic              read_sel;

  always_comb begin
    for (int i = 0; i < 2; i++) link_we[i] = beat_done[i] && !head_direct[i];
    link_waddr[0] = tail_q[beat_chan[0]];
    link_waddr[1] = (beat_done[0] && beat_chan[0] == beat_chan[1]) ? beat_new[0].cell_a :
                    tail_q[beat_chan[1]];
  end

  for (genvar i = 0; i < 2; i++) begin : g_link
    mc_rf_1r1w #(
        .DEPTH(Cells),
        .WIDTH($bits(beat_t))
    ) u_link (
        .clk  (clk),
        .we   (link_we[i]),
        .waddr(link_waddr[i]),
        .wdata(beat_new[i]),
        .re   (link_re),
        .raddr(link_raddr),
        .rdata(link_word[i])
    );
  end

  // The selector is looked up in the cycle after the read, off the address
  // path. A link written in the read cycle itself is forwarded by the reader,
  // so the selector bits it changes are never used for that read.
  logic [Cells-1:0] link_set;
  logic [Cells-1:0] link_clr;
  ptr_t             link_raddr_q;

  assign read_sel = link_sel_q[link_raddr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_sel_q   <= '0;
      link_raddr_q <= '0;
    end else begin
      link_sel_q <= (link_sel_q & ~link_clr) | link_set;
      if (link_re) link_raddr_q <= link_raddr;
    end
  end

  assign link_rdata = link_word[read_sel];

  // ===========================================================================
  // Record FIFO, write state and bitmap registers
  // ===========================================================================

  logic [         1:0] n_take;
  logic [         1:0] fifo_pops;
  logic [         1:0] dec_used;
  logic [         1:0] n_push;
  logic [FifoPtrW-1:0] tail_pos;

  always_comb begin
    n_take    = 2'(take[0]) + 2'(take[1]);
    fifo_pops = (32'(n_take) > 32'(fifo_cnt_q)) ? 2'(fifo_cnt_q) : n_take;
    dec_used  = n_take - fifo_pops;
    n_push    = dec_n - dec_used;
    tail_pos  = fifo_wrap(32'(fifo_head_q) + 32'(fifo_cnt_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_head_q <= '0;
      fifo_cnt_q  <= '0;
      barrier_q   <= '0;
    end else begin
      fifo_head_q <= fifo_wrap(32'(fifo_head_q) + 32'(fifo_pops));
      fifo_cnt_q  <= fifo_cnt_q - FifoCntW'(fifo_pops) + FifoCntW'(n_push);
      if (link.init) barrier_q <= fifo_cnt_q - FifoCntW'(fifo_pops);
      else if (barrier_q >= FifoCntW'(fifo_pops)) barrier_q <= barrier_q - FifoCntW'(fifo_pops);
      else barrier_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      if (32'(i) < 32'(n_push)) begin
        fifo_q[fifo_wrap(32'(tail_pos)+32'(i))] <= dec_ent[32'(dec_used)+i];
      end
    end
  end

  // ===========================================================================
  // Index decoders
  // ===========================================================================

  // Each one-hot vector is the AND of two predecoded halves of its index.
  // A shift of a constant one would be mapped as a barrel shifter instead,
  // and a procedural loop over every cell exceeds the frontend's unroll limit.
  localparam int unsigned ChanLowW = ChanW / 2;
  localparam int unsigned ChanLowN = 1 << ChanLowW;
  localparam int unsigned ChanHighW = ChanW - ChanLowW;
  localparam int unsigned ChanHighN = 1 << ChanHighW;
  localparam int unsigned CellLowW = PtrW / 2;
  localparam int unsigned CellLowN = 1 << CellLowW;
  localparam int unsigned CellHighW = PtrW - CellLowW;
  localparam int unsigned CellHighN = 1 << CellHighW;

  // Channel sources
  localparam int unsigned ChanOpen0 = 0;
  localparam int unsigned ChanOpen1 = 1;
  localparam int unsigned ChanClr0 = 2;
  localparam int unsigned ChanSet0 = 3;
  localparam int unsigned ChanClr1 = 4;
  localparam int unsigned ChanSet1 = 5;
  localparam int unsigned ChanTail0 = 6;
  localparam int unsigned ChanTail1 = 7;
  localparam int unsigned ChanAbort = 8;
  localparam int unsigned ChanSrcs = 9;

  // Cell sources
  localparam int unsigned CellLink0 = 0;
  localparam int unsigned CellLink1 = 1;
  localparam int unsigned CellAlloc0 = 2;
  localparam int unsigned CellAlloc1 = 3;
  localparam int unsigned CellFree0 = 4;
  localparam int unsigned CellFree1 = 5;
  localparam int unsigned CellSrcs = 6;

  logic     [ChanSrcs-1:0]                chan_valid;
  mc_chan_t [ChanSrcs-1:0]                chan_index;
  logic     [ChanSrcs-1:0][ ChanLowN-1:0] chan_low;
  logic     [ChanSrcs-1:0][ChanHighN-1:0] chan_high;
  logic     [ChanSrcs-1:0][        N-1:0] chan_hit;
  logic     [CellSrcs-1:0]                cell_valid;
  ptr_t     [CellSrcs-1:0]                cell_index;
  logic     [CellSrcs-1:0][ CellLowN-1:0] cell_low;
  logic     [CellSrcs-1:0][CellHighN-1:0] cell_high;
  logic     [CellSrcs-1:0][    Cells-1:0] cell_hit;

  always_comb begin
    chan_valid = {
      sweep_done,
      beat_done[1],
      beat_done[0],
      set_half[1],
      clr_half[1],
      set_half[0],
      clr_half[0],
      open_upd[1],
      open_upd[0]
    };
    chan_index = {
      sweep_chan,
      beat_chan[1],
      beat_chan[0],
      cand[1].rec.hdr.chan,
      cand[1].rec.hdr.chan,
      cand[0].rec.hdr.chan,
      sweep_now ? sweep_chan : cand[0].rec.hdr.chan,
      prs_rec[1].hdr.chan,
      prs_rec[0].hdr.chan
    };
    cell_valid = {rd_free[1], rd_free[0], alloc[1], alloc[0], link_we[1], link_we[0]};
    cell_index = {
      rd_free_ptr[1], rd_free_ptr[0], alloc_ptr[1], alloc_ptr[0], link_waddr[1], link_waddr[0]
    };

    for (int i = 0; i < int'(ChanSrcs); i++) begin
      for (int k = 0; k < int'(ChanLowN); k++) begin
        chan_low[i][k] = chan_index[i][ChanLowW-1:0] == ChanLowW'(k);
      end
      for (int k = 0; k < int'(ChanHighN); k++) begin
        chan_high[i][k] = chan_valid[i] && (chan_index[i][ChanW-1:ChanLowW] == ChanHighW'(k));
      end
    end
    for (int i = 0; i < int'(CellSrcs); i++) begin
      for (int k = 0; k < int'(CellLowN); k++) begin
        cell_low[i][k] = cell_index[i][CellLowW-1:0] == CellLowW'(k);
      end
      for (int k = 0; k < int'(CellHighN); k++) begin
        cell_high[i][k] = cell_valid[i] && (cell_index[i][PtrW-1:CellLowW] == CellHighW'(k));
      end
    end
  end

  for (genvar i = 0; i < int'(ChanSrcs); i++) begin : g_chan_src
    for (genvar c = 0; c < int'(N); c++) begin : g_chan
      assign chan_hit[i][c] = chan_high[i][c/ChanLowN] && chan_low[i][c%ChanLowN];
    end
  end

  for (genvar i = 0; i < int'(CellSrcs); i++) begin : g_cell_src
    for (genvar k = 0; k < int'(Cells); k++) begin : g_cell
      assign cell_hit[i][k] = cell_high[i][k/CellLowN] && cell_low[i][k%CellLowN];
    end
  end

  // ===========================================================================
  // Bit updates
  // ===========================================================================

  // The second record or slot is applied after the first
  logic [    N-1:0] open_next;
  logic [    N-1:0] half_next;
  logic [    N-1:0] abort_done;
  logic [Cells-1:0] cells_taken;
  logic [Cells-1:0] cells_freed;

  for (genvar c = 0; c < int'(N); c++) begin : g_chan_next
    assign open_next[c] = chan_hit[ChanOpen1][c] ? open_val[1] :
                          chan_hit[ChanOpen0][c] ? open_val[0] : open_q[c];
    assign half_next[c] = chan_hit[ChanSet1][c] || (!chan_hit[ChanClr1][c] &&
                          (chan_hit[ChanSet0][c] || (!chan_hit[ChanClr0][c] && half_q[c])));
  end

  assign link_set    = cell_hit[CellLink1];
  assign link_clr    = cell_hit[CellLink0];
  assign abort_done  = chan_hit[ChanAbort];
  assign cells_taken = cell_hit[CellAlloc0] | cell_hit[CellAlloc1];
  assign cells_freed = cell_hit[CellFree0] | cell_hit[CellFree1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      abort_req_q <= '0;
      half_q      <= '0;
      free_q      <= '1;
      rot_q       <= '0;
    end else begin
      rot_q <= rot_q + 1'b1;

      if (link.init) begin
        open_q      <= '0;
        abort_req_q <= (abort_req_q | open_q) & ~abort_done;
      end else begin
        open_q      <= open_next;
        abort_req_q <= abort_req_q & ~abort_done;
      end

      half_q <= half_next;
      free_q <= (free_q & ~cells_taken) | cells_freed;
    end
  end

  // Per-channel pointers, one decoded enable per channel and slot
  logic [1:0][N-1:0] pend_en;
  logic [1:0][N-1:0] tail_en;

  assign pend_en = {chan_hit[ChanSet1], chan_hit[ChanSet0]};
  assign tail_en = {chan_hit[ChanTail1], chan_hit[ChanTail0]};

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(N); c++) begin
      for (int s = 0; s < 2; s++) begin
        if (pend_en[s][c]) begin
          pend_q[c] <= alloc_ptr[s];
          cls_q[c]  <= cand[s].rec.hdr.cls;
        end
        if (tail_en[s][c]) tail_q[c] <= beat_new[s].cell_a;
      end
    end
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
        bank_wdata[bank_of(alloc_ptr[s])] = cand[s].rec.data;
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

  mc_rxbuf_out #(
      .CFG(CFG)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_chan_ready(rx_chan_ready),
      .beat_done    (beat_done),
      .beat_chan    (beat_chan),
      .beat_new     (beat_new),
      .head_direct  (head_direct),
      .disc_wait    (disc_wait_q),
      .link_we      (link_we),
      .link_waddr   (link_waddr),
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

  always_comb begin
    logic slot;
    evt            = '0;
    evt.recv_valid = recv;
    evt.recv_chan  = {prs_rec[1].hdr.chan, prs_rec[0].hdr.chan};

    slot           = '0;
    for (int i = 0; i < 2; i++) begin
      if (rd_credit[i]) begin
        evt.free_valid[slot] = 1'b1;
        evt.free_chan[slot]  = rd_free_chan;
        slot                 = slot + 1'b1;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (disc_free[s]) begin
        evt.free_valid[slot] = 1'b1;
        evt.free_chan[slot]  = disc_chan[s];
        slot                 = slot + 1'b1;
      end
    end

    evt.rel_valid = rel_take;
    evt.rel_chan  = rel_chan;
    evt.rel_count = 6'(rel_len_m1) + 6'd1;
  end

  // Two more records must fit behind everything already accepted
  always_comb begin
    int unsigned pending;
    pending = 32'(fifo_cnt_q) + 32'(prs_valid[0]) + 32'(prs_valid[1]) +
              (acc_valid ? 32'd2 : 32'd0) + 32'd2;
    room = pending <= FifoDepth;
  end

  // ===========================================================================
  // Drop log
  // ===========================================================================

  // Dropped records are reported one per cycle in arrival order. The
  // channels of the records still to report wait in a shift register.
  localparam int unsigned DropQ = (1 << DropW) - 1;

  logic     [DropW-1:0] drop_pend_q;
  logic     [  DropW:0] drop_sum;
  mc_chan_t [DropQ-1:0] drop_queue_q;
  mc_chan_t [      1:0] drop_new;
  mc_chan_t [  DropQ:0] drop_order;

  assign drop_sum = (DropW + 1)'(drop_pend_q) + (DropW + 1)'(drop[0]) + (DropW + 1)'(drop[1]);

  // Waiting channels first, then this cycle's drops, earlier record first
  always_comb begin
    drop_new[0] = drop[0] ? prs_rec[0].hdr.chan : prs_rec[1].hdr.chan;
    drop_new[1] = prs_rec[1].hdr.chan;
    for (int k = 0; k <= int'(DropQ); k++) begin
      if (k < int'(drop_pend_q)) drop_order[k] = drop_queue_q[k];
      else if (k == int'(drop_pend_q)) drop_order[k] = drop_new[0];
      else drop_order[k] = drop_new[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_evt     <= 1'b0;
      drop_chan    <= '0;
      drop_pend_q  <= '0;
      drop_queue_q <= '0;
    end else begin
      drop_evt <= drop_sum != '0;
      if (drop_sum != '0) drop_chan <= drop_order[0];
      drop_queue_q <= drop_order[DropQ:1];
      if (drop_sum == '0) drop_pend_q <= '0;
      else if (drop_sum > (DropW + 1)'({DropW{1'b1}})) drop_pend_q <= '1;
      else drop_pend_q <= DropW'(drop_sum - 1'b1);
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

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc[0] |-> free_q[alloc_ptr[0]]);

  a_alloc_free_1 :
  assert property (@(posedge clk) disable iff (!rst_n) alloc[1] |-> free_q[alloc_ptr[1]]);

  a_read_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) rd_free[0] |-> !free_q[rd_free_ptr[0]]);

  a_read_in_use_1 :
  assert property (@(posedge clk) disable iff (!rst_n) rd_free[1] |-> !free_q[rd_free_ptr[1]]);

  a_parse_two_ends :
  assert property (@(posedge clk) disable iff (!rst_n) !prs_overrun);

  a_free_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(rd_frees) + 32'(disc_free[0]) + 32'(disc_free[1]) <= 2);

endmodule
