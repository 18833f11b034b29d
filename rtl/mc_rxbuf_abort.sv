// =============================================================================
// mc_rxbuf_abort.sv : receive abort flags and aborted tail beats
// =============================================================================

module mc_rxbuf_abort
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned Cells = CFG.rx_cells,
    localparam int unsigned PtrW = $clog2(Cells)
) (
    input  logic                           clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           close_valid,
    input  mc_chan_t                       close_chan,
    input  logic                           close_cls,
    input  logic                           close_held,
    input  logic     [ PtrW-1:0]           close_tail,
    input  logic     [      1:0]           alloc,
    input  logic     [      1:0][PtrW-1:0] alloc_ptr,
    input  logic     [    N-1:0]           flag_take,
    output logic     [    N-1:0]           flag,
    output logic     [    N-1:0]           flag_cls,
    output logic     [Cells-1:0]           tail_abort
);

  // ===========================================================================
  // Decoders
  // ===========================================================================

  logic mark_tail;
  logic set_flag;

  // A channel with beats not yet picked carries the abort on its last beat,
  // any other channel gets a flag beat
  assign mark_tail = close_valid && close_held;
  assign set_flag  = close_valid && !close_held;

  logic [0:0][    N-1:0] flag_hit;
  logic [2:0][Cells-1:0] cell_hit;

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(1)
  ) u_flag_dec (
      .valid(set_flag),
      .index(close_chan),
      .hit  (flag_hit)
  );

  mc_onehot #(
      .W      (PtrW),
      .Outputs(Cells),
      .Sources(3)
  ) u_cell_dec (
      .valid({alloc[1], alloc[0], mark_tail}),
      .index({alloc_ptr[1], alloc_ptr[0], close_tail}),
      .hit  (cell_hit)
  );

  // ===========================================================================
  // Flags and tail bits
  // ===========================================================================

  // The bit of a cell is cleared when the cell is taken again. The reader
  // looks it up in the cycle after the grant, before a freed cell can be
  // taken, so a read never misses the bit of its own beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag       <= '0;
      tail_abort <= '0;
    end else begin
      flag       <= (flag & ~flag_take) | flag_hit[0];
      tail_abort <= (tail_abort & ~cell_hit[1] & ~cell_hit[2]) | cell_hit[0];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(N); c++) begin
      if (flag_hit[0][c]) flag_cls[c] <= close_cls;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A flag is set only on a channel with no beat waiting, and no beat of the
  // channel is picked while its flag waits, so a second flag cannot meet it
  a_one_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_flag |-> !flag[close_chan[ChanIdxW-1:0]]);

  a_take_flag :
  assert property (@(posedge clk) disable iff (!rst_n) (flag_take & ~flag) == '0);

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(flag_take));

  a_mark_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    mark_tail |-> !(alloc[0] && alloc_ptr[0] == close_tail) && !(alloc[1] && alloc_ptr[1] == close_tail));

endmodule
