// =============================================================================
// mc_sched_tree.sv : log-depth two-level priority pick
// =============================================================================

module mc_sched_tree #(
    parameter  int unsigned N    = 256,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic [   N-1:0] req,
    input  logic [   N-1:0] hi,
    input  logic [   N-1:0] data,
    output logic            any,
    output logic            any_hi,
    output logic [IdxW-1:0] idx,
    output logic            data_pick
);

  // A request with hi set wins over every request without it, and the lower
  // index wins among equals. Each node passes up its winner's index and data
  // bit, so the index needs no encoder behind the tree. The levels are
  // unrolled in this one module, because a recursive tree becomes hundreds of
  // small modules in a hierarchical synthesis run.

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Levels = (N > 1) ? IdxW : 0;
  localparam int unsigned Leaves = 1 << Levels;

  typedef logic [IdxW-1:0] idx_t;

  // ===========================================================================
  // Levels
  // ===========================================================================

  // Level l holds Leaves >> l nodes, and level 0 the leaves padded to a power
  // of two with idle inputs. The upper entries of each level stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Leaves-1:0] node_any [Levels+1];
  logic [Leaves-1:0] node_hi  [Levels+1];
  logic [Leaves-1:0] node_data[Levels+1];
  idx_t              node_idx [Levels+1] [Leaves];
  logic [Leaves-1:0] node_take[Levels+1];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    node_any[0]  = Leaves'(req);
    node_hi[0]   = Leaves'(hi);
    node_data[0] = Leaves'(data);
    node_take[0] = '0;
    for (int n = 0; n < Leaves; n++) node_idx[0][n] = '0;

    for (int l = 0; l < Levels; l++) begin
      node_any[l+1]  = '0;
      node_hi[l+1]   = '0;
      node_data[l+1] = '0;
      node_take[l+1] = '0;
      for (int n = 0; n < Leaves; n++) node_idx[l+1][n] = '0;

      for (int n = 0; n < (Leaves >> (l + 1)); n++) begin
        node_take[l+1][n] = !node_hi[l][2*n] && (node_hi[l][2*n+1] || !node_any[l][2*n]);
        node_any[l+1][n] = node_any[l][2*n] || node_any[l][2*n+1];
        node_hi[l+1][n] = node_hi[l][2*n] || node_hi[l][2*n+1];
        node_data[l+1][n] = node_take[l+1][n] ? node_data[l][2*n+1] : node_data[l][2*n];
        node_idx[l+1][n] = node_take[l+1][n] ? node_idx[l][2*n+1] : node_idx[l][2*n];
        node_idx[l+1][n][l] = node_take[l+1][n];
      end
    end
  end

  // ===========================================================================
  // Root
  // ===========================================================================

  assign any       = node_any[Levels][0];
  assign any_hi    = node_hi[Levels][0];
  assign idx       = node_idx[Levels][0];
  assign data_pick = node_data[Levels][0];

endmodule
