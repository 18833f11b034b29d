// =============================================================================
// mc_txbuf_alloc.sv : bank and cell choice for staging writes
// =============================================================================

module mc_txbuf_alloc
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type held_t = logic,
    localparam int unsigned Banks = CFG.tx_banks,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned IndexW = $clog2(CFG.tx_cells / Banks),
    localparam int unsigned AddrW = BankW + IndexW,
    localparam int unsigned CountW = $clog2(CFG.tx_cells + 1)
) (
    input  logic                      clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the initialization pulse is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mc_link_ctl_t              link,
    /* verilator lint_on UNUSEDSIGNAL */
    // Beat in the input register
    input  logic                      in_valid,
    input  logic         [       1:0] cells_left,
    input  logic                      beat_cls,
    // Only the count, tail and prev fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  held_t                     in_st,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      quota_ok,
    // Banks
    input  logic         [ Banks-1:0] nonempty,
    input  logic         [IndexW-1:0] free_head  [Banks],
    input  logic         [ Banks-1:0] read_mask,
    // Bypass and grant of this cycle
    output logic                      byp_valid,
    input  logic                      byp_gnt,
    input  logic                      grant_valid,
    // Placement
    output logic                      place,
    output logic         [       1:0] append,
    output logic                      in_split,
    output logic                      in_take,
    output logic                      bypass_take,
    output logic         [ Banks-1:0] pick0_hot,
    output logic         [ Banks-1:0] new0_hot,
    output logic         [ Banks-1:0] new1_hot,
    output logic         [ Banks-1:0] write_mask,
    output logic         [ AddrW-1:0] new0,
    output logic         [ AddrW-1:0] new1
);

  localparam logic [1:0] BypWaitMax = 2'd2;
  localparam int unsigned Cand = 3;  // reads block at most two banks

  typedef logic [BankW-1:0] bank_t;
  typedef logic [Banks-1:0] mask_t;

  // The bank field of a cell address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(logic [AddrW-1:0] addr);
    return addr[AddrW-1:IndexW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic mask_t rotl(mask_t value, bank_t amount);
    return mask_t'({value, value} >> (Banks - int'(amount)));
  endfunction

  function automatic mask_t rotr(mask_t value, bank_t amount);
    return mask_t'({value, value} >> amount);
  endfunction

  // The first Cand set bits of the mask at or after start, wrapping, as
  // one-hot vectors (zero where the mask has fewer)
  function automatic mask_t [Cand-1:0] first_set(mask_t mask, bank_t start);
    mask_t            left;
    mask_t            low;
    mask_t [Cand-1:0] pick;
    left = rotr(mask, start);
    for (int k = 0; k < Cand; k++) begin
      low = left & (~left + 1'b1);
      pick[k] = rotl(low, start);
      left = left & ~low;
    end
    return pick;
  endfunction

  function automatic bank_t encode(mask_t hot);
    bank_t idx;
    idx = '0;
    for (int b = 0; b < Banks; b++) if (hot[b]) idx = idx | bank_t'(b);
    return idx;
  endfunction

  // ===========================================================================
  // Candidates from the state at the start of the cycle
  // ===========================================================================

  // The first cell goes to the first free bank from the rotating pointer,
  // avoiding the bank of the channel's last cell while another bank is
  // available. The second goes to the next free bank after the first. Reads
  // of the cycle take banks out of both choices, and they settle late, so the
  // choices are prepared for every read pattern here: at most two banks are
  // read, so the first available bank is among the first three candidates,
  // and the bank of the last cell comes after all others.

  bank_t                    rotate;
  logic                     has_tail;
  mask_t                    tail_hot;
  mask_t                    prefer;
  mask_t [Cand:0]           cand;
  mask_t [Cand:0][Cand-1:0] after;
  logic                     pair_ok;

  assign has_tail = in_st.count != '0;
  assign tail_hot = has_tail ? mask_t'(1) << bank_of(in_st.tail) : '0;
  assign prefer   = nonempty & ~tail_hot;

  // Two cells are appended together only when the channel's last two cells
  // are in different banks, so that the far links of the two take one write
  // each (mc_txbuf_link). Such a pair exists only after banks ran short.
  assign pair_ok  = !(in_st.count >= CountW'(2) && bank_of(in_st.prev) == bank_of(in_st.tail));

  always_comb begin
    cand[Cand-1:0] = first_set(prefer, rotate);
    cand[Cand] = tail_hot & nonempty;
    for (int k = 0; k <= Cand; k++)
    after[k] = first_set(nonempty & ~cand[k], encode(cand[k]) + 1'b1);
  end

  // ===========================================================================
  // Choice under this cycle's reads
  // ===========================================================================

  logic  [Cand:0] cand_ok;
  logic  [Cand:0] cand_sel;
  logic  [Cand:0] second_ok;
  mask_t [Cand:0] second;
  mask_t          pick1_hot;
  logic           pick0_valid;
  logic           pick1_valid;

  always_comb begin
    for (int k = 0; k <= Cand; k++) begin
      cand_ok[k] = (cand[k] & ~read_mask) != '0;
      second[k] = '0;
      second_ok[k] = 1'b0;
      for (int j = Cand - 1; j >= 0; j--) begin
        if ((after[k][j] & ~read_mask) != '0) begin
          second[k] = after[k][j];
          second_ok[k] = 1'b1;
        end
      end
    end
    cand_sel = '0;
    for (int k = Cand; k >= 0; k--) begin
      if (cand_ok[k]) cand_sel = (Cand + 1)'(1) << k;
    end
    pick0_hot = '0;
    pick1_hot = '0;
    for (int k = 0; k <= Cand; k++) begin
      pick0_hot = pick0_hot | (cand[k] & {Banks{cand_sel[k]}});
      pick1_hot = pick1_hot | (second[k] & {Banks{cand_sel[k]}});
    end
  end

  assign pick0_valid = cand_ok != '0;
  // Taken from the candidates, not from pick1_hot, which settles later
  assign pick1_valid = (cand_sel & second_ok) != '0;

  always_comb begin
    new0 = '0;
    new1 = '0;
    for (int b = 0; b < Banks; b++) begin
      if (pick0_hot[b]) new0 = new0 | {bank_t'(b), free_head[b]};
      if (pick1_hot[b]) new1 = new1 | {bank_t'(b), free_head[b]};
    end
  end

  // ===========================================================================
  // Placement
  // ===========================================================================

  logic       byp_hold;
  logic       grant_seen_q;
  logic [1:0] byp_wait_q;
  logic       two_ok;

  assign byp_valid   = in_valid && in_st.count == '0 && !link.init;

  // The write is gated by the bypass grant, which sched returns in the same
  // cycle. A refused bypass writes at once unless it is held as below.
  assign bypass_take = byp_valid && byp_gnt;
  assign place       = in_valid && quota_ok && pick0_valid && !bypass_take && !byp_hold;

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
  assign two_ok = cells_left == 2'd2 && pick1_valid && pair_ok;
  assign append = !place ? 2'd0 : two_ok ? 2'd2 : 2'd1;
  assign in_split = place && cells_left == 2'd2 && !(pick1_valid && pair_ok);
  assign in_take = bypass_take || (place && !in_split);

  assign new0_hot = pick0_hot & {Banks{place}};
  assign new1_hot = pick1_hot & {Banks{place && two_ok}};
  assign write_mask = new0_hot | new1_hot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rotate <= '0;
    else if (append == 2'd2) rotate <= bank_of(new1) + 1'b1;
    else if (append == 2'd1) rotate <= bank_of(new0) + 1'b1;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Reference choice: first preferred bank from the rotating pointer, then
  // the next available bank after it
  function automatic logic [BankW:0] pick_bank(mask_t mask, bank_t start);
    logic  [BankW:0] pick;
    bank_t           candidate;
    pick = '0;
    for (int i = Banks - 1; i >= 0; i--) begin
      candidate = start + bank_t'(i);
      if (mask[candidate]) pick = {1'b1, candidate};
    end
    return pick;
  endfunction

  function automatic logic [2*BankW+1:0] pick_ref();
    mask_t           avail;
    mask_t           pref;
    logic  [BankW:0] first;
    logic  [BankW:0] next;
    avail = nonempty & ~read_mask;
    pref  = avail & ~tail_hot;
    if (pref == '0) pref = avail;
    first = pick_bank(pref, rotate);
    next  = pick_bank(avail & ~(mask_t'(1) << first[BankW-1:0]), first[BankW-1:0] + 1'b1);
    if (!first[BankW]) next = '0;
    return {first, next};
  endfunction

  a_pick_ref :
  assert property (@(posedge clk) disable iff (!rst_n) pick_ref() == {pick0_valid, encode(
      pick0_hot
  ), pick1_valid, encode(
      pick1_hot
  )});

  a_bank_port :
  assert property (@(posedge clk) disable iff (!rst_n) (read_mask & write_mask) == '0);

  a_write_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(new0_hot) && $onehot0(new1_hot));

endmodule
