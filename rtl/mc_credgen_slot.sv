// =============================================================================
// mc_credgen_slot.sv : header slot choice, repeats and calendar
// =============================================================================

module mc_credgen_slot
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG = CFG_A,
    localparam int unsigned N   = CFG.channels
) (
    input  logic           clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           active,
    input  logic           init,
    input  logic           resume,
    input  logic           peer_nak,
    input  logic           take,
    input  logic     [1:0] queue_valid,
    input  mc_chan_t [1:0] queue_chan,
    output logic     [1:0] queue_pop,
    output mc_chan_t [1:0] slot_chan,
    output logic           take_ok
);

  localparam int unsigned PtrW = $clog2(N);
  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned CountW = $clog2(N + 1);
  localparam int unsigned StampW = 10;
  localparam int unsigned RepeatDue = 96;
  localparam int unsigned GapW = 3;
  localparam int unsigned GapNormal = 7;
  localparam int unsigned GapBoost = 1;

  // Build B commits one pair per sideband frame, so a repeat due after 96
  // cycles would be due at every take and halve the changed queue's slots.
  // Its repeats only fill spare slots, and its sweep starts at channel 0.
  localparam bit FrameTake = CFG.sideband != 0;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] cnt_t;
  typedef logic [StampW-1:0] stamp_t;

  typedef enum logic [1:0] {
    SRC_CAL    = 2'd0,
    SRC_QUEUE  = 2'd1,
    SRC_REPEAT = 2'd2
  } src_e;

  mc_chan_t       pair_chan_q[2];
  src_e           pair_src_q [2];
  logic     [1:0] repeat_pop;
  logic     [1:0] cal_step;

  // ===========================================================================
  // Take
  // ===========================================================================

  always_comb begin
    take_ok = take && active && !init;
    for (int k = 0; k < 2; k++) begin
      queue_pop[k]  = take_ok && pair_src_q[k] == SRC_QUEUE;
      repeat_pop[k] = take_ok && pair_src_q[k] == SRC_REPEAT;
      cal_step[k]   = take_ok && pair_src_q[k] == SRC_CAL;
      slot_chan[k]  = pair_chan_q[k];
    end
  end

  // ===========================================================================
  // Repeat queue
  // ===========================================================================

  mc_chan_t                                      rep_chan       [N];
  stamp_t                                        rep_stamp      [N];
  ptr_t                                          rep_rd;
  ptr_t                                          rep_wr;
  cnt_t                                          rep_count;
  logic     [N-1:0]                              rep_pend;
  stamp_t                                        now_stamp;

  logic     [  1:0]                              rep_push;
  logic     [  1:0]                              rep_pop_count;
  logic     [  1:0]                              rep_push_count;
  cnt_t                                          rep_left;
  ptr_t                                          rep_head;
  logic     [  1:0]                              rep_valid;
  mc_chan_t                                      rep_head_chan  [2];
  logic     [  1:0]                              rep_due;
  mc_chan_t                                      rep_ahead      [4];
  stamp_t                                        rep_ahead_stamp[4];
  logic     [  3:0]                              rep_ahead_due;

  logic     [N-1:0][$bits(mc_chan_t)+StampW-1:0] rep_table;

  always_comb for (int i = 0; i < N; i++) rep_table[i] = {rep_chan[i], rep_stamp[i]};

  for (genvar i = 0; i < 4; i++) begin : g_rep_ahead
    mc_credgen_read #(
        .Entries(N),
        .Width  ($bits(mc_chan_t) + StampW)
    ) u_read_repeat (
        .entries(rep_table),
        .index  (rep_rd + ptr_t'(i)),
        .data   ({rep_ahead[i], rep_ahead_stamp[i]})
    );
  end

  // A queue take is repeated unless a repeat of that channel is already
  // waiting, in which case the waiting one carries the newer limit.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      rep_push[k] = queue_pop[k] &&
                    (!rep_pend[pair_chan_q[k][ChanIdxW-1:0]] ||
                     (repeat_pop[1-k] && pair_chan_q[1-k] == pair_chan_q[k]));
    end
    rep_pop_count  = 2'(repeat_pop[0]) + 2'(repeat_pop[1]);
    rep_push_count = 2'(rep_push[0]) + 2'(rep_push[1]);
    rep_left       = rep_count - cnt_t'(rep_pop_count);
    rep_head       = rep_rd + ptr_t'(rep_pop_count);
    for (int i = 0; i < 4; i++) begin
      rep_ahead_due[i] = stamp_t'(now_stamp - rep_ahead_stamp[i]) >= stamp_t'(RepeatDue);
    end
    for (int k = 0; k < 2; k++) begin
      rep_valid[k]     = rep_left > cnt_t'(k);
      rep_head_chan[k] = rep_ahead[rep_pop_count+2'(k)];
      rep_due[k]       = !FrameTake && rep_ahead_due[rep_pop_count+2'(k)];
    end
  end

  logic [N-1:0] rep_pend_d;

  always_comb begin
    rep_pend_d = rep_pend;
    for (int k = 0; k < 2; k++) if (repeat_pop[k]) rep_pend_d[pair_chan_q[k][ChanIdxW-1:0]] = 1'b0;
    for (int k = 0; k < 2; k++) if (rep_push[k]) rep_pend_d[pair_chan_q[k][ChanIdxW-1:0]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_rd    <= '0;
      rep_wr    <= '0;
      rep_count <= '0;
      rep_pend  <= '0;
      now_stamp <= '0;
    end else begin
      if (active) now_stamp <= now_stamp + 1'b1;
      if (init) begin
        rep_rd    <= '0;
        rep_wr    <= '0;
        rep_count <= '0;
        rep_pend  <= '0;
      end else begin
        rep_rd    <= rep_head;
        rep_wr    <= rep_wr + ptr_t'(rep_push_count);
        rep_count <= rep_left + cnt_t'(rep_push_count);
        rep_pend  <= rep_pend_d;
      end
    end
  end

  // The two pushes of a take land at consecutive positions, so the even and
  // odd entries each take at most one of them.
  logic     [1:0] column_we;
  ptr_t     [1:0] column_pos;
  mc_chan_t [1:0] column_chan;

  always_comb begin
    column_we   = '0;
    column_pos  = '0;
    column_chan = '0;
    for (int k = 0; k < 2; k++) begin
      ptr_t position;
      position = (k == 0) ? rep_wr : rep_wr + ptr_t'(rep_push[0]);
      if (rep_push[k]) begin
        column_we[position[0]]   = 1'b1;
        column_pos[position[0]]  = position;
        column_chan[position[0]] = pair_chan_q[k];
      end
    end
  end

  // Entries are reset so that the array stays in flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        rep_chan[i]  <= '0;
        rep_stamp[i] <= '0;
      end
    end else if (!init) begin
      for (int i = 0; i < N; i++) begin
        if (column_we[i%2] && column_pos[i%2] == ptr_t'(i)) begin
          rep_chan[i]  <= column_chan[i%2];
          rep_stamp[i] <= now_stamp;
        end
      end
    end
  end

  // ===========================================================================
  // Calendar
  // ===========================================================================

  mc_chan_t            cal_ptr;
  logic     [GapW-1:0] gap;
  cnt_t                boost_left;

  mc_chan_t            cal_ptr_d;
  logic     [GapW-1:0] gap_d;
  cnt_t                boost_left_d;
  logic     [     1:0] cal_count;
  logic                cal_due;

  always_comb begin
    cal_count = 2'(cal_step[0]) + 2'(cal_step[1]);
    cal_ptr_d = cal_ptr + mc_chan_t'(cal_count);

    gap_d = gap;
    if (take_ok) begin
      if (cal_count != '0) gap_d = '0;
      else if (gap != GapW'(GapNormal)) gap_d = gap + 1'b1;
    end

    // A NAK, initialization or retrain starts a boosted sweep of every channel
    if (init || resume || peer_nak) boost_left_d = cnt_t'(N);
    else if (boost_left > cnt_t'(cal_count)) boost_left_d = boost_left - cnt_t'(cal_count);
    else boost_left_d = '0;

    cal_due = (boost_left_d != '0) ? (gap_d >= GapW'(GapBoost)) : (gap_d >= GapW'(GapNormal));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_ptr    <= '0;
      gap        <= '0;
      boost_left <= '0;
    end else begin
      cal_ptr    <= (FrameTake && init) ? '0 : cal_ptr_d;
      gap        <= gap_d;
      boost_left <= boost_left_d;
    end
  end

  // ===========================================================================
  // Slot choice for the next header
  // ===========================================================================

  // Priority per slot: calendar when due (second slot), a due repeat, the
  // changed queue, any repeat, then the calendar in the spare slot.
  src_e     src0;
  src_e     src1;
  mc_chan_t chan0;
  mc_chan_t chan1;

  always_comb begin
    logic     rep_has;
    logic     rep_now;
    mc_chan_t rep_next;
    logic     queue_has;
    mc_chan_t queue_next;
    mc_chan_t cal_next;

    if (rep_valid[0] && rep_due[0]) begin
      src0  = SRC_REPEAT;
      chan0 = rep_head_chan[0];
    end else if (queue_valid[0]) begin
      src0  = SRC_QUEUE;
      chan0 = queue_chan[0];
    end else if (rep_valid[0]) begin
      src0  = SRC_REPEAT;
      chan0 = rep_head_chan[0];
    end else begin
      src0  = SRC_CAL;
      chan0 = cal_ptr_d;
    end

    rep_has    = (src0 == SRC_REPEAT) ? rep_valid[1] : rep_valid[0];
    rep_now    = (src0 == SRC_REPEAT) ? rep_due[1] : rep_due[0];
    rep_next   = (src0 == SRC_REPEAT) ? rep_head_chan[1] : rep_head_chan[0];
    queue_has  = (src0 == SRC_QUEUE) ? queue_valid[1] : queue_valid[0];
    queue_next = (src0 == SRC_QUEUE) ? queue_chan[1] : queue_chan[0];
    cal_next   = cal_ptr_d + mc_chan_t'(src0 == SRC_CAL);

    if (cal_due) begin
      src1  = SRC_CAL;
      chan1 = cal_next;
    end else if (rep_has && rep_now) begin
      src1  = SRC_REPEAT;
      chan1 = rep_next;
    end else if (queue_has) begin
      src1  = SRC_QUEUE;
      chan1 = queue_next;
    end else if (rep_has) begin
      src1  = SRC_REPEAT;
      chan1 = rep_next;
    end else begin
      src1  = SRC_CAL;
      chan1 = cal_next;
    end
  end

  // Initialization refills both queues, so the first pair after it comes from
  // the calendar and pops nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_src_q[0]  <= SRC_CAL;
      pair_src_q[1]  <= SRC_CAL;
      pair_chan_q[0] <= '0;
      pair_chan_q[1] <= mc_chan_t'(1);
    end else if (init) begin
      pair_src_q[0]  <= SRC_CAL;
      pair_src_q[1]  <= SRC_CAL;
      pair_chan_q[0] <= FrameTake ? '0 : cal_ptr_d;
      pair_chan_q[1] <= FrameTake ? mc_chan_t'(1) : cal_ptr_d + 1'b1;
    end else begin
      pair_src_q[0]  <= src0;
      pair_src_q[1]  <= src1;
      pair_chan_q[0] <= chan0;
      pair_chan_q[1] <= chan1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_repeat_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init |-> int'(rep_left) + int'(rep_push_count) <= int'(N));

  a_repeat_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_t'(rep_pop_count) <= rep_count);

  a_repeat_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    repeat_pop[0] |-> pair_chan_q[0] == rep_chan[rep_rd]);

  a_calendar_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_ok && gap == GapW'(GapNormal) |-> cal_count != '0);

  a_pair_known :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> !$isunknown(
      {pair_chan_q[0], pair_chan_q[1]}
  ));

`ifndef SYNTHESIS
  logic [N-1:0] swept;
  logic [N-1:0] swept_d;

  always_comb begin
    swept_d = swept;
    if (take_ok) for (int k = 0; k < 2; k++) swept_d[pair_chan_q[k][ChanIdxW-1:0]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) swept <= '1;
    else if (init) swept <= '0;
    else swept <= swept_d;
  end

  a_sweep_reaches_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init && boost_left != '0 && boost_left_d == '0 |-> &swept_d);
`endif

endmodule
