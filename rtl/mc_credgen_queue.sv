// =============================================================================
// mc_credgen_queue.sv : changed-channel queue with pending bits
// =============================================================================

module mc_credgen_queue
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG    = CFG_A,
    localparam int unsigned N      = CFG.channels,
    localparam int unsigned Events = 6
) (
    input  logic                  clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  init,
    input  logic     [Events-1:0] upd_valid,
    input  mc_chan_t              upd_chan   [Events],
    input  logic     [Events-1:0] upd_changed,
    // Only build B orders the head by the limit steps
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [       5:0] upd_step   [Events],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [       1:0] pop_valid,
    input  mc_chan_t [       1:0] pop_chan,
    output logic     [     N-1:0] pending,
    output logic     [       1:0] head_valid,
    output mc_chan_t [       1:0] head_chan
);

  localparam int unsigned PtrW = $clog2(N);
  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned CountW = $clog2(N + 1);

  // Build B takes one pair per sideband frame, so it leaves the queue empty
  // at initialization and lets the boosted calendar sweep send every channel.
  // A refill of 256 entries there would hold changed channels for 128 frames.
  localparam bit Refill = CFG.sideband == 0;

  // Build B also moves a head entry with a small return to the tail once,
  // while more than RotateMin channels wait, so that the few updates per
  // frame go to the channels with the most cells to return.
  localparam bit Ordered = CFG.sideband != 0;
  localparam int unsigned GainW = 4;
  localparam int unsigned GainMax = (1 << GainW) - 1;
  localparam int unsigned RotateMin = 8;
  localparam int unsigned Sources = Events + 1;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] cnt_t;

  mc_chan_t              entry       [     N];
  mc_chan_t              ahead       [     4];
  ptr_t                  rd_ptr;
  ptr_t                  wr_ptr;
  cnt_t                  count;

  // ===========================================================================
  // Pending bits
  // ===========================================================================

  // The update stage names each channel in at most one slot, so the appends
  // of a cycle need no further merging.
  logic     [     N-1:0] pending_q;
  logic     [Events-1:0] app_valid_q;
  mc_chan_t              app_chan_q  [Events];
  logic                  rot_valid_q;
  mc_chan_t              rot_chan_q;
  logic                  rotate;
  logic     [     N-1:0] taken;
  logic     [     N-1:0] set;
  logic     [Events-1:0] app_valid_d;

  always_comb begin
    set = '0;
    for (int c = 0; c < N; c++) begin
      taken[c] = (pop_valid[0] && pop_chan[0] == mc_chan_t'(c)) ||
                 (pop_valid[1] && pop_chan[1] == mc_chan_t'(c));
    end
    for (int k = 0; k < Events; k++) begin
      logic hit_pop;
      hit_pop = (pop_valid[0] && pop_chan[0] == upd_chan[k]) ||
                (pop_valid[1] && pop_chan[1] == upd_chan[k]);
      // A change in the cycle the entry leaves appends the channel again
      app_valid_d[k] = upd_valid[k] && upd_changed[k] && (!pending_q[upd_chan[k][ChanIdxW-1:0]] || hit_pop);
      if (upd_valid[k] && upd_changed[k]) set[upd_chan[k][ChanIdxW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q   <= {N{Refill}};
      app_valid_q <= '0;
      rot_valid_q <= 1'b0;
      rot_chan_q  <= '0;
      for (int k = 0; k < Events; k++) app_chan_q[k] <= '0;
    end else if (init) begin
      pending_q   <= {N{Refill}};
      app_valid_q <= '0;
      rot_valid_q <= 1'b0;
    end else begin
      pending_q   <= (pending_q & ~taken) | set;
      app_valid_q <= app_valid_d;
      rot_valid_q <= rotate;
      rot_chan_q  <= ahead[0];
      for (int k = 0; k < Events; k++) app_chan_q[k] <= upd_chan[k];
    end
  end

  assign pending = pending_q;

  // ===========================================================================
  // Append stage
  // ===========================================================================

  // The appends of a cycle land at consecutive positions, so each of eight
  // columns (position modulo 8) takes at most one of them, and every entry has
  // a single write port.
  localparam int unsigned Columns = 8;
  localparam int unsigned ColumnW = $clog2(Columns);
  localparam int unsigned RowW = PtrW - ColumnW;

  logic     [Sources-1:0]           src_valid;
  mc_chan_t                         src_chan    [Sources];
  logic     [        2:0]           earlier     [Sources];
  logic     [        2:0]           app_count;
  mc_chan_t [Columns-1:0]           packed_chan;
  logic     [Columns-1:0]           column_we;
  logic     [Columns-1:0][RowW-1:0] column_row;
  mc_chan_t [Columns-1:0]           column_chan;

  always_comb begin
    src_valid = {rot_valid_q, app_valid_q};
    for (int k = 0; k < Events; k++) src_chan[k] = app_chan_q[k];
    src_chan[Events] = rot_chan_q;

    app_count = '0;
    for (int k = 0; k < Sources; k++) begin
      earlier[k] = app_count;
      app_count += 3'(src_valid[k]);
    end

    packed_chan = '0;
    for (int j = 0; j < Sources; j++) begin
      for (int k = j; k < Sources; k++) begin
        if (src_valid[k] && earlier[k] == 3'(j)) packed_chan[j] |= src_chan[k];
      end
    end

    for (int m = 0; m < Columns; m++) begin
      logic [ColumnW-1:0] nth;

      nth            = ColumnW'(m) - wr_ptr[ColumnW-1:0];
      column_we[m]   = 3'(nth) < app_count;
      column_row[m]  = RowW'((wr_ptr + ptr_t'(nth)) >> ColumnW);
      column_chan[m] = packed_chan[nth];
    end
  end

  // ===========================================================================
  // FIFO
  // ===========================================================================

  logic [  1:0]                       pop_count;
  cnt_t                               left;
  ptr_t                               head_ptr;
  logic [N-1:0][$bits(mc_chan_t)-1:0] entry_table;

  always_comb for (int i = 0; i < N; i++) entry_table[i] = entry[i];

  // The first four entries are read ahead of the take, which then only picks
  // among them, to keep the late take off the read multiplexer.
  for (genvar i = 0; i < 4; i++) begin : g_ahead
    mc_credgen_read #(
        .Entries(N),
        .Width  ($bits(mc_chan_t))
    ) u_read_entry (
        .entries(entry_table),
        .index  (rd_ptr + ptr_t'(i)),
        .data   (ahead[i])
    );
  end

  logic [1:0] skip_count;

  always_comb begin
    pop_count     = 2'(pop_valid[0]) + 2'(pop_valid[1]);
    skip_count    = pop_count + 2'(rotate);
    left          = count - cnt_t'(skip_count);
    head_ptr      = rd_ptr + ptr_t'(skip_count);
    head_valid[0] = left >= cnt_t'(1);
    head_valid[1] = left >= cnt_t'(2);
    head_chan[0]  = ahead[skip_count];
    head_chan[1]  = ahead[skip_count+1'b1];
  end

  // ===========================================================================
  // Head order
  // ===========================================================================

  // gain counts the limit rise of a channel since its last take, saturating
  // at 15, so bit 3 marks a return of 8 cells or more. A rotated channel is
  // marked and goes out when it reaches the head again, whatever its gain.
  if (Ordered) begin : g_order
    logic [N-1:0][GainW-1:0] gain;
    logic [N-1:0]            moved;
    logic [N-1:0][      1:0] head_flags;
    logic [  1:0]            first_flags;

    always_comb for (int c = 0; c < N; c++) head_flags[c] = {gain[c][GainW-1], moved[c]};

    mc_credgen_read #(
        .Entries(N),
        .Width  (2)
    ) u_read_flags (
        .entries(head_flags),
        .index  (ahead[0][ChanIdxW-1:0]),
        .data   (first_flags)
    );

    assign rotate = !init && pop_count == '0 && count > cnt_t'(RotateMin) && first_flags == 2'b00;

    logic [Sources-1:0]                       mark_valid;
    logic [Sources-1:0][$bits(mc_chan_t)-1:0] mark_chan;
    logic [Sources-1:0][               N-1:0] mark_hit;
    logic [      N-1:0][           GainW-1:0] gain_d;

    // Changed channels of the update slots, then the rotated head
    always_comb begin
      for (int k = 0; k < Events; k++) begin
        mark_valid[k] = upd_valid[k] && upd_changed[k];
        mark_chan[k]  = upd_chan[k];
      end
      mark_valid[Events] = rotate;
      mark_chan[Events]  = ahead[0];
    end

    mc_onehot #(
        .W      ($bits(mc_chan_t)),
        .Outputs(N),
        .Sources(Sources)
    ) u_mark (
        .valid(mark_valid),
        .index(mark_chan),
        .hit  (mark_hit)
    );

    always_comb begin
      for (int c = 0; c < N; c++) begin
        logic [5:0] step;
        logic [6:0] sum;

        step = '0;
        for (int k = 0; k < Events; k++) step |= mark_hit[k][c] ? upd_step[k] : '0;
        sum       = 7'(step) + (taken[c] ? 7'd0 : 7'(gain[c]));
        gain_d[c] = (sum > 7'(GainMax)) ? GainW'(GainMax) : GainW'(sum);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gain  <= '0;
        moved <= '0;
      end else if (init) begin
        gain  <= '0;
        moved <= '0;
      end else begin
        gain <= gain_d;
        for (int c = 0; c < N; c++) begin
          if (taken[c]) moved[c] <= 1'b0;
          else if (mark_hit[Events][c]) moved[c] <= 1'b1;
        end
      end
    end
  end else begin : g_fifo
    assign rotate = 1'b0;
  end

  // Initialization queues every channel in channel order, so the entries are
  // reset like control state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) entry[i] <= mc_chan_t'(i);
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= Refill ? cnt_t'(N) : '0;
    end else if (init) begin
      for (int i = 0; i < N; i++) entry[i] <= mc_chan_t'(i);
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= Refill ? cnt_t'(N) : '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (column_we[i%Columns] && column_row[i%Columns] == RowW'(i / Columns))
          entry[i] <= column_chan[i%Columns];
      end
      rd_ptr <= head_ptr;
      wr_ptr <= wr_ptr + ptr_t'(app_count);
      count  <= left + cnt_t'(app_count);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  mc_chan_t first_pop;
  assign first_pop = pop_valid[0] ? pop_chan[0] : pop_chan[1];

  a_pop_from_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init && |pop_valid |-> first_pop == entry[rd_ptr]);

  a_second_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init && &pop_valid |-> pop_chan[1] == entry[rd_ptr+1'b1]);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !init |-> cnt_t'(pop_count) <= count);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init |-> int'(left) + int'(app_count) <= int'(N));

  a_rotate_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rotate |-> pop_valid == '0 && !init);

  a_popped_was_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !init |-> (taken & ~pending_q) == '0);

endmodule
