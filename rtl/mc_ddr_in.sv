// =============================================================================
// mc_ddr_in.sv : DDR input register wrapper
// =============================================================================

module mc_ddr_in #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q_rise,
    output logic [WIDTH-1:0] q_fall
);

  // Behavioural model of the PDK input DDR cell. The pair presented after a
  // rising edge holds the previous rising sample and the falling sample that
  // followed it.

  logic [WIDTH-1:0] rise_d;
  logic [WIDTH-1:0] fall_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rise_d <= '0;
    else rise_d <= d;
  end

  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) fall_d <= '0;
    else fall_d <= d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_rise <= '0;
      q_fall <= '0;
    end else begin
      q_rise <= rise_d;
      q_fall <= fall_d;
    end
  end

endmodule
