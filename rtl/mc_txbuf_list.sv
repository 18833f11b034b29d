// =============================================================================
// mc_txbuf_list.sv : per-channel cell lists of the staging buffer
// =============================================================================

module mc_txbuf_list
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type grant_t = mc_grant_t,
    parameter type held_t = logic,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned Banks = CFG.tx_banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned IndexW = $clog2(CFG.tx_cells / Banks),
    localparam int unsigned AddrW = BankW + IndexW,
    localparam int unsigned CountW = $clog2(CFG.tx_cells + 1),
    localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic                    clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Grant from sched
    input  logic                    grant_valid,
    // Only the channel, burst and release fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  grant_t                  grant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [       N-1:0] grant_onehot,
    output logic                    read_go,
    output logic     [         1:0] consume,
    output logic     [   AddrW-1:0] g_head,
    output logic     [   AddrW-1:0] g_head2,
    output logic     [   BankW-1:0] read_bank0,
    output logic     [   BankW-1:0] read_bank1,
    output logic     [   Banks-1:0] read_mask,
    output logic     [  CountW-1:0] g_rem,
    output logic     [       N-1:0] grant_hot,
    // Links of the last grant's head2, one cycle after the read
    input  logic     [   AddrW-1:0] link_next1,
    input  logic                    link_next1_cls,
    input  logic     [   AddrW-1:0] link_next2,
    input  logic                    link_self_cls,
    // Append of the beat in the input register
    input  mc_chan_t                ac,
    // Only the list fields of the carried state are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  held_t                   in_st,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    first_cls,
    input  logic                    place,
    input  logic     [         1:0] append,
    input  logic     [   AddrW-1:0] new0,
    input  logic     [   AddrW-1:0] new1,
    input  logic     [   Banks-1:0] new0_hot,
    // The tail and the cell before it stay listed after this cycle's grant
    output logic                    tail_kept,
    output logic                    prev_kept,
    output logic     [       N-1:0] append_hot,
    // New list state, for the carried copies of the held beats
    output logic     [  CountW-1:0] g_new_count,
    output logic     [  CountW-1:0] a_new_count,
    output logic     [  CountW-1:0] a_new_bad,
    output logic                    same_grant,
    output logic                    same_chan,
    output logic                    fill_valid,
    output logic     [ChanIdxW-1:0] fill_chan,
    output logic     [  CountW-1:0] fill_bad,
    // Tables
    output logic     [  CountW-1:0] chan_count    [N],
    output logic     [  CountW-1:0] chan_bad      [N],
    output logic     [  CountW-1:0] shared_used,
    output logic     [  CountW-1:0] cells_used,
    // Stage events and head state
    output logic                    stage_valid,
    output mc_chan_t                stage_chan,
    output logic                    stage_two,
    output logic     [       N-1:0] head_lat,
    output logic     [       N-1:0] head_two_ok
);

  localparam int unsigned Resv = CFG.tx_resv_cells;
  localparam int unsigned WideW = CountW + 2;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [WideW-1:0] wide_t;

  // Link read of a grant, applied to the list in the next cycle
  typedef struct packed {
    logic       head_next1;  // head becomes next1 of the old head2
    logic [1:0] head2_sel;   // head2 becomes next1 (1) or next2 (2) of the old head2
    logic       bad_check;   // old head2 and its next1 leave: a same-bank pair less
    logic       lat;         // head_lat follows the new head
    logic       lat_next1;   // new head is next1 of the old head2, else the old head2
  } fill_t;

  // The bank field of a cell address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(addr_t addr);
    return addr[AddrW-1:IndexW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Channel bits above ChanIdxW are zero below full size
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ChanIdxW-1:0] chan_idx(mc_chan_t chan);
    return chan[ChanIdxW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Shared cells charged to a channel holding the given count
  function automatic wide_t over_resv(wide_t cells);
    return (cells > WideW'(Resv)) ? cells - WideW'(Resv) : '0;
  endfunction

  // Positions of a list left to the link read of a grant
  function automatic fill_t grant_fill(count_t count, logic [1:0] take);
    fill_t  fill;
    count_t rem;
    rem             = count - count_t'(take);
    fill.head_next1 = take == 2'd2 && rem >= count_t'(1);
    fill.head2_sel  = (rem >= count_t'(2)) ? take : 2'd0;
    fill.bad_check  = take == 2'd2 && count >= count_t'(3);
    fill.lat        = take != 2'd0 && rem >= count_t'(1);
    fill.lat_next1  = take == 2'd2;
    return fill;
  endfunction

  // ===========================================================================
  // Link read of the previous grant
  // ===========================================================================

  // A grant reads the links of its channel's head2 in the cycle it arrives,
  // and keeps its channel's new head fields (head, head2 and same-bank pair
  // count) in the fill register instead of the list. The register files
  // return the links in the next cycle, where they complete those fields:
  // the filled fields stand in for the stored ones for every event of that
  // cycle, and are written back unless an append writes them itself.

  addr_t  chan_head   [N];
  addr_t  chan_head2  [N];
  fill_t  fill_q;
  bank_t  fill_bank;
  addr_t  fill_head_q;
  addr_t  fill_head2_q;
  count_t fill_bad_q;
  addr_t  fill_head;
  addr_t  fill_head2;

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

  logic   [ChanIdxW-1:0] gi;
  logic                  g_fwd;
  count_t                g_bad;
  addr_t                 list_head;
  addr_t                 list_head2;
  count_t                list_bad;
  fill_t                 grant_fill_now;
  count_t                g_count;

  assign gi             = chan_idx(grant.chan);
  assign g_fwd          = fill_valid && fill_chan == gi;
  assign read_go        = grant_valid && !grant.rel;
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
  // List updates
  // ===========================================================================

  // Each event's update is computed once for the channel it names. The grant
  // writes its channel's count at once, including the append to the same
  // channel, and its head fields through the fill register in the next
  // cycle. The append writes the count and head fields of any other
  // channel, and mc_txbuf_ingress keeps its tail fields. The fill writes the
  // head fields the append leaves.

  logic   [ChanIdxW-1:0] ai;
  logic                  a_fwd;
  count_t                a_count;
  addr_t                 a_tail;
  count_t                a_bad;
  count_t                a_rem;
  logic                  link_inc;
  addr_t                 g_new_head;
  addr_t                 g_new_head2;
  count_t                g_new_bad;
  logic                  a_head_we;
  logic                  a_head2_we;
  logic   [       N-1:0] fill_hot;
  logic                  lat_direct;
  logic                  lat_fill;
  logic   [       N-1:0] lat_fill_hot;
  logic   [       N-1:0] lat_direct_hot;

  assign ai         = chan_idx(ac);
  assign a_fwd      = fill_valid && fill_chan == ai;
  assign a_count    = in_st.count;
  assign a_tail     = in_st.tail;
  assign a_bad      = a_fwd ? fill_bad : in_st.bad;

  // The grant's share of an append to its own channel. Every use of a_rem
  // is gated by the append, so the compare is made without the placement.
  assign same_grant = read_go && gi == ai;
  assign same_chan  = same_grant && place;
  assign a_rem      = a_count - (same_grant ? count_t'(consume) : '0);
  assign tail_kept  = a_rem >= count_t'(1);
  assign prev_kept  = a_rem >= count_t'(2);

  // A cell appended behind a cell of its own bank adds a same-bank pair
  assign link_inc   = tail_kept && (new0_hot & (Banks'(1) << bank_of(a_tail))) != '0;

  // The append and link_inc settle late, after the allocator. Every count
  // they change is formed for each of their values from the reads, and they
  // only pick the result.
  count_t g_count_by_add[3];
  count_t a_count_by_add[3];
  logic   g_pair_left;
  count_t g_bad_less;
  count_t g_bad_more;
  count_t a_bad_more;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      g_count_by_add[k] = g_rem + count_t'(k);
      a_count_by_add[k] = a_count + count_t'(k);
    end
    g_pair_left = g_count >= count_t'(2) && bank_of(g_head) == bank_of(g_head2);
    g_bad_less  = g_bad - 1'b1;
    g_bad_more  = g_bad + 1'b1;
    a_bad_more  = a_bad + 1'b1;
  end

  // Grant, with the append of its own channel. A head position that comes
  // from the links keeps its old value here and is filled in the next cycle.
  always_comb begin
    g_new_count = same_chan ? g_count_by_add[append] : g_rem;
    if (g_rem == '0) g_new_head = new0;
    else if (consume == 2'd1) g_new_head = g_head2;
    else g_new_head = g_head;
    if (g_rem == '0) g_new_head2 = new1;
    else if (g_rem == count_t'(1)) g_new_head2 = new0;
    else g_new_head2 = g_head2;
    g_new_bad = g_bad;
    if (g_pair_left && !(same_chan && link_inc)) g_new_bad = g_bad_less;
    if (!g_pair_left && same_chan && link_inc) g_new_bad = g_bad_more;
  end

  // The grant's head fields wait in the fill register for the link read
  always_ff @(posedge clk) begin
    fill_head_q  <= g_new_head;
    fill_head2_q <= g_new_head2;
    fill_bad_q   <= g_new_bad;
  end

  // Append to a channel not granted in this cycle
  assign a_new_count = a_count_by_add[append];
  assign a_new_bad   = link_inc ? a_bad_more : a_bad;
  assign a_head_we   = a_count == '0;
  assign a_head2_we  = a_count <= count_t'(1);

  assign grant_hot   = grant_onehot & {N{read_go}};

  // The fill channel is decoded on its own. head_two_ok reads its hits, and
  // sched answers the bypass from head_two_ok, so sharing one hit vector with
  // the placement decodes would make a false combinational loop.
  mc_onehot #(
      .W      (ChanIdxW),
      .Outputs(N)
  ) u_fill_hot (
      .valid(fill_valid),
      .index(fill_chan),
      .hit  (fill_hot)
  );

  mc_onehot #(
      .W      (ChanIdxW),
      .Outputs(N),
      .Sources(3)
  ) u_event_hot (
      .valid({lat_fill, lat_direct, place}),
      .index({fill_chan, ai, ai}),
      .hit  ({lat_fill_hot, lat_direct_hot, append_hot})
  );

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

  // ===========================================================================
  // Shared use and cell count
  // ===========================================================================

  // The sum is formed for each append size and picked by the append, which
  // settles late in the cycle.
  wide_t shared_sum;
  wide_t shared_by_add[3];

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      shared_by_add[k] = WideW'(shared_used);
      if (read_go) begin
        shared_by_add[k] = shared_by_add[k] - over_resv(WideW'(g_count)) +
            over_resv(WideW'(g_rem) + (same_grant ? WideW'(k) : '0));
      end
      if (k != 0 && !same_grant) begin
        shared_by_add[k] = shared_by_add[k] - over_resv(WideW'(a_count)) +
            over_resv(WideW'(a_count) + WideW'(k));
      end
    end
    shared_sum = shared_by_add[append];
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

  // ===========================================================================
  // Stage events and head state
  // ===========================================================================

  logic lat_fill_cls;

  // A cell appended to an empty list sets its class at once. The class of a
  // head reached through a grant comes with the link read in the next cycle.
  assign lat_direct = place && a_rem == '0;
  assign lat_fill = fill_valid && fill_q.lat && !(lat_direct && chan_idx(ac) == fill_chan);
  assign lat_fill_cls = fill_q.lat_next1 ? link_next1_cls : link_self_cls;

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
        if (lat_direct_hot[c]) head_lat[c] <= first_cls;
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
  // Assertions
  // ===========================================================================

  a_grant_staged :
  assert property (@(posedge clk) disable iff (!rst_n) read_go |-> g_count >= count_t'(consume));

  a_two_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_go && grant.two |-> read_bank0 != read_bank1);

  a_release_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && grant.rel |-> grant.rel_m1 != '1);

  a_shared_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    shared_sum == WideW'(shared_used) + (read_go ? over_resv(
      WideW'(g_new_count)
  ) - over_resv(
      WideW'(g_count)
  ) : '0) + ((place && !same_chan) ? over_resv(
      WideW'(a_new_count)
  ) - over_resv(
      WideW'(a_count)
  ) : '0));

endmodule
