// =============================================================================
// mc_txbuf.sv : transmit staging buffer with bypass
// =============================================================================

module mc_txbuf
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type grant_t = mc_grant_t,
    parameter type rec_pair_t = mc_rec_pair_t,
    parameter type bypass_req_t = mc_bypass_req_t,
    parameter type tbl_req_t = mc_tbl_req_t,
    localparam int unsigned N = CFG.channels
) (
    input  logic                         clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the initialization pulse is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mc_link_ctl_t                 link,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         s_tvalid,
    output logic                         s_tready,
    input  logic         [    BeatW-1:0] s_tdata,
    input  logic         [BeatBytes-1:0] s_tkeep,
    input  logic                         s_tlast,
    input  logic         [    ChanW-1:0] s_tdest,
    input  logic         [          0:0] s_tuser,
    output logic         [        N-1:0] tx_chan_ready,
    output logic                         stage_valid,
    output mc_chan_t                     stage_chan,
    output logic                         stage_two,
    output logic         [        N-1:0] head_lat,
    output logic         [        N-1:0] head_two_ok,
    output logic                         byp_valid,
    output bypass_req_t                  byp_req,
    input  logic                         byp_gnt,
    input  logic                         grant_valid,
    input  grant_t                       grant,
    input  logic         [        N-1:0] grant_onehot,
    output rec_pair_t                    rec_out,
    input  tbl_req_t                     tbl_req,
    output logic         [         15:0] tbl_rdata,
    output logic                         tkeep_err
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Cells = CFG.tx_cells;
  localparam int unsigned Banks = CFG.tx_banks;
  localparam int unsigned BankDepth = Cells / Banks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned IndexW = $clog2(BankDepth);
  localparam int unsigned AddrW = BankW + IndexW;
  localparam int unsigned CountW = $clog2(Cells + 1);
  localparam int unsigned FreeW = $clog2(BankDepth + 1);
  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;
  localparam logic [1:0] BypWaitMax = 2'd2;
  localparam int unsigned Resv = CFG.tx_resv_cells;
  localparam int unsigned WideW = CountW + 2;
  localparam int unsigned KeepIdxW = $clog2(BeatBytes);
  localparam int unsigned LastByte = BeatBytes - 1;
  localparam int unsigned CellLenW = $clog2(CellBytes);

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [WideW-1:0] wide_t;

  // Record header without its channel, as kept beside each cell
  typedef struct packed {
    logic [CellLenW-1:0] len_m1;
    logic                cls;
    logic                eop;
    logic                sop;
  } cell_hdr_t;

  // Header bits kept per cell beside the bank. A cell shorter than
  // CellBytes keeps its length in its last data byte, which is beyond the
  // record.
  typedef struct packed {
    logic full;
    logic cls;
    logic eop;
    logic sop;
  } cell_flags_t;

  localparam int unsigned CellFlagsW = $bits(cell_flags_t);
  localparam int unsigned LenByteLo = CellW - 8;

  // Link read of a grant, applied to the list in the next cycle
  typedef struct packed {
    logic       head_next1;  // head becomes next1 of the old head2
    logic [1:0] head2_sel;   // head2 becomes next1 (1) or next2 (2) of the old head2
    logic       bad_check;   // old head2 and its next1 leave: a same-bank pair less
    logic       lat;         // head_lat follows the new head
    logic       lat_next1;   // new head is next1 of the old head2, else the old head2
  } fill_t;

  // A channel's list tail, pair count, quota and packet state, as carried
  // beside a beat in the skid and input registers
  typedef struct packed {
    count_t      count;
    addr_t       tail;
    addr_t       prev;
    count_t      bad;
    logic [15:0] quota;
    logic        open;
    logic        open_cls;
  } held_t;

  // This cycle's writes to the channel state, by kind
  typedef struct packed {
    count_t      g_count;   // grant, with the append of its own channel
    count_t      a_count;   // append
    count_t      a_bad;     // append to a channel not granted
    logic        same;      // grant and append name one channel
    count_t      f_bad;     // link fill
    addr_t       tail;      // append
    addr_t       prev;
    logic [15:0] quota;     // table write
    logic        open;      // beat taken
    logic        open_cls;
  } held_upd_t;

  typedef struct packed {
    logic [BeatW-1:0]     data;
    logic [BeatBytes-1:0] keep;
    logic                 last;
    mc_chan_t             chan;
    logic                 user;
  } beat_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Each helper uses one field of the cell address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(addr_t addr);
    return addr[AddrW-1:IndexW];
  endfunction

  function automatic index_t index_of(addr_t addr);
    return addr[IndexW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ChanIdxW-1:0] chan_idx(mc_chan_t chan);
    return chan[ChanIdxW-1:0];
  endfunction

  // One-hot channel decode, from two predecoded halves of the index
  localparam int unsigned HotLoW = ChanIdxW / 2;
  localparam int unsigned HotHiW = ChanIdxW - HotLoW;

  function automatic logic [N-1:0] chan_hot(logic [ChanIdxW-1:0] idx, logic en);
    logic [(1 << HotLoW)-1:0] lo;
    logic [(1 << HotHiW)-1:0] hi;
    logic [       N-1:0] hot;
    for (int j = 0; j < (1 << HotLoW); j++) lo[j] = en && idx[HotLoW-1:0] == HotLoW'(j);
    for (int j = 0; j < (1 << HotHiW); j++) hi[j] = idx[ChanIdxW-1:HotLoW] == HotHiW'(j);
    for (int c = 0; c < N; c++) hot[c] = lo[c%(1<<HotLoW)] && hi[c>>HotLoW];
    return hot;
  endfunction

  // Shared cells charged to a channel holding the given count
  function automatic wide_t over_resv(wide_t cells);
    return (cells > WideW'(Resv)) ? cells - WideW'(Resv) : '0;
  endfunction

  // First set bit of the mask at or after start, wrapping
  function automatic logic [BankW:0] pick_bank(logic [Banks-1:0] mask, bank_t start);
    logic  [BankW:0] pick;
    bank_t           candidate;
    pick = '0;
    for (int i = Banks - 1; i >= 0; i--) begin
      candidate = start + bank_t'(i);
      if (mask[candidate]) pick = {1'b1, candidate};
    end
    return pick;
  endfunction

  // The carried state of a channel after this cycle's writes, which name the
  // channel as the hit bits tell: grant (g), append (a), link fill (f), table
  // write (w) and beat taken (t)
  function automatic held_t held_step(held_t cur, held_upd_t upd, logic g, logic a, logic f,
                                      logic w, logic t);
    held_t nxt;
    nxt = cur;
    if (g) nxt.count = upd.g_count;
    else if (a) nxt.count = upd.a_count;
    if (a && !upd.same) nxt.bad = upd.a_bad;
    else if (f) nxt.bad = upd.f_bad;
    if (a) begin
      nxt.tail = upd.tail;
      nxt.prev = upd.prev;
    end
    if (w) nxt.quota = upd.quota;
    if (t) begin
      nxt.open     = upd.open;
      nxt.open_cls = upd.open_cls;
    end
    return nxt;
  endfunction

  // Positions of a list left to the link read of a grant
  function automatic fill_t grant_fill(count_t count, logic [1:0] consume);
    fill_t  fill;
    count_t rem;
    rem             = count - count_t'(consume);
    fill.head_next1 = consume == 2'd2 && rem >= count_t'(1);
    fill.head2_sel  = (rem >= count_t'(2)) ? consume : 2'd0;
    fill.bad_check  = consume == 2'd2 && count >= count_t'(3);
    fill.lat        = consume != 2'd0 && rem >= count_t'(1);
    fill.lat_next1  = consume == 2'd2;
    return fill;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  // Per channel list: cell count, the first two cells, the last two cells
  // and the number of adjacent cell pairs that share a bank
  count_t chan_count  [    N];
  addr_t  chan_head   [    N];
  addr_t  chan_head2  [    N];
  addr_t  chan_tail   [    N];
  addr_t  chan_prev   [    N];
  count_t chan_bad    [    N];
  logic   open        [    N];
  logic   open_cls    [    N];
  held_t  in_st;
  held_t  skid_st;
  count_t shared_used;
  count_t cells_used;
  bank_t  rotate;

  // ===========================================================================
  // Input stage with skid register
  // ===========================================================================

  beat_t  port_beat;
  beat_t  in_beat;
  beat_t  skid_beat;
  logic   in_valid;
  logic   in_half;
  logic   skid_valid;
  logic   ready_q;
  logic   accept;
  logic   in_take;
  logic   in_split;
  logic   skid_next;

  assign port_beat = '{
          data: s_tdata,
          keep: s_tkeep,
          last: s_tlast,
          chan: s_tdest,
          user: s_tuser[0]
      };

  assign s_tready = ready_q;
  assign accept = s_tvalid && ready_q;
  assign skid_next = in_valid && !in_take && (skid_valid || accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid   <= 1'b0;
      in_half    <= 1'b0;
      skid_valid <= 1'b0;
      ready_q    <= 1'b0;
    end else begin
      if (!in_valid || in_take) begin
        in_valid <= skid_valid || accept;
        in_half  <= 1'b0;
      end else if (in_split) begin
        in_half <= 1'b1;
      end
      skid_valid <= skid_next;
      ready_q    <= !skid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!in_valid || in_take) in_beat <= skid_valid ? skid_beat : port_beat;
    if (accept && in_valid && !in_take) skid_beat <= port_beat;
  end

  // ===========================================================================
  // TKEEP check
  // ===========================================================================

  logic keep_contiguous;
  logic keep_bad;

  assign keep_contiguous = ((s_tkeep >> 1) & ~s_tkeep) == '0;
  assign keep_bad = s_tlast ? (!keep_contiguous || s_tkeep == '0) : (s_tkeep != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tkeep_err <= 1'b0;
    else tkeep_err <= accept && keep_bad;
  end

  // ===========================================================================
  // Beat decode
  // ===========================================================================

  logic      [KeepIdxW-1:0] beat_len_m1;
  logic                     two_cells;
  logic      [         1:0] cells_left;
  logic                     beat_sop;
  logic                     beat_cls;
  cell_hdr_t                hdr_lo;
  cell_hdr_t                hdr_hi;
  cell_hdr_t                first_hdr;
  logic      [   CellW-1:0] first_data;
  mc_chan_t                 ac;

  always_comb begin
    beat_len_m1 = KeepIdxW'(LastByte);
    if (in_beat.last) begin
      beat_len_m1 = '0;
      for (int i = 0; i < BeatBytes; i++) begin
        if (in_beat.keep[i]) beat_len_m1 = KeepIdxW'(i);
      end
    end
  end

  assign ac = in_beat.chan;
  assign two_cells = beat_len_m1 >= KeepIdxW'(CellBytes);
  assign cells_left = (two_cells && !in_half) ? 2'd2 : 2'd1;
  assign beat_sop = !in_st.open;
  assign beat_cls = beat_sop ? in_beat.user : in_st.open_cls;

  assign hdr_lo = '{
          len_m1: two_cells ? CellLenW'(CellBytes - 1) : beat_len_m1[CellLenW-1:0],
          cls: beat_cls,
          eop: in_beat.last && !two_cells,
          sop: beat_sop
      };

  assign hdr_hi = '{
          len_m1: beat_len_m1[CellLenW-1:0],
          cls: beat_cls,
          eop: in_beat.last,
          sop: 1'b0
      };

  assign first_hdr = in_half ? hdr_hi : hdr_lo;
  assign first_data = in_half ? in_beat.data[BeatW-1:CellW] : in_beat.data[CellW-1:0];

  // ===========================================================================
  // Link read of the previous grant
  // ===========================================================================

  // A grant reads the links of its channel's head2 in the cycle it arrives,
  // and keeps its channel's new head fields (head, head2 and same-bank pair
  // count) in the fill register instead of the list. The register files
  // return the links in the next cycle, where they complete those fields:
  // the filled fields stand in for the stored ones for every event of that
  // cycle, and are written back unless an append writes them itself.

  logic                fill_valid;
  logic [ChanIdxW-1:0] fill_chan;
  fill_t               fill_q;
  bank_t               fill_bank;
  addr_t               link_next1;
  logic                link_next1_cls;
  addr_t               link_next2;
  logic                link_self_cls;
  addr_t               fill_head_q;
  addr_t               fill_head2_q;
  count_t              fill_bad_q;
  addr_t               fill_head;
  addr_t               fill_head2;
  count_t              fill_bad;

  always_comb begin
    fill_head  = fill_q.head_next1 ? link_next1 : fill_head_q;
    fill_head2 = fill_head2_q;
    if (fill_q.head2_sel == 2'd1) fill_head2 = link_next1;
    if (fill_q.head2_sel == 2'd2) fill_head2 = link_next2;
    fill_bad = fill_bad_q;
    if (fill_q.bad_check && bank_of(link_next1) == fill_bank) fill_bad = fill_bad - 1'b1;
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  logic                    grant_release;
  mc_chan_t                gc;
  logic     [ChanIdxW-1:0] gi;
  logic                    g_fwd;
  logic                    read_go;
  logic     [         1:0] consume;
  count_t                  g_count;
  addr_t                   g_head;
  addr_t                   g_head2;
  count_t                  g_bad;
  addr_t                   list_head;
  addr_t                   list_head2;
  count_t                  list_bad;
  count_t                  g_rem;
  bank_t                   read_bank0;
  bank_t                   read_bank1;
  logic     [   Banks-1:0] read_mask;
  fill_t                   grant_fill_now;

  assign grant_release  = grant.rel;

  assign gc             = grant.chan;
  assign gi             = chan_idx(gc);
  assign g_fwd          = fill_valid && fill_chan == gi;
  assign read_go        = grant_valid && !grant_release;
  assign consume        = read_go ? (grant.two ? 2'd2 : 2'd1) : 2'd0;
  assign g_head         = g_fwd ? fill_head : list_head;
  assign g_head2        = g_fwd ? fill_head2 : list_head2;
  assign g_bad          = g_fwd ? fill_bad : list_bad;
  assign g_rem          = g_count - count_t'(consume);
  assign read_bank0     = bank_of(g_head);
  assign read_bank1     = bank_of(g_head2);
  assign grant_fill_now = grant_fill(g_count, consume);

  // The list of the granted channel is read through the one-hot copy of
  // grant.chan, one register per channel in sched, so that no select line
  // drives more than its own channel's fields.
  always_comb begin
    g_count    = '0;
    list_head  = '0;
    list_head2 = '0;
    list_bad   = '0;
    for (int c = 0; c < N; c++) begin
      g_count    = g_count | (chan_count[c] & {CountW{grant_onehot[c]}});
      list_head  = list_head | (chan_head[c] & {AddrW{grant_onehot[c]}});
      list_head2 = list_head2 | (chan_head2[c] & {AddrW{grant_onehot[c]}});
      list_bad   = list_bad | (chan_bad[c] & {CountW{grant_onehot[c]}});
    end
  end

  always_comb begin
    read_mask = '0;
    if (read_go) read_mask[read_bank0] = 1'b1;
    if (read_go && grant.two) read_mask[read_bank1] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
      fill_chan  <= '0;
      fill_q     <= '0;
      fill_bank  <= '0;
    end else begin
      fill_valid <= read_go;
      fill_chan  <= gi;
      fill_q     <= grant_fill_now;
      fill_bank  <= read_bank1;
    end
  end

  // ===========================================================================
  // Write allocation
  // ===========================================================================

  logic     [ChanIdxW-1:0] ai;
  logic                    a_fwd;
  count_t                  a_count;
  addr_t                   a_tail;
  addr_t                   a_prev;
  count_t                  a_bad;
  count_t                  a_rem;
  logic                    pair_ok;
  logic     [   Banks-1:0] bank_nonempty;
  index_t                  free_head     [Banks];
  logic     [   FreeW-1:0] free_count    [Banks];
  logic     [   Banks-1:0] avail;
  logic     [   Banks-1:0] prefer;
  logic     [     BankW:0] pick0;
  logic     [     BankW:0] pick1;
  logic     [   Banks-1:0] write_mask;
  logic                    quota_ok;
  logic                    place;
  logic     [         1:0] append;
  logic                    bypass_take;
  logic                    byp_hold;
  logic                    grant_seen_q;
  logic     [         1:0] byp_wait_q;
  addr_t                   new0;
  addr_t                   new1;
  logic                    same_chan;

  assign ai      = chan_idx(ac);
  assign a_fwd   = fill_valid && fill_chan == ai;
  assign a_count = in_st.count;
  assign a_tail  = in_st.tail;
  assign a_prev  = in_st.prev;
  assign a_bad   = a_fwd ? fill_bad : in_st.bad;
  assign avail   = bank_nonempty & ~read_mask;

  // Two cells are appended together only when the channel's last two cells
  // are in different banks, so that the far links of the two take one write
  // each (mc_txbuf_link). Such a pair exists only after banks ran short.
  assign pair_ok = !(a_count >= count_t'(2) && bank_of(a_prev) == bank_of(a_tail));

  always_comb begin
    prefer = avail;
    if (a_count != '0) prefer[bank_of(a_tail)] = 1'b0;
    if (prefer == '0) prefer = avail;
  end

  assign pick0       = pick_bank(prefer, rotate);
  assign pick1       = pick_bank(avail & ~(Banks'(1) << pick0[BankW-1:0]), pick0[BankW-1:0] + 1'b1);
  assign new0        = {pick0[BankW-1:0], free_head[pick0[BankW-1:0]]};
  assign new1        = {pick1[BankW-1:0], free_head[pick1[BankW-1:0]]};

  // The write is gated by the bypass grant, which sched returns in the same
  // cycle. A refused bypass writes at once unless it is held as below.
  assign bypass_take = byp_valid && byp_gnt;
  assign place       = in_valid && quota_ok && pick0[BankW] && !bypass_take && !byp_hold;

  // A latency beat refused while a grant holds the rec_out slot stays in the
  // input register for up to two cycles, because sched frees the slot for it
  // in that time. Any other refusal writes it to the RAM at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_seen_q <= 1'b0;
      byp_wait_q   <= '0;
    end else begin
      grant_seen_q <= grant_valid && !link.init;
      byp_wait_q   <= byp_hold ? byp_wait_q + 2'd1 : '0;
    end
  end

  assign byp_hold = byp_valid && beat_cls && !byp_gnt && (grant_valid || grant_seen_q) &&
      byp_wait_q != BypWaitMax;
  assign append = !place ? 2'd0 : (cells_left == 2'd2 && pick1[BankW] && pair_ok) ? 2'd2 : 2'd1;
  assign in_split = place && cells_left == 2'd2 && !(pick1[BankW] && pair_ok);
  assign in_take = bypass_take || (place && !in_split);
  assign same_chan = read_go && place && (gi == ai);
  assign a_rem = a_count - (same_chan ? count_t'(consume) : '0);

  always_comb begin
    write_mask = '0;
    if (append != 2'd0) write_mask[pick0[BankW-1:0]] = 1'b1;
    if (append == 2'd2) write_mask[pick1[BankW-1:0]] = 1'b1;
  end

  // ===========================================================================
  // List updates
  // ===========================================================================

  // Each event's update is computed once for the channel it names. The grant
  // writes its channel's count at once, including the append to the same
  // channel, and its head fields through the fill register in the next
  // cycle. The append writes the tail fields, and the count and head fields
  // of any other channel. The fill writes the head fields the append leaves.

  logic             link_inc;
  count_t           g_new_count;
  addr_t            g_new_head;
  addr_t            g_new_head2;
  count_t           g_new_bad;
  count_t           a_new_count;
  count_t           a_new_bad;
  logic             a_head_we;
  logic             a_head2_we;
  wide_t            shared_sum;
  logic   [N-1:0]   grant_hot;
  logic   [N-1:0]   append_hot;
  logic   [N-1:0]   fill_hot;

  // A cell appended behind a cell of its own bank adds a same-bank pair
  assign link_inc = append != 2'd0 && a_rem >= count_t'(1) && bank_of(a_tail) == bank_of(new0);

  // Grant, with the append of its own channel. A head position that comes
  // from the links keeps its old value here and is filled in the next cycle.
  always_comb begin
    g_new_count = g_rem + (same_chan ? count_t'(append) : '0);
    if (g_rem == '0) g_new_head = new0;
    else if (consume == 2'd1) g_new_head = g_head2;
    else g_new_head = g_head;
    if (g_rem == '0) g_new_head2 = new1;
    else if (g_rem == count_t'(1)) g_new_head2 = new0;
    else g_new_head2 = g_head2;
    g_new_bad = g_bad;
    if (g_count >= count_t'(2) && bank_of(g_head) == bank_of(g_head2))
      g_new_bad = g_new_bad - 1'b1;
    if (same_chan && link_inc) g_new_bad = g_new_bad + 1'b1;
  end

  // The grant's head fields wait in the fill register for the link read
  always_ff @(posedge clk) begin
    fill_head_q  <= g_new_head;
    fill_head2_q <= g_new_head2;
    fill_bad_q   <= g_new_bad;
  end

  // Append to a channel not granted in this cycle
  assign a_new_count = a_count + count_t'(append);
  assign a_new_bad   = a_bad + (link_inc ? count_t'(1) : '0);
  assign a_head_we   = a_count == '0;
  assign a_head2_we  = a_count <= count_t'(1);

  always_comb begin
    shared_sum = WideW'(shared_used);
    if (read_go) begin
      shared_sum = shared_sum - over_resv(WideW'(g_count)) + over_resv(WideW'(g_new_count));
    end
    if (place && !same_chan) begin
      shared_sum = shared_sum - over_resv(WideW'(a_count)) + over_resv(WideW'(a_new_count));
    end
  end

  assign grant_hot  = grant_onehot & {N{read_go}};
  assign append_hot = chan_hot(ai, place);
  assign fill_hot   = chan_hot(fill_chan, fill_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        chan_count[c] <= '0;
        chan_head[c]  <= '0;
        chan_head2[c] <= '0;
        chan_bad[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < N; c++) begin
        if (grant_hot[c]) chan_count[c] <= g_new_count;
        else if (append_hot[c]) chan_count[c] <= a_new_count;
        if (append_hot[c] && !same_chan) chan_bad[c] <= a_new_bad;
        else if (fill_hot[c]) chan_bad[c] <= fill_bad;
        if (append_hot[c] && !same_chan && a_head_we) chan_head[c] <= new0;
        else if (fill_hot[c]) chan_head[c] <= fill_head;
        if (append_hot[c] && !same_chan && a_head2_we) chan_head2[c] <= a_count == '0 ? new1 : new0;
        else if (fill_hot[c]) chan_head2[c] <= fill_head2;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        chan_tail[c] <= '0;
        chan_prev[c] <= '0;
      end
    end else begin
      for (int c = 0; c < N; c++) begin
        if (append_hot[c]) begin
          chan_tail[c] <= (append == 2'd2) ? new1 : new0;
          chan_prev[c] <= (append == 2'd2) ? new0 : a_tail;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_used <= '0;
      cells_used  <= '0;
    end else begin
      shared_used <= count_t'(shared_sum);
      cells_used  <= cells_used + count_t'(append) - count_t'(consume);
    end
  end

  // Links of the appended cells. A link is written only while its cell stays
  // listed, because a consumed cell can be reallocated to another channel.
  mc_txbuf_link #(
      .CELLS(Cells),
      .BANKS(Banks)
  ) u_link (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_en    (read_go),
      .rd_addr  (g_head2),
      .next1    (link_next1),
      .next1_cls(link_next1_cls),
      .next2    (link_next2),
      .self_cls (link_self_cls),
      .append   (append),
      .new0     (new0),
      .new1     (new1),
      .cls      (beat_cls),
      .link_tail(append != 2'd0 && a_rem >= count_t'(1)),
      .tail     (a_tail),
      .link_prev(append != 2'd0 && a_rem >= count_t'(2)),
      .tail_prev(a_prev)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rotate <= '0;
    else if (append == 2'd2) rotate <= pick1[BankW-1:0] + 1'b1;
    else if (append == 2'd1) rotate <= pick0[BankW-1:0] + 1'b1;
  end

  // ===========================================================================
  // Channel state of the held beats
  // ===========================================================================

  // The channel state of a beat is read from the tables once, at the port,
  // and then carried with the beat through the skid and input registers,
  // taking every write to the tables that names its channel.

  logic          [ChanIdxW-1:0] pi;
  logic          [ChanIdxW-1:0] si;
  logic                         tbl_write;
  logic          [ChanIdxW-1:0] tbl_idx;
  logic          [        15:0] port_quota;
  held_t                        port_st;
  held_upd_t                    upd;
  held_t                        port_next;
  held_t                        skid_next_st;
  held_t                        in_next_st;

  assign pi        = chan_idx(s_tdest);
  assign si        = chan_idx(skid_beat.chan);
  assign tbl_write = tbl_req.wr && tbl_req.tbl == TBL_QUOTA;
  assign tbl_idx   = chan_idx(tbl_req.chan);

  assign port_st = '{
          count: chan_count[pi],
          tail: chan_tail[pi],
          prev: chan_prev[pi],
          bad: chan_bad[pi],
          quota: port_quota,
          open: open[pi],
          open_cls: open_cls[pi]
      };

  assign upd = '{
          g_count: g_new_count,
          a_count: a_new_count,
          a_bad: a_new_bad,
          same: same_chan,
          f_bad: fill_bad,
          tail: (append == 2'd2) ? new1 : new0,
          prev: (append == 2'd2) ? new0 : a_tail,
          quota: tbl_req.wdata,
          open: !in_beat.last,
          open_cls: beat_cls
      };

  assign port_next = held_step(port_st, upd, read_go && gi == pi, place && ai == pi,
                               fill_valid && fill_chan == pi, tbl_write && tbl_idx == pi,
                               in_take && ai == pi);
  assign skid_next_st = held_step(skid_st, upd, read_go && gi == si, place && ai == si,
                                  fill_valid && fill_chan == si, tbl_write && tbl_idx == si,
                                  in_take && ai == si);
  assign in_next_st = held_step(in_st, upd, read_go && gi == ai, place, fill_valid && fill_chan == ai,
                                tbl_write && tbl_idx == ai, in_take);

  always_ff @(posedge clk) begin
    if (!in_valid || in_take) in_st <= skid_valid ? skid_next_st : port_next;
    else in_st <= in_next_st;
    if (accept && in_valid && !in_take) skid_st <= port_next;
    else skid_st <= skid_next_st;
  end

  // ===========================================================================
  // Packet state per channel
  // ===========================================================================

  logic [N-1:0] take_hot;

  assign take_hot = chan_hot(ai, in_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        open[c]     <= 1'b0;
        open_cls[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < N; c++) begin
        if (take_hot[c]) begin
          open[c]     <= !in_beat.last;
          open_cls[c] <= beat_cls;
        end
      end
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic      [CellW-1:0] ram_rdata[Banks];
  cell_flags_t           flags_rdata[Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic   push;
    index_t push_index;
    index_t addr;

    assign push = read_mask[b];
    assign push_index = index_of((read_bank0 == bank_t'(b)) ? g_head : g_head2);
    assign addr = read_mask[b] ? push_index : free_head[b];

    mc_txbuf_free #(
        .DEPTH(BankDepth)
    ) u_free (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (push),
        .push_index(push_index),
        .pop       (write_mask[b]),
        .head_index(free_head[b]),
        .count     (free_count[b]),
        .nonempty  (bank_nonempty[b])
    );

    cell_hdr_t        w_hdr;
    cell_flags_t      w_flags;
    logic [CellW-1:0] w_data;

    assign w_hdr  = (pick0[BankW-1:0] == bank_t'(b)) ? first_hdr : hdr_hi;
    assign w_data = (pick0[BankW-1:0] == bank_t'(b)) ? first_data : in_beat.data[BeatW-1:CellW];
    assign w_flags = '{full: w_hdr.len_m1 == '1, cls: w_hdr.cls, eop: w_hdr.eop, sop: w_hdr.sop};

    mc_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(CellW)
    ) u_ram (
        .clk  (clk),
        .ce   (read_mask[b] || write_mask[b]),
        .we   (write_mask[b]),
        .addr (addr),
        .wdata((w_hdr.len_m1 == '1) ? w_data : {8'(w_hdr.len_m1), w_data[LenByteLo-1:0]}),
        .rdata(ram_rdata[b])
    );

    mc_rf_1r1w #(
        .DEPTH(BankDepth),
        .WIDTH(CellFlagsW)
    ) u_hdr (
        .clk  (clk),
        .we   (write_mask[b]),
        .waddr(free_head[b]),
        .wdata(w_flags),
        .re   (read_mask[b]),
        .raddr(push_index),
        .rdata(flags_rdata[b])
    );
  end

  // ===========================================================================
  // Stage events and head state
  // ===========================================================================

  logic         lat_direct;
  logic         lat_fill;
  logic         lat_fill_cls;
  logic [N-1:0] lat_fill_hot;
  logic [N-1:0] lat_direct_hot;

  // A cell appended to an empty list sets its class at once. The class of a
  // head reached through a grant comes with the link read in the next cycle.
  assign lat_direct = place && a_rem == '0;
  assign lat_fill   = fill_valid && fill_q.lat && !(lat_direct && chan_idx(ac) == fill_chan);
  assign lat_fill_cls   = fill_q.lat_next1 ? link_next1_cls : link_self_cls;
  assign lat_fill_hot   = chan_hot(fill_chan, lat_fill);
  assign lat_direct_hot = chan_hot(ai, lat_direct);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_chan  <= '0;
      stage_two   <= 1'b0;
      head_lat    <= '0;
    end else begin
      stage_valid <= place;
      stage_chan  <= ac;
      stage_two   <= append == 2'd2;
      for (int c = 0; c < N; c++) begin
        if (lat_direct_hot[c]) head_lat[c] <= first_hdr.cls;
        else if (lat_fill_hot[c]) head_lat[c] <= lat_fill_cls;
      end
    end
  end

  // The granted channel's pair count is in the fill register for a cycle.
  // It is taken before the link read, which can only lower it.
  for (genvar c = 0; c < N; c++) begin : g_two_ok
    assign head_two_ok[c] = fill_hot[c] ? fill_bad_q == '0 : chan_bad[c] == '0;
  end

  // ===========================================================================
  // Bypass request
  // ===========================================================================

  assign byp_valid = in_valid && a_count == '0 && !link.init;

  always_comb begin
    byp_req      = '0;
    byp_req.chan = ac;
    byp_req.two  = cells_left == 2'd2;
    byp_req.lat  = beat_cls;
  end

  // ===========================================================================
  // Read pipeline and record output
  // ===========================================================================

  logic                      rd_valid;
  logic                      rd_release;
  logic                      rd_two;
  logic                      rd_lat;
  mc_chan_t                  rd_chan;
  logic       [CellLenW-1:0] rd_rel_m1;
  bank_t                     rd_bank0;
  bank_t                     rd_bank1;
  logic                      out_lat;
  logic       [         1:0] out_valid;
  mc_record_t [         1:0] out_rec;
  cell_hdr_t                 rd_hdr0;
  cell_hdr_t                 rd_hdr1;
  cell_flags_t               rd_flags0;
  cell_flags_t               rd_flags1;
  logic       [   CellW-1:0] rd_data0;
  logic       [   CellW-1:0] rd_data1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid   <= 1'b0;
      rd_release <= 1'b0;
      rd_two     <= 1'b0;
      rd_lat     <= 1'b0;
      rd_chan    <= '0;
      rd_rel_m1  <= '0;
      rd_bank0   <= '0;
      rd_bank1   <= '0;
    end else begin
      rd_valid   <= grant_valid && !link.init;
      rd_release <= grant_release;
      rd_two     <= grant.two;
      rd_lat     <= grant.lat;
      rd_chan    <= gc;
      rd_rel_m1  <= grant.rel_m1;
      rd_bank0   <= read_bank0;
      rd_bank1   <= read_bank1;
    end
  end

  assign rd_flags0 = flags_rdata[rd_bank0];
  assign rd_flags1 = flags_rdata[rd_bank1];
  assign rd_data0  = ram_rdata[rd_bank0];
  assign rd_data1  = ram_rdata[rd_bank1];
  assign rd_hdr0   = '{
          len_m1: rd_flags0.full ? '1 : rd_data0[LenByteLo+:CellLenW],
          cls: rd_flags0.cls,
          eop: rd_flags0.eop,
          sop: rd_flags0.sop
      };
  assign rd_hdr1   = '{
          len_m1: rd_flags1.full ? '1 : rd_data1[LenByteLo+:CellLenW],
          cls: rd_flags1.cls,
          eop: rd_flags1.eop,
          sop: rd_flags1.sop
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
      out_lat   <= 1'b0;
    end else if (rd_valid && !link.init) begin
      out_valid <= (rd_two && !rd_release) ? 2'b11 : 2'b01;
      out_lat   <= rd_lat;
    end else if (bypass_take) begin
      out_valid <= (cells_left == 2'd2) ? 2'b11 : 2'b01;
      out_lat   <= beat_cls;
    end else begin
      out_valid <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid && rd_release) begin
      out_rec[0].hdr  <= '{chan: rd_chan, len_m1: rd_rel_m1, cls: 1'b0, eop: 1'b0, sop: 1'b1};
      out_rec[0].data <= '0;
    end else if (rd_valid) begin
      out_rec[0].hdr <= '{
          chan: rd_chan,
          len_m1: rd_hdr0.len_m1,
          cls: rd_hdr0.cls,
          eop: rd_hdr0.eop,
          sop: rd_hdr0.sop
      };
      out_rec[0].data <= rd_data0;
      out_rec[1].hdr <= '{
          chan: rd_chan,
          len_m1: rd_hdr1.len_m1,
          cls: rd_hdr1.cls,
          eop: rd_hdr1.eop,
          sop: rd_hdr1.sop
      };
      out_rec[1].data <= rd_data1;
    end else begin
      out_rec[0].hdr <= '{
          chan: ac,
          len_m1: first_hdr.len_m1,
          cls: first_hdr.cls,
          eop: first_hdr.eop,
          sop: first_hdr.sop
      };
      out_rec[0].data <= first_data;
      out_rec[1].hdr <= '{
          chan: ac,
          len_m1: hdr_hi.len_m1,
          cls: hdr_hi.cls,
          eop: hdr_hi.eop,
          sop: hdr_hi.sop
      };
      out_rec[1].data <= in_beat.data[BeatW-1:CellW];
    end
  end

  always_comb begin
    rec_out       = '0;
    rec_out.lat   = out_lat;
    rec_out.valid = out_valid;
    rec_out.rec   = out_rec;
  end

  // ===========================================================================
  // Quota table and channel ready
  // ===========================================================================

  localparam int unsigned Held = 3;

  logic     [Held-1:0]             held_valid;
  mc_chan_t [Held-1:0]             held_chan;
  logic     [Held-1:0][CountW-1:0] held_count;
  logic     [Held-1:0][      15:0] held_quota;
  logic     [Held-1:0][       1:0] held_cells;
  logic     [   N-1:0][CountW-1:0] counts;

  assign held_valid = {accept, skid_valid, in_valid};
  assign held_chan = {s_tdest, skid_beat.chan, ac};
  assign held_count = {port_st.count, skid_st.count, in_st.count};
  assign held_quota = {port_st.quota, skid_st.quota, in_st.quota};
  assign held_cells[0] = cells_left;
  assign held_cells[1] = (skid_beat.last && skid_beat.keep[BeatBytes-1:CellBytes] == '0) ? 2'd1 : 2'd2;
  assign held_cells[2] = (s_tlast && s_tkeep[BeatBytes-1:CellBytes] == '0) ? 2'd1 : 2'd2;

  for (genvar c = 0; c < N; c++) begin : g_counts
    assign counts[c] = chan_count[c];
  end

  mc_txbuf_quota #(
      .CFG      (CFG),
      .tbl_req_t(tbl_req_t)
  ) u_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_req      (tbl_req),
      .tbl_rdata    (tbl_rdata),
      .count        (counts),
      .shared_used  (shared_used),
      .held_valid   (held_valid),
      .held_chan    (held_chan),
      .held_cells   (held_cells),
      .held_count   (held_count),
      .held_quota   (held_quota),
      .port_quota   (port_quota),
      .place_need   (cells_left),
      .place_ok     (quota_ok),
      .grant_ev     (read_go),
      .grant_chan   (gc),
      .grant_count  (g_rem),
      .append_ev    (place),
      .append_base  (a_count),
      .append_sub   (same_chan ? consume : 2'd0),
      .append_add   (append),
      .grant_hot    (grant_hot),
      .append_hot   (append_hot),
      .tx_chan_ready(tx_chan_ready)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [CountW+BankW-1:0] free_total;

  always_comb begin
    free_total = '0;
    for (int b = 0; b < Banks; b++) free_total = free_total + (CountW + BankW)'(free_count[b]);
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> grant_onehot == (N'(1) << gi));

  a_grant_or_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid && byp_gnt));

  a_no_bypass_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |=> !byp_gnt);

  a_bypass_requested :
  assert property (@(posedge clk) disable iff (!rst_n) byp_gnt |-> byp_valid);

  a_grant_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_go |-> g_count >= count_t'(consume));

  a_two_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_go && grant.two |-> read_bank0 != read_bank1);

  a_release_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && grant_release |-> grant.rel_m1 != '1);

  a_bank_port :
  assert property (@(posedge clk) disable iff (!rst_n) (read_mask & write_mask) == '0);

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_total + (CountW + BankW)'(cells_used) == (CountW + BankW)'(Cells));

  a_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> in_valid);

  a_half_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_half |-> in_valid);

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid && !s_tready |=> s_tvalid);

  a_out_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_valid && bypass_take));

endmodule
