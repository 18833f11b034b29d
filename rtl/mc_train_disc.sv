// =============================================================================
// mc_train_disc.sv : receive lane qualification, alignment and identification
// =============================================================================

module mc_train_disc
  import mc_pkg::*;
  import mc_lane_pkg::*;
(
    input logic clk,
    // The assertions' disable iff reads as a synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Control from the training state machine
    input logic restart,        // new round from lane qualification
    input logic release_lanes,  // no lane in use
    input logic advance,        // discovery steps may proceed
    input logic active,         // link active, lane numbers held

    // Receive lanes
    input  logic      [ Lanes-1:0][   LaneW-1:0] lane_word,
    input  logic      [ Lanes-1:0]               lane_valid,
    input  logic      [ Lanes-1:0]               lane_train,
    input  logic      [ Lanes-1:0]               lane_lock,
    output logic                                 align_start,
    output logic      [CountW-1:0]               align_count,
    output logic      [ Lanes-1:0]               lanes_used,
    input  logic                                 aligned,
    input  logic                                 align_err,
    output mc_width_e                            rx_width,
    output logic      [ Lanes-1:0][LaneIdxW-1:0] lane_phys,

    // Results
    output logic             done,         // lanes identified in this round
    output logic             found,        // identification succeeds this cycle
    output logic [Lanes-1:0] rx_good,      // physical lanes received in this round
    output logic [Lanes-1:0] rx_peer_set,  // peer transmit lanes received
    output logic             lane_lost,
    output logic             lock_ok
);

  // ===========================================================================
  // Timers and thresholds
  // ===========================================================================

  localparam int unsigned GoodRun = 16;  // training words that qualify a lane
  localparam int unsigned SettleCycles = 64;  // stable lane set before alignment
  localparam int unsigned AlignAhead = 32;  // columns between observed and target word
  localparam int unsigned AlignWait = 256;  // cycles allowed for alignment

  localparam int unsigned RunW = $clog2(GoodRun + 1);
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  localparam int unsigned WaitW = $clog2(AlignWait + 1);

  typedef enum logic [1:0] {
    D_QUALIFY = 2'd0,
    D_ALIGN   = 2'd1,
    D_IDENT   = 2'd2,
    D_DONE    = 2'd3
  } disc_step_e;

  disc_step_e                             step;
  logic       [  Lanes-1:0][    RunW-1:0] good_run;
  logic       [  Lanes-1:0]               good;
  logic       [  Lanes-1:0]               good_prev;
  logic       [SettleW-1:0]               settle;
  logic       [  WaitW-1:0]               align_wait;
  logic       [  Lanes-1:0][LaneIdxW-1:0] rx_tx_lane;

  // ===========================================================================
  // Identification of the lanes in use
  // ===========================================================================

  logic       [  Lanes-1:0]               ident_set;
  mc_width_e                              ident_width;
  logic       [  Lanes-1:0][LaneIdxW-1:0] ident_phys;
  logic       [  Lanes-1:0]               ident_used;
  logic       [  Lanes-1:0][LaneIdxW-1:0] tx_of_slot;
  logic                                   ident_ok;

  always_comb begin
    int unsigned k;
    ident_set = '0;
    for (int r = 0; r < Lanes; r++) begin
      if (lanes_used[r]) ident_set[rx_tx_lane[r]] = 1'b1;
    end
    ident_width = width_of(ident_set);

    k           = 0;
    tx_of_slot  = '0;
    for (int t = 0; t < Lanes; t++) begin
      if (ident_set[t]) begin
        tx_of_slot[k[LaneIdxW-1:0]] = LaneIdxW'(t);
        k++;
      end
    end

    ident_phys = '0;
    ident_used = '0;
    for (int s = 0; s < Lanes; s++) begin
      for (int r = 0; r < Lanes; r++) begin
        if (lanes_used[r] && rx_tx_lane[r] == tx_of_slot[s]) ident_phys[s] = LaneIdxW'(r);
      end
      if (s < int'(width_words(ident_width))) ident_used[ident_phys[s]] = 1'b1;
    end
  end

  assign ident_ok = (lane_count(ident_set) == lane_count(lanes_used)) && (ident_width != W_NONE);

  // ===========================================================================
  // Lane qualification
  // ===========================================================================

  logic [LaneIdxW-1:0] first_good;
  logic [Lanes-1:0][LaneIdxW-1:0] word_lane;
  logic [Lanes-1:0][CountW-1:0] word_count;

  // Lane and count fields of each received word
  always_comb begin
    for (int r = 0; r < Lanes; r++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      mc_train_word_t fields;
      /* verilator lint_on UNUSEDSIGNAL */
      fields        = lane_word[r];
      word_lane[r]  = fields.lane;
      word_count[r] = fields.count;
    end
  end

  always_comb begin
    for (int r = 0; r < Lanes; r++) good[r] = good_run[r] == RunW'(GoodRun);
    first_good = '0;
    for (int r = Lanes - 1; r >= 0; r--) begin
      if (good[r]) first_good = LaneIdxW'(r);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_run   <= '0;
      rx_tx_lane <= '0;
    end else begin
      for (int r = 0; r < Lanes; r++) begin
        if (!lane_lock[r]) good_run[r] <= '0;
        else if (lane_valid[r]) begin
          if (!lane_train[r]) good_run[r] <= '0;
          else if (!good[r]) good_run[r] <= good_run[r] + 1'b1;
        end
        if (lane_train[r] && !active) rx_tx_lane[r] <= word_lane[r];
      end
    end
  end

  assign lane_lost = (lanes_used & ~lane_lock) != '0;
  assign lock_ok = lane_count(lane_lock) >= CountLanesW'(MinLanes);

  // ===========================================================================
  // Discovery steps
  // ===========================================================================

  assign done = step == D_DONE;
  assign found = advance && step == D_IDENT && ident_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step        <= D_QUALIFY;
      good_prev   <= '0;
      settle      <= '0;
      align_wait  <= '0;
      align_start <= 1'b0;
      align_count <= '0;
      lanes_used  <= '0;
      rx_good     <= '0;
      rx_peer_set <= '0;
      rx_width    <= W_NONE;
      lane_phys   <= '0;
    end else begin
      align_start <= 1'b0;

      if (restart) begin
        step       <= D_QUALIFY;
        lanes_used <= '0;
      end else if (release_lanes) begin
        lanes_used <= '0;
      end else if (advance) begin
        case (step)
          D_QUALIFY: begin
            good_prev <= good;
            if (good != good_prev || lane_count(good) < CountLanesW'(MinLanes)) settle <= '0;
            else if (settle != SettleW'(SettleCycles)) settle <= settle + 1'b1;
            else if (lane_train[first_good]) begin
              align_start <= 1'b1;
              align_count <= word_count[first_good] + CountW'(AlignAhead);
              lanes_used  <= good;
              align_wait  <= '0;
              step        <= D_ALIGN;
            end
          end
          D_ALIGN: begin
            align_wait <= align_wait + 1'b1;
            if (align_err || align_wait == WaitW'(AlignWait)) begin
              settle     <= '0;
              step       <= D_QUALIFY;
              lanes_used <= '0;
            end else if (align_wait != '0 && aligned) begin
              step <= D_IDENT;
            end
          end
          D_IDENT: begin
            // Two lanes naming one transmit lane cannot be mapped
            if (!ident_ok) begin
              settle     <= '0;
              step       <= D_QUALIFY;
              lanes_used <= '0;
            end else begin
              rx_good     <= lanes_used;
              rx_peer_set <= ident_set;
              rx_width    <= ident_width;
              lane_phys   <= ident_phys;
              lanes_used  <= ident_used;
              step        <= D_DONE;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_control_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({restart, release_lanes, advance}));

  a_align_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) align_start |=> !align_start);

  a_found_once :
  assert property (@(posedge clk) disable iff (!rst_n) found |=> done);

endmodule
