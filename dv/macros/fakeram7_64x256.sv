// =============================================================================
// fakeram7_64x256.sv : simulation model of the ASAP7 fakeram7_64x256 macro
// =============================================================================

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned Depth = 64;

  logic [255:0] mem[Depth];

  // The macro views leave rd_out undefined after a write, so the model
  // scrambles it there. The output holds while ce_in is low.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        for (int k = 0; k < 8; k++) rd_out[32*k+:32] <= $urandom;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
