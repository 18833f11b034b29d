// =============================================================================
// mc_credgen_read.sv : read of one channel from a register table
// =============================================================================

module mc_credgen_read #(
    parameter  int unsigned Entries = 256,
    parameter  int unsigned Width   = 12,
    localparam int unsigned IndexW  = $clog2(Entries),
    localparam int unsigned LowW    = IndexW / 2,
    localparam int unsigned HighW   = IndexW - LowW,
    localparam int unsigned Groups  = 1 << HighW,
    localparam int unsigned GroupW  = 1 << LowW
) (
    input  logic [Entries-1:0][Width-1:0] entries,
    input  logic [ IndexW-1:0]            index,
    output logic [  Width-1:0]            data
);

  // Two levels of one-hot AND-OR take about half the cells of a mux tree
  logic [Groups-1:0]            group_hit;
  logic [GroupW-1:0]            entry_hit;
  logic [Groups-1:0][Width-1:0] group_data;

  always_comb begin
    for (int g = 0; g < Groups; g++) group_hit[g] = index[IndexW-1:LowW] == HighW'(g);
    for (int e = 0; e < GroupW; e++) entry_hit[e] = index[LowW-1:0] == LowW'(e);

    for (int g = 0; g < Groups; g++) begin
      group_data[g] = '0;
      for (int e = 0; e < GroupW; e++) begin
        if (g * GroupW + e < Entries) group_data[g] |= entry_hit[e] ? entries[g*GroupW+e] : '0;
      end
    end

    data = '0;
    for (int g = 0; g < Groups; g++) data |= group_hit[g] ? group_data[g] : '0;
  end

endmodule
