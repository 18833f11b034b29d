// =============================================================================
// mc_credgen_queue.sv : changed-channel queue with pending bits
// =============================================================================

module mc_credgen_queue
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG   = CFG_A,
    parameter  type         evt_t = mc_rx_evt_t,
    localparam int unsigned N     = CFG.channels
) (
    input  logic             clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             init,
    // Only the event channels and valid bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  evt_t             evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [N-1:0] changed,
    input  logic     [  1:0] pop_valid,
    input  mc_chan_t [  1:0] pop_chan,
    output logic     [N-1:0] pending,
    output logic     [  1:0] head_valid,
    output mc_chan_t [  1:0] head_chan
);

  localparam int unsigned PtrW = $clog2(N);
  localparam int unsigned CountW = $clog2(N + 1);
  localparam int unsigned Events = 5;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] cnt_t;

  mc_chan_t              entry       [     N];
  ptr_t                  rd_ptr;
  ptr_t                  wr_ptr;
  cnt_t                  count;
  logic     [     N-1:0] pending_q;
  logic     [     N-1:0] append_q;
  logic     [Events-1:0] app_valid_q;
  mc_chan_t              app_chan_q  [Events];

  // ===========================================================================
  // Pending bits
  // ===========================================================================

  logic     [     N-1:0] taken;
  logic     [     N-1:0] append_d;

  always_comb begin
    for (int c = 0; c < N; c++) begin
      taken[c] = (pop_valid[0] && pop_chan[0] == mc_chan_t'(c)) ||
                 (pop_valid[1] && pop_chan[1] == mc_chan_t'(c));
      // A change in the cycle the entry leaves appends the channel again
      append_d[c] = changed[c] && (!pending_q[c] || taken[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '1;
      append_q  <= '0;
    end else if (init) begin
      pending_q <= '1;
      append_q  <= '0;
    end else begin
      pending_q <= (pending_q & ~taken) | changed;
      append_q  <= append_d;
    end
  end

  assign pending = pending_q;

  // ===========================================================================
  // Append stage
  // ===========================================================================

  // The channels of last cycle's events, in event order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_valid_q <= '0;
      for (int k = 0; k < Events; k++) app_chan_q[k] <= '0;
    end else if (init) begin
      app_valid_q <= '0;
    end else begin
      app_valid_q   <= {evt.rel_valid, evt.free_valid, evt.recv_valid};
      app_chan_q[0] <= evt.recv_chan[0];
      app_chan_q[1] <= evt.recv_chan[1];
      app_chan_q[2] <= evt.free_chan[0];
      app_chan_q[3] <= evt.free_chan[1];
      app_chan_q[4] <= evt.rel_chan;
    end
  end

  logic [Events-1:0] want;
  ptr_t              slot      [Events];
  logic [       2:0] app_count;

  always_comb begin
    app_count = '0;
    for (int k = 0; k < Events; k++) begin
      want[k] = app_valid_q[k] && append_q[app_chan_q[k]];
      for (int j = 0; j < k; j++)
      if (app_valid_q[j] && app_chan_q[j] == app_chan_q[k]) want[k] = 1'b0;
      slot[k] = wr_ptr + ptr_t'(app_count);
      app_count += 3'(want[k]);
    end
  end

  // ===========================================================================
  // FIFO
  // ===========================================================================

  logic     [1:0] pop_count;
  cnt_t           left;
  ptr_t           head_ptr;
  mc_chan_t       ahead     [4];

  // The first four entries are read ahead of the take, which then only picks
  // among them, to keep the late take off the read multiplexer.
  always_comb begin
    for (int i = 0; i < 4; i++) ahead[i] = entry[rd_ptr+ptr_t'(i)];
    pop_count     = 2'(pop_valid[0]) + 2'(pop_valid[1]);
    left          = count - cnt_t'(pop_count);
    head_ptr      = rd_ptr + ptr_t'(pop_count);
    head_valid[0] = left >= cnt_t'(1);
    head_valid[1] = left >= cnt_t'(2);
    head_chan[0]  = ahead[pop_count];
    head_chan[1]  = ahead[pop_count+1'b1];
  end

  // Initialization queues every channel in channel order, so the entries are
  // reset like control state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) entry[i] <= mc_chan_t'(i);
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= cnt_t'(N);
    end else if (init) begin
      for (int i = 0; i < N; i++) entry[i] <= mc_chan_t'(i);
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= cnt_t'(N);
    end else begin
      for (int k = 0; k < Events; k++) if (want[k]) entry[slot[k]] <= app_chan_q[k];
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

  a_popped_was_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !init |-> (taken & ~pending_q) == '0);

endmodule
