// =============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 fakeregfile_128x64 macro
// =============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Depth = 128;

  logic [63:0] mem[Depth];

  // Write under the bit mask
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // The macro views give no order between a read and a write of one row at
  // the same edge, so such a read returns a scrambled word. The output holds
  // while ren_in is low.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && waddr_in == raddr_in) rdata_out <= 64'({$urandom, $urandom}) ^ mem[raddr_in];
      else rdata_out <= mem[raddr_in];
    end
  end

endmodule
