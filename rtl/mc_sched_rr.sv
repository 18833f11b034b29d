// =============================================================================
// mc_sched_rr.sv : round-robin one-hot picker
// =============================================================================

module mc_sched_rr #(
    parameter int unsigned N = 256,
    parameter bit KEEP_LAST = 1'b0
) (
    input  logic         clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         clear,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] gnt,
    output logic         any
);

  // Priority mask: channels at or above the pointer
  logic [N-1:0] mask_q;
  logic [N-1:0] upper;
  logic [N-1:0] pool;
  logic [N-1:0] below;

  assign upper = req & mask_q;
  assign pool  = (upper != '0) ? upper : req;
  assign gnt   = pool & (~pool + N'(1));
  assign any   = req != '0;
  assign below = gnt - N'(1);

  // KEEP_LAST leaves the granted channel first in line, as DRR needs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_q <= '1;
    else if (clear) mask_q <= '1;
    else if (advance && any) mask_q <= KEEP_LAST ? ~below : ~(below | gnt);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));
  assert property (@(posedge clk) disable iff (!rst_n) any == (gnt != '0));
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);

endmodule
