// =============================================================================
// tb_trainb_pkg.sv : flit contents of the build B training test
// =============================================================================

package tb_trainb_pkg;

  import mc_pkg::*;

  // Header on lane 0, payload derived from the sequence, with training and
  // marker look-alikes in the payload of every eighth flit
  function automatic mc_flit_t tb_trainb_flit(bit data, mc_seq_t seq);
    logic [Lanes-1:0][LaneW-1:0] words;
    for (int j = 1; j < Lanes; j++) begin
      words[j] = {8'h5B, 14'(seq), 10'(j), 8'(~seq), 14'(seq * 5 + j), 10'(j)};
    end
    if (seq[2:0] == 3'd5) begin
      for (int j = 1; j < Lanes; j++) words[j] = tb_lane_fmt::tb_train(j, 3, 28'h0);
    end
    if (seq[2:0] == 3'd6) begin
      for (int j = 1; j < Lanes; j++) words[j] = tb_lane_fmt::tb_marker(j);
    end
    words[0] = {36'h0, seq, 4'h0, seq, data ? FT_DATA : FT_IDLE};
    return words;
  endfunction

endpackage
