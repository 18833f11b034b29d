// =============================================================================
// mc_sched_rr.sv : round-robin pick over one or two request pools
// =============================================================================

module mc_sched_rr #(
    parameter  int unsigned N         = 256,
    parameter  bit          KEEP_LAST = 1'b1,
    parameter  bit          TWO_POOLS = 1'b1,
    localparam int unsigned IdxW      = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            clear,
    input  logic [   N-1:0] req_first,
    input  logic [   N-1:0] req_second,
    input  logic [   N-1:0] data,
    input  logic            advance,
    output logic            any_first,
    output logic            any,
    output logic [IdxW-1:0] idx,
    output logic            data_pick
);

  // ===========================================================================
  // Pointer
  // ===========================================================================

  // Channels at or above the pointer come first. The mask is kept decoded so
  // that the trees start from flops. The next mask compares every channel
  // with the granted index through two half-width thermometers instead of one
  // comparator per channel.
  localparam int unsigned LowW = IdxW / 2;
  localparam int unsigned HighW = IdxW - LowW;
  localparam int unsigned LowSpan = 1 << LowW;
  localparam int unsigned HighSpan = 1 << HighW;

  logic [       N-1:0] mask_q;
  logic [       N-1:0] mask_next;
  logic [   HighW-1:0] idx_high;
  logic [    LowW-1:0] idx_low;
  logic [HighSpan-1:0] high_above;
  logic [HighSpan-1:0] high_equal;
  logic [ LowSpan-1:0] low_from;

  assign idx_high = idx[IdxW-1:LowW];
  assign idx_low  = idx[LowW-1:0];

  always_comb begin
    for (int h = 0; h < HighSpan; h++) begin
      high_above[h] = HighW'(h) > idx_high;
      high_equal[h] = HighW'(h) == idx_high;
    end
    for (int l = 0; l < LowSpan; l++) begin
      low_from[l] = KEEP_LAST ? (LowW'(l) >= idx_low) : (LowW'(l) > idx_low);
    end
    for (int c = 0; c < N; c++) begin
      mask_next[c] = high_above[c/LowSpan] || (high_equal[c/LowSpan] && low_from[c%LowSpan]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_q <= '1;
    else if (clear) mask_q <= '1;
    else if (advance && any) mask_q <= mask_next;
  end

  // ===========================================================================
  // Trees
  // ===========================================================================

  logic [IdxW-1:0] first_idx;
  logic            first_data;
  logic            first_hi;

  mc_sched_tree #(
      .N(N)
  ) u_first (
      .req      (req_first),
      .hi       (req_first & mask_q),
      .data     (data),
      .any      (any_first),
      .any_hi   (first_hi),
      .idx      (first_idx),
      .data_pick(first_data)
  );

  if (TWO_POOLS) begin : g_two

    // The second pool is served only when the first one is empty
    logic [IdxW-1:0] second_idx;
    logic            second_data;
    logic            second_any;
    logic            second_hi;

    mc_sched_tree #(
        .N(N)
    ) u_second (
        .req      (req_second),
        .hi       (req_second & mask_q),
        .data     (data),
        .any      (second_any),
        .any_hi   (second_hi),
        .idx      (second_idx),
        .data_pick(second_data)
    );

    assign any = any_first || second_any;

    assert property (@(posedge clk) disable iff (!rst_n)
        second_hi == ((req_second & mask_q) != '0));
    assign idx       = any_first ? first_idx : second_idx;
    assign data_pick = any_first ? first_data : second_data;

  end else begin : g_one

    assign any       = any_first;
    assign idx       = first_idx;
    assign data_pick = first_data;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [N-1:0] pool;

  assign pool = any_first ? req_first : req_second;

  assert property (@(posedge clk) disable iff (!rst_n) any |-> pool[idx]);

  assert property (@(posedge clk) disable iff (!rst_n)
      any && ((pool & mask_q) != '0) |-> mask_q[idx]);

  assert property (@(posedge clk) disable iff (!rst_n)
      any |-> ((pool & (mask_q[idx] ? mask_q : '1) & ((N'(1) << idx) - N'(1))) == '0));

  assert property (@(posedge clk) disable iff (!rst_n) any_first == (req_first != '0));

  assert property (@(posedge clk) disable iff (!rst_n) first_hi == ((req_first & mask_q) != '0));

endmodule
