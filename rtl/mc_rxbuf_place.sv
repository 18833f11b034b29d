// =============================================================================
// mc_rxbuf_place.sv : receive cell placement and free bitmaps
// =============================================================================

module mc_rxbuf_place
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned Banks = CFG.rx_banks,
    localparam int unsigned PtrW = $clog2(CFG.rx_cells),
    localparam int unsigned BeatDescW = 2 * PtrW + 10,
    localparam int unsigned Srcs = 4,
    localparam int unsigned SrcW = $clog2(Srcs),
    localparam int unsigned Plans = 4,
    localparam int unsigned BeatSrcW = $clog2(Srcs + 1)
) (
    input  logic                                             clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mc_rec_hdr_t [ Srcs-1:0]                          src_hdr,
    input  logic        [Plans-1:0][          1:0]           plan_valid,
    input  logic        [Plans-1:0][          1:0][SrcW-1:0] plan_src,
    input  logic        [Plans-1:0]                          plan_sel,
    output logic        [      1:0][     SrcW-1:0]           cand_src,
    input  logic                                             sweep_now,
    input  mc_chan_t                                         sweep_chan,
    input  logic        [Banks-1:0]                          read_banks,
    input  logic        [      1:0]                          rd_free,
    input  logic        [      1:0][     PtrW-1:0]           rd_free_ptr,
    output logic        [      1:0]                          cell_taken,
    output logic        [      1:0][     PtrW-1:0]           alloc_ptr,
    output logic        [      1:0]                          wr_data,
    output logic        [      1:0]                          beat_done,
    output logic        [      1:0][BeatDescW-1:0]           beat_new,
    output mc_chan_t    [      1:0]                          beat_chan,
    output logic        [      1:0][ BeatSrcW-1:0]           beat_src,
    output logic        [Plans-1:0][          1:0]           plan_done,
    output logic        [Plans-1:0][          1:0]           plan_take,
    output logic                                             sweep_done,
    output logic                                             sweep_empty,
    output logic                                             sweep_cls
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned Cells = CFG.rx_cells;
  localparam int unsigned BankDepth = Cells / Banks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned AddrW = PtrW - BankW;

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
    logic       marker;   // no data, a flag beat that closes an aborted packet
    logic       cls;
  } beat_t;

  // Beat closing a cell, paired with the packet's waiting half cell if any.
  // The header is passed whole and only its length, end and class are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beat_t close_beat(mc_rec_hdr_t hdr, logic half, ptr_t pend, ptr_t ptr);
    close_beat        = '0;
    close_beat.cell_a = half ? pend : ptr;
    close_beat.cell_b = ptr;
    close_beat.two    = half;
    close_beat.len_m1 = hdr.len_m1;
    close_beat.last   = hdr.eop;
    close_beat.cls    = hdr.cls;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Each helper reads one field of the pointer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankW-1:0] bank_of(ptr_t ptr);
    return ptr[PtrW-1:AddrW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bank_mask_t bank_bit(ptr_t ptr);
    bank_mask_t mask;
    mask = '0;
    mask[bank_of(ptr)] = 1'b1;
    return mask;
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

  // One-hot first and second set bits of mask in rotation order. The banks at
  // or after the start come first, so every bank has one place in the order.
  function automatic logic [1:0][Banks-1:0] first_two(bank_mask_t mask, bank_mask_t from_start);
    logic [2*Banks-1:0] order;
    logic [2*Banks-1:0] one;
    logic [2*Banks-1:0] two;
    logic [2*Banks-1:0] first;
    logic [2*Banks-1:0] second;
    order = {mask & ~from_start, mask & from_start};

    // At least one and at least two set bits below each place
    one   = order << 1;
    two   = '0;
    for (int l = 1; l < int'(2 * Banks); l = l * 2) begin
      two = two | (two << l) | (one & (one << l));
      one = one | (one << l);
    end

    first  = order & ~one;
    second = order & one & ~two;
    return {second[2*Banks-1:Banks] | second[Banks-1:0], first[2*Banks-1:Banks] | first[Banks-1:0]};
  endfunction

  // Cell pointer of a one-hot bank at its lowest free address
  function automatic ptr_t bank_ptr(bank_mask_t bank_oh, logic [Banks-1:0][AddrW-1:0] addr);
    ptr_t ptr;
    ptr = '0;
    for (int b = 0; b < int'(Banks); b++) begin
      if (bank_oh[b]) ptr = ptr | {BankW'(b), addr[b]};
    end
    return ptr;
  endfunction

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

  logic [   N-1:0] half_q;
  ptr_t            pend_q   [N];
  logic [   N-1:0] cls_q;

  // ===========================================================================
  // Candidate lookups
  // ===========================================================================

  // Per-channel state of every record that can become a candidate, read by
  // registered channel numbers ahead of the late plan choice
  logic [Srcs-1:0] src_half;
  ptr_t [Srcs-1:0] src_pend;

  always_comb begin
    for (int j = 0; j < int'(Srcs); j++) begin
      src_half[j] = half_q[src_hdr[j].chan[ChanIdxW-1:0]];
      src_pend[j] = pend_q[src_hdr[j].chan[ChanIdxW-1:0]];
    end
  end

  // ===========================================================================
  // Cell placement
  // ===========================================================================

  typedef struct packed {
    logic [1:0]  alloc;
    ptr_t [1:0]  alloc_ptr;
    logic [1:0]  set_half;
    logic [1:0]  clr_half;
    logic [1:0]  beat_done;
    beat_t [1:0] beat;
  } plan_t;

  plan_t       [Plans-1:0] plan;
  plan_t                   chosen;
  mc_rec_hdr_t [      1:0] cand_hdr;
  logic        [      1:0] alloc;
  logic        [      1:0] set_half;
  logic        [      1:0] clr_half;
  beat_t       [      1:0] beat;

  // Bank choices of every source, and of a second cell that continues the
  // first slot's packet (index Srcs). Each holds the first and the second
  // allowed bank in rotation order, so the second slot only has to step past
  // the first slot's bank instead of searching again behind it.
  localparam int unsigned Choices = Srcs + 1;

  bank_mask_t               open_banks;
  bank_mask_t               from_rot;
  logic       [Choices-1:0] choice_any;
  logic       [Choices-1:0] choice_two;
  bank_mask_t [Choices-1:0] first_oh;
  ptr_t       [Choices-1:0] choice_first;
  ptr_t       [Choices-1:0] choice_second;

  // Banks at or after the rotation start
  always_comb begin
    for (int b = 0; b < int'(Banks); b++) from_rot[b] = BankW'(b) >= rot_q;
  end

  always_comb begin
    open_banks = bank_free & ~read_banks;
    for (int j = 0; j < int'(Choices); j++) begin
      bank_mask_t avoid;
      bank_mask_t allowed;
      bank_mask_t second_oh;
      avoid = '0;

      // Share the first cell's bank only when no other bank has a free cell
      if (j < int'(Srcs) && src_half[j]) begin
        avoid = bank_bit(src_pend[j]);
        if ((bank_free & ~avoid) == '0) avoid = '0;
      end

      allowed                  = open_banks & ~avoid;
      {second_oh, first_oh[j]} = first_two(allowed, from_rot);
      choice_any[j]            = allowed != '0;
      choice_two[j]            = second_oh != '0;
      choice_first[j]          = bank_ptr(first_oh[j], free_addr);
      choice_second[j]         = bank_ptr(second_oh, free_addr);
    end
  end

  // Each plan places its two candidates as if the check kept exactly the
  // records it assumes
  always_comb begin
    for (int p = 0; p < int'(Plans); p++) begin
      logic [SrcW-1:0] from0;
      logic [SrcW-1:0] from1;
      logic            half0;
      logic            closes0;
      logic            chained;
      logic            half1;
      ptr_t            pend1;
      logic            closes1;
      logic [  SrcW:0] choice;
      logic            fits1;
      ptr_t            ptr1;

      plan[p] = '0;
      from0   = plan_src[p][0];
      from1   = plan_src[p][1];

      // First slot
      half0   = src_half[from0];
      closes0 = half0 || src_hdr[from0].eop;
      if (plan_valid[p][0] && choice_any[{1'b0, from0}]) begin
        plan[p].alloc[0]     = 1'b1;
        plan[p].alloc_ptr[0] = choice_first[{1'b0, from0}];
        plan[p].set_half[0]  = !closes0;
        plan[p].clr_half[0]  = half0;
        if (closes0) begin
          plan[p].beat_done[0] = 1'b1;
          plan[p].beat[0] =
              close_beat(src_hdr[from0], half0, src_pend[from0], choice_first[{1'b0, from0}]);
        end
      end

      // Second slot, behind the first cell of its own packet when chained
      chained = plan[p].alloc[0] && (src_hdr[from0].chan == src_hdr[from1].chan);
      half1   = chained ? !closes0 : src_half[from1];
      pend1   = chained ? choice_first[{1'b0, from0}] : src_pend[from1];
      closes1 = half1 || src_hdr[from1].eop;
      choice  = chained ? (SrcW + 1)'(Srcs) : (SrcW + 1)'(from1);
      if (plan[p].alloc[0] && (first_oh[choice] & first_oh[{1'b0, from0}]) != '0) begin
        fits1 = choice_two[choice];
        ptr1  = choice_second[choice];
      end else begin
        fits1 = choice_any[choice];
        ptr1  = choice_first[choice];
      end

      if (plan[p].alloc[0] && plan_valid[p][1] && fits1) begin
        plan[p].alloc[1]     = 1'b1;
        plan[p].alloc_ptr[1] = ptr1;
        plan[p].set_half[1]  = !closes1;
        plan[p].clr_half[1]  = half1;
        if (closes1) begin
          plan[p].beat_done[1] = 1'b1;
          plan[p].beat[1]      = close_beat(src_hdr[from1], half1, pend1, ptr1);
        end
      end
    end
  end

  // Records each plan takes, none in a close cycle
  always_comb begin
    for (int p = 0; p < int'(Plans); p++) plan_take[p] = sweep_now ? 2'b00 : plan[p].alloc;
  end

  always_comb begin
    for (int p = 0; p < int'(Plans); p++) plan_done[p] = plan[p].beat_done;
  end

  // The check outcome picks one plan
  always_comb begin
    chosen   = '0;
    cand_src = '0;
    for (int p = 0; p < int'(Plans); p++) begin
      if (plan_sel[p]) begin
        chosen   = chosen | plan[p];
        cand_src = cand_src | plan_src[p];
      end
    end
    for (int s = 0; s < 2; s++) cand_hdr[s] = src_hdr[cand_src[s]];
  end

  // Close one aborted packet per cycle. A waiting first cell becomes an
  // aborted one-cell beat. Without one the close takes no cell and goes to
  // mc_rxbuf_abort. No record is placed in that cycle.
  assign sweep_cls = cls_q[sweep_chan[ChanIdxW-1:0]];

  always_comb begin
    alloc       = '0;
    alloc_ptr   = '0;
    wr_data     = '0;
    set_half    = '0;
    clr_half    = '0;
    beat_done   = '0;
    beat        = '0;
    beat_chan   = '0;
    beat_src    = '0;
    sweep_done  = 1'b0;
    sweep_empty = 1'b0;

    if (sweep_now) begin
      beat_chan[0]    = sweep_chan;
      beat_src[0]     = BeatSrcW'(Srcs);
      beat[0].last    = 1'b1;
      beat[0].aborted = 1'b1;
      beat[0].cls     = sweep_cls;
      sweep_done      = 1'b1;
      if (half_q[sweep_chan[ChanIdxW-1:0]]) begin
        beat[0].cell_a = pend_q[sweep_chan[ChanIdxW-1:0]];
        beat[0].len_m1 = 5'(CellBytes - 1);
        beat_done[0]   = 1'b1;
        clr_half[0]    = 1'b1;
      end else begin
        sweep_empty = 1'b1;
      end
    end else begin
      alloc     = chosen.alloc;
      alloc_ptr = chosen.alloc_ptr;
      wr_data   = chosen.alloc;
      set_half  = chosen.set_half;
      clr_half  = chosen.clr_half;
      beat_done = chosen.beat_done;
      beat      = chosen.beat;
      for (int s = 0; s < 2; s++) begin
        beat_src[s]  = BeatSrcW'(cand_src[s]);
        beat_chan[s] = cand_hdr[s].chan;
      end
    end
  end

  assign beat_new   = beat;
  assign cell_taken = alloc;

  // ===========================================================================
  // Index decoders
  // ===========================================================================

  // Channel sources, the first slot ahead of the second
  localparam int unsigned ChanClr0 = 0;
  localparam int unsigned ChanSet0 = 1;
  localparam int unsigned ChanClr1 = 2;
  localparam int unsigned ChanSet1 = 3;
  localparam int unsigned ChanSrcs = 4;

  // Cell sources
  localparam int unsigned CellAlloc0 = 0;
  localparam int unsigned CellAlloc1 = 1;
  localparam int unsigned CellFree0 = 2;
  localparam int unsigned CellFree1 = 3;
  localparam int unsigned CellSrcs = 4;

  logic     [ChanSrcs-1:0]            chan_valid;
  mc_chan_t [ChanSrcs-1:0]            chan_index;
  logic     [ChanSrcs-1:0][    N-1:0] chan_hit;
  logic     [CellSrcs-1:0]            cell_valid;
  ptr_t     [CellSrcs-1:0]            cell_index;
  logic     [CellSrcs-1:0][Cells-1:0] cell_hit;

  always_comb begin
    chan_valid = {set_half[1], clr_half[1], set_half[0], clr_half[0]};
    chan_index = {
      cand_hdr[1].chan,
      cand_hdr[1].chan,
      cand_hdr[0].chan,
      sweep_now ? sweep_chan : cand_hdr[0].chan
    };
    cell_valid = {rd_free[1], rd_free[0], alloc[1], alloc[0]};
    cell_index = {rd_free_ptr[1], rd_free_ptr[0], alloc_ptr[1], alloc_ptr[0]};
  end

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(ChanSrcs)
  ) u_chan_dec (
      .valid(chan_valid),
      .index(chan_index),
      .hit  (chan_hit)
  );

  mc_onehot #(
      .W      (PtrW),
      .Outputs(Cells),
      .Sources(CellSrcs)
  ) u_cell_dec (
      .valid(cell_valid),
      .index(cell_index),
      .hit  (cell_hit)
  );

  // ===========================================================================
  // State updates
  // ===========================================================================

  // The second slot is applied after the first
  logic [    N-1:0] half_next;
  logic [Cells-1:0] cells_taken;
  logic [Cells-1:0] cells_freed;

  for (genvar c = 0; c < int'(N); c++) begin : g_chan_next
    assign half_next[c] = chan_hit[ChanSet1][c] || (!chan_hit[ChanClr1][c] &&
                          (chan_hit[ChanSet0][c] || (!chan_hit[ChanClr0][c] && half_q[c])));
  end

  assign cells_taken = cell_hit[CellAlloc0] | cell_hit[CellAlloc1];
  assign cells_freed = cell_hit[CellFree0] | cell_hit[CellFree1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= '0;
      free_q <= '1;
      rot_q  <= '0;
    end else begin
      rot_q  <= rot_q + 1'b1;
      half_q <= half_next;
      free_q <= (free_q & ~cells_taken) | cells_freed;
    end
  end

  // Waiting first cells, one decoded enable per channel and slot
  logic [1:0][N-1:0] pend_en;

  assign pend_en = {chan_hit[ChanSet1], chan_hit[ChanSet0]};

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(N); c++) begin
      for (int s = 0; s < 2; s++) begin
        if (pend_en[s][c]) begin
          pend_q[c] <= alloc_ptr[s];
          cls_q[c]  <= cand_hdr[s].cls;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc[0] |-> free_q[alloc_ptr[0]]);

  a_alloc_free_1 :
  assert property (@(posedge clk) disable iff (!rst_n) alloc[1] |-> free_q[alloc_ptr[1]]);

  a_read_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) rd_free[0] |-> !free_q[rd_free_ptr[0]]);

  a_read_in_use_1 :
  assert property (@(posedge clk) disable iff (!rst_n) rd_free[1] |-> !free_q[rd_free_ptr[1]]);

  a_one_plan :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(plan_sel));

endmodule
