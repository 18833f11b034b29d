// =============================================================================
// mc_crc32.sv : two-stage parallel IEEE 802.3 CRC-32
// =============================================================================

module mc_crc32 #(
    parameter int unsigned DATA_BYTES = 60,
    parameter int unsigned PARTS      = 4,
    localparam int unsigned DataW = DATA_BYTES * 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              advance,
    input  logic [DataW-1:0]  data,
    output logic [31:0]       crc
);

  // The result equals zlib's crc32 of the bytes, byte 0 at data[7:0]. It
  // appears two advances after its data.

  localparam logic [31:0] Poly  = 32'hEDB8_8320;
  localparam int unsigned PartW = (DataW + PARTS - 1) / PARTS;

  typedef logic [DataW:0] term_t;  // bit DataW stands for the preset

  // ===========================================================================
  // Dependency matrix of the reflected serial CRC, preset to all ones
  // ===========================================================================

  function automatic term_t [31:0] crc_matrix();
    term_t [31:0] state;
    term_t        feedback;
    for (int j = 0; j < 32; j++) begin
      state[j]        = '0;
      state[j][DataW] = 1'b1;
    end
    for (int i = 0; i < int'(DataW); i++) begin
      feedback    = state[0];
      feedback[i] = ~feedback[i];
      for (int j = 0; j < 31; j++) begin
        state[j] = state[j+1] ^ (Poly[j] ? feedback : '0);
      end
      state[31] = Poly[31] ? feedback : '0;
    end
    return state;
  endfunction

  localparam term_t [31:0] Matrix = crc_matrix();

  // ===========================================================================
  // Stage 1: partial sums over slices of the data
  // ===========================================================================

  logic [PARTS-1:0][31:0] partial_d;
  logic [PARTS-1:0][31:0] partial_q;

  always_comb begin
    for (int p = 0; p < int'(PARTS); p++) begin
      for (int j = 0; j < 32; j++) begin
        partial_d[p][j] = 1'b0;
        for (int i = p * PartW; i < (p + 1) * PartW && i < int'(DataW); i++) begin
          partial_d[p][j] = partial_d[p][j] ^ (Matrix[j][i] & data[i]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) partial_q <= '0;
    else if (advance) partial_q <= partial_d;
  end

  // ===========================================================================
  // Stage 2: fold, preset term and final inversion
  // ===========================================================================

  logic [31:0] fold;

  always_comb begin
    for (int j = 0; j < 32; j++) begin
      fold[j] = Matrix[j][DataW] ^ 1'b1;
      for (int p = 0; p < int'(PARTS); p++) fold[j] = fold[j] ^ partial_q[p][j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc <= '0;
    else if (advance) crc <= fold;
  end

endmodule
