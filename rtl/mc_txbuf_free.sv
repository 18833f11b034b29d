// =============================================================================
// mc_txbuf_free.sv : free cell list of one staging bank
// =============================================================================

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

  logic [IndexW-1:0] entry  [DEPTH];
  logic [IndexW-1:0] rd_ptr;
  logic [IndexW-1:0] wr_ptr;

  assign head_index = entry[rd_ptr];

  // ===========================================================================
  // Pointers and count
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr   <= '0;
      wr_ptr   <= '0;
      count    <= CountW'(DEPTH);
      nonempty <= 1'b1;
    end else begin
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      if (push) wr_ptr <= wr_ptr + 1'b1;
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
  // Entries
  // ===========================================================================

  // The list starts full with every index of the bank, so the entries are
  // reset like control state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DEPTH; i++) entry[i] <= IndexW'(i);
    end else if (push) begin
      entry[wr_ptr] <= push_index;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> nonempty);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count < CountW'(DEPTH));

  a_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) nonempty == (count != '0));

endmodule
