// =============================================================================
// mc_sync_bus.sv : synchronizer for Gray-coded or held buses
// =============================================================================

module mc_sync_bus #(
    parameter int unsigned WIDTH  = 2,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // Each bit has its own chain. The bus is safe only where at most one bit
  // changes between samples, or where it is held until a handshake says so.

`ifdef MC_SYNC_JITTER

  // Simulation model of an unresolved first stage. A bit that changed less
  // than JitterPs before the sampling edge is captured as its old or its new
  // value at random, so a bus whose bits move together can tear.
  localparam realtime JitterPs = 400.0;

  realtime                 changed_at [ WIDTH];
  int unsigned             unresolved;
  logic        [WIDTH-1:0] last_d;
  logic        [WIDTH-1:0] chain      [STAGES];

  initial begin
    unresolved = 0;
    last_d     = d;
    for (int i = 0; i < WIDTH; i++) changed_at[i] = -1.0e9;
  end

  always @(d) begin
    for (int i = 0; i < WIDTH; i++) if (d[i] !== last_d[i]) changed_at[i] = $realtime;
    last_d = d;
  end

  // A plain always block, because the edge count is also set by the initial
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) chain[stage] <= '0;
    end else begin
      for (int i = 0; i < WIDTH; i++) begin
        if ($realtime - changed_at[i] < JitterPs && $urandom_range(0, 1) == 1) begin
          chain[0][i] <= !d[i];
          unresolved  <= unresolved + 1;
        end else begin
          chain[0][i] <= d[i];
        end
      end
      for (int stage = 1; stage < STAGES; stage++) chain[stage] <= chain[stage-1];
    end
  end

  assign q = chain[STAGES-1];

`else

  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    mc_sync_bit #(
        .STAGES   (STAGES),
        .RESET_VAL(1'b0)
    ) u_sync (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (d[i]),
        .q    (q[i])
    );
  end

`endif

endmodule
