// =============================================================================
// mc_rxbuf_ahead.sv : receive beat class two beats ahead
// =============================================================================

module mc_rxbuf_ahead
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned Cells = CFG.rx_cells,
    localparam int unsigned PtrW = $clog2(Cells)
) (
    input  logic                          clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     [     1:0]           beat_done,
    input  mc_chan_t [     1:0]           beat_chan,
    input  logic     [     1:0]           beat_cls,
    input  logic     [     1:0][PtrW-1:0] beat_link,
    input  logic     [     1:0]           beat_far,
    input  logic     [PtrW-1:0]           read_ptr,
    output logic                          ahead_cls
);

  typedef logic [PtrW-1:0] ptr_t;

  // ===========================================================================
  // Beats of the last cycle
  // ===========================================================================

  // Each closed beat is applied one cycle late, so the per-channel lookup and
  // the 2,048-way decoder start from registers rather than from the placement
  logic     [1:0] done_q;
  logic     [1:0] far_q;
  mc_chan_t [1:0] chan_q;
  logic     [1:0] cls_q;
  ptr_t     [1:0] link_q;
  logic           same_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      far_q  <= '0;
    end else begin
      done_q <= beat_done;
      far_q  <= beat_done & beat_far;
    end
  end

  always_ff @(posedge clk) begin
    chan_q <= beat_chan;
    cls_q  <= beat_cls;
    link_q <= beat_link;
    same_q <= beat_done[0] && beat_chan[0] == beat_chan[1];
  end

  // ===========================================================================
  // Previous links
  // ===========================================================================

  // Link address of each channel's last linked beat, which is the first cell
  // of the beat two ahead of the next one to close
  ptr_t              prev_q  [N];
  logic [1:0][N-1:0] prev_en;
  ptr_t [1:0]        far_ptr;

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(2)
  ) u_prev_dec (
      .valid(done_q),
      .index(chan_q),
      .hit  (prev_en)
  );

  // The second slot is applied after the first
  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(N); c++) begin
      for (int s = 0; s < 2; s++) begin
        if (prev_en[s][c]) prev_q[c] <= link_q[s];
      end
    end
  end

  assign far_ptr[0] = prev_q[chan_q[0][ChanIdxW-1:0]];
  assign far_ptr[1] = same_q ? link_q[0] : prev_q[chan_q[1][ChanIdxW-1:0]];

  // ===========================================================================
  // Class bits
  // ===========================================================================

  // Bit p holds the class of the beat two behind the beat whose first cell is p
  logic [      1:0][Cells-1:0] far_hit;
  logic [Cells-1:0]            far_cls_q;

  mc_onehot #(
      .W      (PtrW),
      .Outputs(Cells),
      .Sources(2)
  ) u_far_dec (
      .valid(far_q),
      .index(far_ptr),
      .hit  (far_hit)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) far_cls_q <= '0;
    else
      far_cls_q <= (far_cls_q & ~far_hit[0] & ~far_hit[1]) |
                      (far_hit[0] & {Cells{cls_q[0]}}) | (far_hit[1] & {Cells{cls_q[1]}});
  end

  // A write being applied in the read cycle is forwarded
  always_comb begin
    if (far_q[1] && far_ptr[1] == read_ptr) ahead_cls = cls_q[1];
    else if (far_q[0] && far_ptr[0] == read_ptr) ahead_cls = cls_q[0];
    else ahead_cls = far_cls_q[read_ptr];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_far_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) &far_q |-> far_ptr[0] != far_ptr[1]);

endmodule
