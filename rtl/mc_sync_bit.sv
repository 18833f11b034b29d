// =============================================================================
// mc_sync_bit.sv : multi-flop bit synchronizer wrapper
// =============================================================================

module mc_sync_bit #(
    parameter int unsigned STAGES    = 2,
    parameter logic        RESET_VAL = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    output logic q
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain <= {STAGES{RESET_VAL}};
    else chain <= {chain[STAGES-2:0], d};
  end

  assign q = chain[STAGES-1];

endmodule
