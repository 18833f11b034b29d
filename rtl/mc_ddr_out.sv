// =============================================================================
// mc_ddr_out.sv : DDR output register wrapper
// =============================================================================

module mc_ddr_out #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d_rise,
    input  logic [WIDTH-1:0] d_fall,
    output logic [WIDTH-1:0] q
);

  // Behavioural model of the PDK output DDR cell. Both halves are captured on
  // the rising edge, and the falling half is retimed on the falling edge so
  // that the output mux never switches on a changing input.

  logic [WIDTH-1:0] rise_q;
  logic [WIDTH-1:0] fall_hold;
  logic [WIDTH-1:0] fall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_q    <= '0;
      fall_hold <= '0;
    end else begin
      rise_q    <= d_rise;
      fall_hold <= d_fall;
    end
  end

  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) fall_q <= '0;
    else fall_q <= fall_hold;
  end

  assign q = clk ? rise_q : fall_q;

endmodule
