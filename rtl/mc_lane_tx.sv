// =============================================================================
// mc_lane_tx.sv : flit striping, markers and training words
// =============================================================================

module mc_lane_tx
  import mc_pkg::*;
  import mc_lane_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type flit_t = mc_flit_t
) (
    input logic clk,
    // The assertions' disable iff reads as a synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Control from training
    input  logic                                active,
    input  mc_width_e                           width,
    input  logic      [Lanes-1:0]               lane_en,
    input  logic      [Lanes-1:0][LaneIdxW-1:0] lane_slot,
    input  logic                                train_valid,
    input  logic      [Lanes-1:0][   LaneW-1:0] train_word,
    output logic                                train_take,

    // Flits from the framer
    input  logic  flit_valid,
    output logic  flit_ready,
    input  flit_t flit,

    // PHY transmit
    output logic [Lanes*LaneW-1:0] phy_tx_data,
    output logic                   phy_tx_valid,
    input  logic                   phy_tx_ready
);

  localparam int unsigned MarkW = $clog2(CFG.marker_interval + 1);
  localparam logic [MarkW-1:0] MarkLast = MarkW'(CFG.marker_interval - 1);

  typedef logic [Lanes-1:0][LaneW-1:0] column_t;

  // ===========================================================================
  // Word selection
  // ===========================================================================

  // Flit word carried by logical lane k in a given column of the flit
  function automatic logic [LaneIdxW-1:0] word_index(mc_width_e w, logic [PhaseW-1:0] phase,
                                                     logic [LaneIdxW-1:0] lane);
    case (w)
      W_X4:    word_index = {phase[0], lane[1:0]};
      W_X2:    word_index = {phase, lane[0]};
      default: word_index = lane;
    endcase
  endfunction

  logic                 data_mode;
  logic                 training;
  logic    [PhaseW-1:0] last;
  logic                 advance;
  logic    [PhaseW-1:0] phase;
  logic    [ MarkW-1:0] flit_count;
  logic                 marker_due;
  logic                 send_marker;
  logic                 send_hold;
  logic                 take_flit;
  logic                 flit_done;
  column_t              flit_words;
  column_t              hold_words;
  column_t              column;
  column_t              lanes_out;

  // A flit in progress at x4 or x2 is completed before training words start,
  // so that the receiver never sees a flit cut short by a retrain.
  assign data_mode   = active && (width != W_NONE);
  assign last        = last_phase(width);
  assign advance     = !phy_tx_valid || phy_tx_ready;
  assign send_marker = data_mode && marker_due && (phase == '0);
  assign send_hold   = phase != '0;
  assign training    = !active && !send_hold;
  assign flit_ready  = data_mode && !marker_due && (phase == '0) && advance;
  assign take_flit   = flit_ready && flit_valid;
  assign train_take  = training && advance;
  assign flit_words  = column_t'(flit);

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      if (send_marker) column[k] = make_marker(LaneIdxW'(k));
      else if (send_hold) column[k] = hold_words[word_index(width, phase, LaneIdxW'(k))];
      else column[k] = flit_words[word_index(width, phase, LaneIdxW'(k))];
    end
  end

  // Logical to physical lanes
  always_comb begin
    for (int p = 0; p < Lanes; p++) begin
      lanes_out[p] = lane_en[p] ? column[lane_slot[p]] : '0;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_tx_valid <= 1'b0;
    end else if (advance) begin
      if (training) phy_tx_valid <= train_valid;
      else phy_tx_valid <= send_marker || send_hold || take_flit;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (training) phy_tx_data <= train_word;
      else phy_tx_data <= lanes_out;
    end
    if (take_flit) hold_words <= flit_words;
  end

  // ===========================================================================
  // Flit phase and marker count
  // ===========================================================================

  assign flit_done = advance && ((take_flit && last == '0) || (send_hold && phase == last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase      <= '0;
      flit_count <= '0;
      marker_due <= 1'b0;
    end else begin
      if (advance && send_marker) marker_due <= 1'b0;

      if (advance && take_flit && last != '0) phase <= 2'd1;
      else if (advance && send_hold) phase <= (phase == last) ? '0 : phase + 2'd1;

      if (flit_done) begin
        if (flit_count == MarkLast) begin
          flit_count <= '0;
          marker_due <= 1'b1;
        end else begin
          flit_count <= flit_count + 1'b1;
        end
      end

      // Counting restarts at every activation
      if (!data_mode && !send_hold) begin
        phase      <= '0;
        flit_count <= '0;
        marker_due <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_hold_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_tx_valid && !phy_tx_ready |=> phy_tx_valid && $stable(
      phy_tx_data
  ));

  a_ready_active :
  assert property (@(posedge clk) disable iff (!rst_n) flit_ready |-> active);

  a_marker_stall :
  assert property (@(posedge clk) disable iff (!rst_n) marker_due |-> !flit_ready);

  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase <= last);

  a_width_stable :
  assert property (@(posedge clk) disable iff (!rst_n) active && $past(
      active
  ) |-> $stable(
      width
  ) && $stable(
      lane_en
  ) && $stable(
      lane_slot
  ));

endmodule
