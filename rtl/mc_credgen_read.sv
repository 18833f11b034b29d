// =============================================================================
// mc_credgen_read.sv : read of one channel from a register table
// =============================================================================

module mc_credgen_read #(
    parameter  int unsigned Entries = 256,
    parameter  int unsigned Width   = 12,
    localparam int unsigned IndexW  = $clog2(Entries)
) (
    input  logic [Entries-1:0][Width-1:0] entries,
    input  logic [ IndexW-1:0]            index,
    output logic [  Width-1:0]            data
);

  assign data = entries[index];

endmodule
