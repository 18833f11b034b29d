// =============================================================================
// mc_crc32.sv : two-stage parallel IEEE 802.3 CRC-32
// =============================================================================

module mc_crc32
  import mc_crc32_table_pkg::*;
#(
    parameter int unsigned PARTS = 4,
    localparam int unsigned DataW = Crc32DataBits
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             advance,
    input  logic [DataW-1:0] data,
    output logic [     31:0] crc
);

  // The result equals zlib's crc32 of the 60 bytes, byte 0 at data[7:0]. It
  // appears two advances after its data.

  localparam int unsigned PartW = DataW / PARTS;

  // ===========================================================================
  // Stage 1: partial sums over slices of the data
  // ===========================================================================

  logic [PARTS-1:0][31:0] partial_d;
  logic [PARTS-1:0][31:0] partial_q;

  always_comb begin
    for (int p = 0; p < int'(PARTS); p++) begin
      for (int j = 0; j < 32; j++) begin
        partial_d[p][j] = ^(Crc32Rows[j][p*PartW+:PartW] & data[p*PartW+:PartW]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) partial_q <= '0;
    else if (advance) partial_q <= partial_d;
  end

  // ===========================================================================
  // Stage 2: fold with the CRC of zero data
  // ===========================================================================

  logic [31:0] fold;

  always_comb begin
    fold = Crc32Zero;
    for (int p = 0; p < int'(PARTS); p++) fold = fold ^ partial_q[p];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc <= '0;
    else if (advance) crc <= fold;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (DataW % PARTS != 0) begin : g_bad_parts
    $error("PARTS must divide the data width");
  end

endmodule
