// =============================================================================
// mc_onehot.sv : predecoded one-hot index decoder
// =============================================================================

module mc_onehot #(
    parameter int unsigned W = 8,
    parameter int unsigned Outputs = 1 << W,
    parameter int unsigned Sources = 1
) (
    input  logic [Sources-1:0]              valid,
    input  logic [Sources-1:0][      W-1:0] index,
    output logic [Sources-1:0][Outputs-1:0] hit
);

  // Each one-hot vector is the AND of two predecoded halves of its index.
  // A shift of a constant one would be mapped as a barrel shifter instead,
  // and a procedural loop over every output exceeds the frontend's unroll
  // limit.
  localparam int unsigned LowW = W / 2;
  localparam int unsigned LowN = 1 << LowW;
  localparam int unsigned HighW = W - LowW;
  localparam int unsigned HighN = 1 << HighW;

  logic [Sources-1:0][ LowN-1:0] low;
  logic [Sources-1:0][HighN-1:0] high;

  always_comb begin
    for (int i = 0; i < int'(Sources); i++) begin
      for (int k = 0; k < int'(LowN); k++) begin
        low[i][k] = index[i][LowW-1:0] == LowW'(k);
      end
      for (int k = 0; k < int'(HighN); k++) begin
        high[i][k] = valid[i] && (index[i][W-1:LowW] == HighW'(k));
      end
    end
  end

  for (genvar i = 0; i < int'(Sources); i++) begin : g_src
    for (genvar k = 0; k < int'(Outputs); k++) begin : g_out
      assign hit[i][k] = high[i][k/LowN] && low[i][k%LowN];
    end
  end

endmodule
