// =============================================================================
// mc_rxbuf_arb_chan.sv : beat counts of one output arbiter channel
// =============================================================================

module mc_rxbuf_arb_chan #(
    parameter int unsigned CntW = 12,
    parameter int unsigned NearW = 2,
    parameter int unsigned Slots = 3
) (
    input  logic                        clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [Slots-1:0]            sel,
    input  logic [Slots-1:0][NearW-1:0] new_near,
    input  logic [Slots-1:0][ CntW-1:0] new_count,
    input  logic [      1:0]            inc,
    input  logic                        pick,
    output logic [NearW-1:0]            near_q,
    output logic [ CntW-1:0]            count_q
);

  localparam int unsigned NearMax = (1 << NearW) - 1;

  // ===========================================================================
  // Near count update
  // ===========================================================================

  // New beats of this cycle count at once, so a beat written into an idle
  // channel is eligible in the next cycle
  logic [NearW-1:0] base;
  logic [  NearW:0] sum;
  logic [NearW-1:0] sum_clip;

  always_comb begin
    base = near_q;
    for (int s = 0; s < int'(Slots); s++) if (sel[s]) base = new_near[s];
    sum      = (NearW + 1)'(base) + (NearW + 1)'(inc[0]) + (NearW + 1)'(inc[1]);
    sum_clip = (sum > (NearW + 1)'(NearMax)) ? NearW'(NearMax) : NearW'(sum);
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_q  <= '0;
      count_q <= '0;
    end else begin
      near_q <= sum_clip - NearW'(pick);
      for (int s = 0; s < int'(Slots); s++) if (sel[s]) count_q <= new_count[s];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_one_update :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sel));

endmodule
