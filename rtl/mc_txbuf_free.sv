// =============================================================================
// mc_txbuf_free.sv : free cell set of one staging bank
// =============================================================================

// The free cells of the bank are kept as one bit per cell. The cell handed
// out next is the free cell of lowest index, found by a tree of DEPTH - 1
// two-way picks of depth log2(DEPTH). A cell freed in a cycle can be handed
// out from the next cycle on: the bank read that frees it has then captured
// its data, header and links.

module mc_txbuf_free #(
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned IndexW = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              push,
    input  logic [IndexW-1:0] push_index,
    input  logic              pop,
    output logic [IndexW-1:0] head_index,
    output logic [CountW-1:0] count,
    output logic              nonempty
);

  logic [DEPTH-1:0] free_q;

  // ===========================================================================
  // Lowest free cell
  // ===========================================================================

  // Level l holds DEPTH >> l nodes, each with a valid bit and the index of
  // the lowest free cell below it.
  logic              node_any[IndexW+1][DEPTH];
  logic [IndexW-1:0] node_idx[IndexW+1][DEPTH];

  always_comb begin
    for (int l = 0; l <= IndexW; l++) begin
      for (int i = 0; i < DEPTH; i++) begin
        node_any[l][i] = 1'b0;
        node_idx[l][i] = '0;
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      node_any[0][i] = free_q[i];
      node_idx[0][i] = IndexW'(i);
    end
    for (int l = 1; l <= IndexW; l++) begin
      for (int i = 0; i < (DEPTH >> l); i++) begin
        node_any[l][i] = node_any[l-1][2*i] || node_any[l-1][2*i+1];
        node_idx[l][i] = node_any[l-1][2*i] ? node_idx[l-1][2*i] : node_idx[l-1][2*i+1];
      end
    end
  end

  assign head_index = node_idx[IndexW][0];

  // ===========================================================================
  // Free bits and count
  // ===========================================================================

  // One-hot cell decode, from two predecoded halves of the index
  localparam int unsigned LoW = IndexW / 2;
  localparam int unsigned HiW = IndexW - LoW;

  function automatic logic [DEPTH-1:0] cell_hot(logic [IndexW-1:0] idx, logic en);
    logic [(1 << LoW)-1:0] lo;
    logic [(1 << HiW)-1:0] hi;
    logic [     DEPTH-1:0] hot;
    for (int j = 0; j < (1 << LoW); j++) lo[j] = en && idx[LoW-1:0] == LoW'(j);
    for (int j = 0; j < (1 << HiW); j++) hi[j] = idx[IndexW-1:LoW] == HiW'(j);
    for (int i = 0; i < DEPTH; i++) hot[i] = lo[i%(1<<LoW)] && hi[i>>LoW];
    return hot;
  endfunction

  logic [DEPTH-1:0] take_bit;
  logic [DEPTH-1:0] give_bit;

  assign take_bit = cell_hot(head_index, pop);
  assign give_bit = cell_hot(push_index, push);

  // The set starts full with every cell of the bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q   <= '1;
      count    <= CountW'(DEPTH);
      nonempty <= 1'b1;
    end else begin
      free_q <= (free_q & ~take_bit) | give_bit;
      if (push && !pop) begin
        count    <= count + 1'b1;
        nonempty <= 1'b1;
      end else if (pop && !push) begin
        count    <= count - 1'b1;
        nonempty <= count != CountW'(1);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_depth_pow2 :
  assert property (@(posedge clk) (DEPTH & (DEPTH - 1)) == 0);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> nonempty);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count < CountW'(DEPTH));

  a_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) nonempty == (count != '0));

  a_head_free :
  assert property (@(posedge clk) disable iff (!rst_n) nonempty |-> free_q[head_index]);

  a_push_used :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !free_q[push_index]);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == CountW'($countones(free_q)));

endmodule
