// =============================================================================
// mc_sync_reset.sv : reset synchronizer, asynchronous assert
// =============================================================================

module mc_sync_reset #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  // The last stage drives asynchronous resets downstream by design
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] chain;
  logic              held_n;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) chain <= '0;
    else chain <= {chain[STAGES-2:0], 1'b1};
  end

  // Simulation starts the chain at random, and an input that is low from time
  // zero gives no falling edge to clear it. The output is gated with the input
  // there, as the level-sensitive clear of the real flop would hold it low.
  // Synthesis keeps the plain last stage, which is equal in every reachable
  // state.
`ifdef SYNTHESIS
  assign held_n = chain[STAGES-1];
`else
  assign held_n = chain[STAGES-1] && rst_in_n;
`endif

  assign rst_out_n = held_n;

endmodule
