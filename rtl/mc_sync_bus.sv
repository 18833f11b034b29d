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

endmodule
