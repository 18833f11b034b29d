// =============================================================================
// mc_sched_tree.sv : log-depth two-level priority pick
// =============================================================================

module mc_sched_tree #(
    parameter  int unsigned N    = 256,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic [   N-1:0] req,
    input  logic [   N-1:0] hi,
    input  logic [   N-1:0] data,
    output logic            any,
    output logic            any_hi,
    output logic [IdxW-1:0] idx,
    output logic            data_pick
);

  // A request with hi set wins over every request without it, and the lower
  // index wins among equals. Each node passes up its winner's index and data
  // bit, so the index needs no encoder behind the tree.

  if (N == 1) begin : g_leaf

    assign any       = req[0];
    assign any_hi    = req[0] && hi[0];
    assign idx       = '0;
    assign data_pick = data[0];

  end else begin : g_node

    localparam int unsigned LowN = 1 << (IdxW - 1);
    localparam int unsigned HighN = N - LowN;
    localparam int unsigned LowW = (LowN > 1) ? $clog2(LowN) : 1;
    localparam int unsigned HighW = (HighN > 1) ? $clog2(HighN) : 1;

    logic             low_any;
    logic             low_hi;
    // A leaf has no index bits, so a pair of leaves leaves both unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ LowW-1:0] low_idx;
    logic             low_data;
    logic             high_any;
    logic             high_hi;
    logic [HighW-1:0] high_idx;
    /* verilator lint_on UNUSEDSIGNAL */
    logic             high_data;
    logic             take_high;

    mc_sched_tree #(
        .N(LowN)
    ) u_low (
        .req      (req[LowN-1:0]),
        .hi       (hi[LowN-1:0]),
        .data     (data[LowN-1:0]),
        .any      (low_any),
        .any_hi   (low_hi),
        .idx      (low_idx),
        .data_pick(low_data)
    );

    mc_sched_tree #(
        .N(HighN)
    ) u_high (
        .req      (req[N-1:LowN]),
        .hi       (hi[N-1:LowN]),
        .data     (data[N-1:LowN]),
        .any      (high_any),
        .any_hi   (high_hi),
        .idx      (high_idx),
        .data_pick(high_data)
    );

    assign take_high = !low_hi && (high_hi || !low_any);
    assign any       = low_any || high_any;
    assign any_hi    = low_hi || high_hi;
    assign data_pick = take_high ? high_data : low_data;

    if (IdxW == 1) begin : g_pair
      assign idx = take_high;
    end else begin : g_wide
      assign idx = {take_high, take_high ? LowW'(high_idx) : low_idx};
    end

  end

endmodule
