// =============================================================================
// mc_csr_events.sv : link counters, error log and interrupt status
// =============================================================================

module mc_csr_events
  import mc_pkg::*;
#(
    parameter mc_half_e HALF = HALF_BOTH,
    parameter type status_t = mc_status_t,
    parameter type event_t = mc_event_t,
    localparam int unsigned Counters = 18,
    localparam int unsigned Sources = 11,
    localparam int unsigned CountW = 48
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input event_t   events,
    // A second record dropped in the cycle of events.rec_drop
    input logic     rec_drop_second,
    // Only the state and the widths are used
    /* verilator lint_off UNUSEDSIGNAL */
    input status_t  status,
    /* verilator lint_on UNUSEDSIGNAL */
    input mc_seq_t  exp_seq,
    input logic [2:0] marker_lane,
    input logic     tx_beat_valid,
    input mc_chan_t tx_beat_chan,

    // Register writes, applied at the end of this cycle
    input logic [Counters-1:0] count_clear,
    input logic [ Sources-1:0] int_clear,
    input logic [ Sources-1:0] int_enable_next,
    input logic                err_clear,

    output logic [ CountW-1:0] count     [Counters],
    output logic [Sources-1:0] int_status,
    output logic [       31:0] err_log,
    output logic [       31:0] err_info,
    output logic               irq
);

  // ===========================================================================
  // Counter and source indices
  // ===========================================================================

  localparam int unsigned SmallW = 32;
  localparam int unsigned ErrKinds = 6;
  localparam int unsigned KindW = 3;
  localparam int unsigned MoreW = 16;

  localparam int unsigned CntCrcErr = 3;
  localparam int unsigned CntSeqErr = 4;
  localparam int unsigned CntReplayLimit = 8;
  localparam int unsigned CntRetrain = 9;
  localparam int unsigned CntRecDrop = 10;
  localparam int unsigned CntMarkerErr = 11;
  localparam int unsigned CntTkeepErr = 12;
  localparam int unsigned CntTrainTimeout = 13;
  localparam int unsigned CntLinkUp = 14;
  localparam int unsigned CntLinkDown = 15;
  localparam int unsigned CntDegrade = 17;

  localparam int unsigned SrcCrcErr = 0;
  localparam int unsigned SrcSeqErr = 1;
  localparam int unsigned SrcRecDrop = 2;
  localparam int unsigned SrcMarkerErr = 3;
  localparam int unsigned SrcTkeepErr = 4;

  // Traffic counters are 48 bits and wrap, the others saturate at 32 bits
  localparam logic [Counters-1:0] Traffic = 18'h10007;

  localparam logic HasTx = HALF != HALF_RX;
  localparam logic HasRx = HALF != HALF_TX;

  typedef logic [KindW-1:0] kind_t;
  typedef logic [MoreW-1:0] more_t;

  // ===========================================================================
  // Degrade from the link status
  // ===========================================================================

  logic      was_active_q;
  mc_width_e last_tx_width_q;
  mc_width_e last_rx_width_q;
  logic      entering;
  logic      narrower;

  assign entering = status.state == LS_ACTIVE && !was_active_q;
  assign narrower = (HasTx && status.tx_width < last_tx_width_q) ||
      (HasRx && status.rx_width < last_rx_width_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_active_q    <= 1'b0;
      last_tx_width_q <= W_X8;
      last_rx_width_q <= W_X8;
    end else begin
      was_active_q <= status.state == LS_ACTIVE;
      if (entering) begin
        last_tx_width_q <= status.tx_width;
        last_rx_width_q <= status.rx_width;
      end
    end
  end

  // ===========================================================================
  // Events by counter index, registered
  // ===========================================================================

  logic     [Counters-1:0] event_vec;
  logic     [Counters-1:0] event_q;
  logic                    tx_beat_valid_q;
  mc_chan_t                tx_beat_chan_q;
  mc_chan_t                tkeep_chan_q;
  logic     [         2:0] marker_lane_q;
  mc_chan_t                drop_chan_q;
  logic                    drop_second_q;

  always_comb begin
    event_vec[0]  = events.flit_tx;
    event_vec[1]  = events.data_tx;
    event_vec[2]  = events.flit_rx;
    event_vec[3]  = events.crc_err;
    event_vec[4]  = events.seq_err;
    event_vec[5]  = events.nak_tx;
    event_vec[6]  = events.nak_rx;
    event_vec[7]  = events.replay;
    event_vec[8]  = events.replay_limit;
    event_vec[9]  = events.retrain;
    event_vec[10] = events.rec_drop;
    event_vec[11] = events.marker_err;
    event_vec[12] = events.tkeep_err;
    event_vec[13] = events.train_timeout;
    event_vec[14] = events.link_up;
    event_vec[15] = events.link_down;
    event_vec[16] = events.data_rx;
    event_vec[17] = entering && narrower;
  end

  // A TKEEP error is flagged the cycle after its beat was accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q         <= '0;
      tx_beat_valid_q <= 1'b0;
      tx_beat_chan_q  <= '0;
      tkeep_chan_q    <= '0;
      marker_lane_q   <= '0;
      drop_chan_q     <= '0;
      drop_second_q   <= 1'b0;
    end else begin
      event_q         <= event_vec;
      tx_beat_valid_q <= tx_beat_valid;
      tx_beat_chan_q  <= tx_beat_chan;
      tkeep_chan_q    <= tx_beat_chan_q;
      marker_lane_q   <= marker_lane;
      drop_chan_q     <= events.rec_drop_chan;
      drop_second_q   <= events.rec_drop && rec_drop_second;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Dropped records count up to two per cycle, every other counter one
  logic [Counters-1:0][1:0] count_add;

  always_comb begin
    for (int i = 0; i < Counters; i++) count_add[i] = 2'(event_q[i]);
    count_add[CntRecDrop] = 2'(event_q[CntRecDrop]) + 2'(drop_second_q);
  end

  for (genvar i = 0; i < Counters; i++) begin : g_count
    if (Traffic[i]) begin : g_wrap
      logic [CountW-1:0] value_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= '0;
        end else if (count_clear[i]) begin
          value_q <= CountW'(count_add[i]);
        end else if (event_q[i]) begin
          value_q <= value_q + CountW'(count_add[i]);
        end
      end

      assign count[i] = value_q;
    end else begin : g_saturate
      logic [SmallW-1:0] value_q;
      logic [  SmallW:0] value_sum;

      assign value_sum = {1'b0, value_q} + (SmallW + 1)'(count_add[i]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= '0;
        end else if (count_clear[i]) begin
          value_q <= SmallW'(count_add[i]);
        end else if (event_q[i]) begin
          value_q <= value_sum[SmallW] ? '1 : value_sum[SmallW-1:0];
        end
      end

      assign count[i] = CountW'(value_q);
    end
  end

  // ===========================================================================
  // Interrupt sources
  // ===========================================================================

  logic [Sources-1:0] source;
  logic [Sources-1:0] int_status_q;
  logic [Sources-1:0] int_status_d;
  logic               irq_q;

  assign source = {
    event_q[CntReplayLimit],
    event_q[CntDegrade],
    event_q[CntRetrain],
    event_q[CntLinkDown],
    event_q[CntLinkUp],
    event_q[CntTrainTimeout],
    event_q[CntTkeepErr],
    event_q[CntMarkerErr],
    event_q[CntRecDrop],
    event_q[CntSeqErr],
    event_q[CntCrcErr]
  };

  // A set from a source wins over a clear in the same cycle
  assign int_status_d = (int_status_q & ~int_clear) | source;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= int_status_d;
      irq_q        <= |(int_status_d & int_enable_next);
    end
  end

  assign int_status = int_status_q;
  assign irq        = irq_q;

  // ===========================================================================
  // Error log
  // ===========================================================================

  logic     [ErrKinds-1:0] errors;
  kind_t                   first_kind;
  logic     [     KindW:0] error_count;
  logic                    err_valid_q;
  kind_t                   err_kind_q;
  more_t                   err_more_q;
  logic                    err_chan_valid_q;
  mc_chan_t                err_chan_q;
  logic                    err_seq_valid_q;
  mc_seq_t                 err_seq_q;
  logic                    start_log;
  logic     [     MoreW:0] more_sum;

  assign errors = source[ErrKinds-1:0];

  always_comb begin
    first_kind  = '0;
    error_count = '0;
    for (int k = ErrKinds - 1; k >= 0; k--) begin
      if (errors[k]) first_kind = kind_t'(k);
    end
    for (int k = 0; k < ErrKinds; k++) begin
      error_count = error_count + (KindW + 1)'(errors[k]);
    end
    error_count = error_count + (KindW + 1)'(drop_second_q);
  end

  assign start_log = err_clear || !err_valid_q;
  assign more_sum  = {1'b0, err_more_q} + (MoreW + 1)'(error_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q      <= 1'b0;
      err_kind_q       <= '0;
      err_more_q       <= '0;
      err_chan_valid_q <= 1'b0;
      err_chan_q       <= '0;
      err_seq_valid_q  <= 1'b0;
      err_seq_q        <= '0;
    end else if (start_log) begin
      err_valid_q <= |errors;
      err_kind_q <= first_kind;
      err_more_q <= (|errors) ? more_t'(error_count) - more_t'(1) : '0;
      err_chan_valid_q <= (first_kind == kind_t'(SrcTkeepErr) && errors[SrcTkeepErr]) ||
          (first_kind == kind_t'(SrcMarkerErr) && errors[SrcMarkerErr]) ||
          (first_kind == kind_t'(SrcRecDrop) && errors[SrcRecDrop]);
      err_chan_q <= (first_kind == kind_t'(SrcTkeepErr)) ? tkeep_chan_q :
          (first_kind == kind_t'(SrcMarkerErr)) ? mc_chan_t'(marker_lane_q) :
          (first_kind == kind_t'(SrcRecDrop)) ? drop_chan_q : '0;
      err_seq_valid_q  <= (first_kind == kind_t'(SrcCrcErr) && errors[SrcCrcErr]) ||
          (first_kind == kind_t'(SrcSeqErr) && errors[SrcSeqErr]);
      err_seq_q        <= (first_kind == kind_t'(SrcCrcErr) || first_kind == kind_t'(SrcSeqErr)) &&
          (|errors) ? exp_seq : '0;
    end else begin
      err_more_q <= more_sum[MoreW] ? '1 : more_sum[MoreW-1:0];
    end
  end

  always_comb begin
    err_log            = '0;
    err_log[31]        = err_valid_q;
    err_log[26:24]     = err_kind_q;
    err_log[MoreW-1:0] = err_more_q;
    err_info           = '0;
    err_info[7:0]      = err_chan_q;
    err_info[8]        = err_chan_valid_q;
    err_info[25:16]    = err_seq_q;
    err_info[31]       = err_seq_valid_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The channel of a TKEEP error is taken from the beat of the cycle before
  assert property (@(posedge clk) disable iff (!rst_n) events.tkeep_err |-> tx_beat_valid_q);

  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status_q & $past(
      int_enable_next
  )));

  assert property (@(posedge clk) disable iff (!rst_n) err_more_q != '0 |-> err_valid_q);

endmodule
