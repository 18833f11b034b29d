// =============================================================================
// mc_crc8.sv : sideband frame CRC-8
// =============================================================================

module mc_crc8
  import mc_pkg::*;
#(
    parameter int unsigned BYTES = 7
) (
    input  logic [BYTES*8-1:0] data,
    output logic [        7:0] crc
);

  // Byte 0 first, each byte from its most significant bit
  always_comb begin
    logic [7:0] state;
    logic       feedback;

    state = '0;
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        feedback = state[7] ^ data[byte_index*8+bit_index];
        state    = {state[6:0], 1'b0} ^ (feedback ? SbCrcPoly : 8'h00);
      end
    end
    crc = state;
  end

endmodule
