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
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) chain <= '0;
    else chain <= {chain[STAGES-2:0], 1'b1};
  end

  assign rst_out_n = chain[STAGES-1];

endmodule
