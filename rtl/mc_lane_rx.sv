// =============================================================================
// mc_lane_rx.sv : deskew, lane mapping, marker removal and reassembly
// =============================================================================

module mc_lane_rx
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

    // PHY receive
    input logic [Lanes*LaneW-1:0] phy_rx_data,
    input logic [      Lanes-1:0] phy_rx_valid,
    input logic [      Lanes-1:0] phy_rx_lock,

    // Registered lane view for training
    output logic [Lanes-1:0][LaneW-1:0] lane_word,
    output logic [Lanes-1:0]            lane_valid,
    output logic [Lanes-1:0]            lane_train,
    output logic [Lanes-1:0]            lane_lock,

    // Alignment and lane map
    input  logic                                 align_start,
    input  logic      [CountW-1:0]               align_count,
    input  logic      [ Lanes-1:0]               lanes_used,
    output logic                                 aligned,
    output logic                                 align_err,
    input  mc_width_e                            width,
    input  logic      [ Lanes-1:0][LaneIdxW-1:0] lane_phys,

    // Flit stream
    input  logic                 flit_en,
    input  logic  [         7:0] marker_err_limit,
    output logic                 stream,
    output logic                 train_col,
    output logic  [   LaneW-1:0] train_slot_word,
    output logic                 marker_err_evt,
    output logic  [LaneIdxW-1:0] marker_err_lane,
    output logic                 marker_fail,
    output logic                 rx_flit_valid,
    output flit_t                rx_flit
);

  localparam int unsigned MarkW = $clog2(CFG.marker_interval + 1);
  localparam logic [MarkW-1:0] MarkCount = MarkW'(CFG.marker_interval);

  // Deskew entry: word plus its classification, decoded at write time
  typedef struct packed {
    logic             is_train;
    logic             is_marker;
    logic [LaneW-1:0] data;
  } entry_t;

  // ===========================================================================
  // Input registers
  // ===========================================================================

  logic [Lanes-1:0][LaneW-1:0] in_data;
  logic [Lanes-1:0]            in_valid;
  logic [Lanes-1:0]            in_lock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= '0;
      in_lock  <= '0;
    end else begin
      in_valid <= phy_rx_valid & phy_rx_lock;
      in_lock  <= phy_rx_lock;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= phy_rx_data;
  end

  // Lane decode, only the count field is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t [Lanes-1:0]             in_entry;
  logic   [Lanes-1:0][CountW-1:0] in_count;

  always_comb begin
    for (int p = 0; p < Lanes; p++) begin
      mc_train_word_t fields;
      fields                = in_data[p];
      in_entry[p].is_train  = is_train_word(in_data[p]);
      in_entry[p].is_marker = is_marker_word(in_data[p]);
      in_entry[p].data      = in_data[p];
      in_count[p]           = fields.count;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int p = 0; p < Lanes; p++) begin
      lane_train[p] = in_valid[p] && in_entry[p].is_train;
    end
  end

  assign lane_word  = in_data;
  assign lane_valid = in_valid;
  assign lane_lock  = in_lock;

  // ===========================================================================
  // Deskew FIFOs
  // ===========================================================================

  // A lane starts writing at the training word numbered align_count, so the
  // lanes line up at their FIFO heads without any later pointer adjustment.

  logic   [Lanes-1:0] started;
  logic   [Lanes-1:0] hunt_hit;
  logic   [Lanes-1:0] wr_en;
  logic   [Lanes-1:0] rd_en;
  logic   [Lanes-1:0] clear;
  logic   [Lanes-1:0] nonempty;
  logic   [Lanes-1:0] full;
  logic   [Lanes-1:0] overflow;
  logic               col_go;
  entry_t [Lanes-1:0] head;

  always_comb begin
    for (int p = 0; p < Lanes; p++) begin
      hunt_hit[p] = lanes_used[p] && !started[p] && in_valid[p] && lane_train[p] &&
          (in_count[p] == align_count);
      wr_en[p] = in_valid[p] && lanes_used[p] && !align_start && (started[p] || hunt_hit[p]);
      overflow[p] = wr_en[p] && full[p];
      clear[p] = align_start || !lanes_used[p];
    end
  end

  assign aligned = (lanes_used != '0) && ((started | ~lanes_used) == '1);
  assign col_go  = aligned && ((nonempty | ~lanes_used) == '1);
  assign rd_en   = col_go ? lanes_used : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started   <= '0;
      align_err <= 1'b0;
    end else begin
      align_err <= |overflow;
      for (int p = 0; p < Lanes; p++) begin
        if (clear[p]) started[p] <= 1'b0;
        else if (hunt_hit[p]) started[p] <= 1'b1;
      end
    end
  end

  for (genvar p = 0; p < Lanes; p++) begin : g_deskew
    mc_lane_rx_deskew #(
        .CFG    (CFG),
        .entry_t(entry_t)
    ) u_deskew (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear[p]),
        .push      (wr_en[p]),
        .push_entry(in_entry[p]),
        .full      (full[p]),
        .pop       (rd_en[p]),
        .nonempty  (nonempty[p]),
        .head      (head[p])
    );
  end

  // ===========================================================================
  // Lane crossbar and column classification
  // ===========================================================================

  entry_t [   Lanes-1:0] column;
  logic   [   Lanes-1:0] slot_on;
  logic   [   Lanes-1:0] col_train;
  logic   [   Lanes-1:0] marker_good;
  logic   [   Lanes-1:0] marker_bad;
  logic   [LaneIdxW-1:0] marker_bad_phys;
  logic   [  PhaseW-1:0] phase;
  logic   [   MarkW-1:0] flit_count;
  logic                  marker_slot;
  logic                  train_slot;
  logic                  data_col;
  logic                  lead_train;

  // Only the lane field of a marker is read here
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      mc_train_word_t fields;
      column[k]      = head[lane_phys[k]];
      fields         = column[k].data;
      slot_on[k]     = k < width_words(width);
      col_train[k]   = column[k].is_train;
      marker_good[k] = column[k].is_marker && (fields.lane == LaneIdxW'(k));
      marker_bad[k]  = slot_on[k] && !marker_good[k];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Physical lane of the lowest failing logical lane
  always_comb begin
    marker_bad_phys = '0;
    for (int k = Lanes - 1; k >= 0; k--) begin
      if (marker_bad[k]) marker_bad_phys = lane_phys[k];
    end
  end

  // Training is recognised only at the first column of a flit slot, which
  // holds the link header on logical lane 0.
  assign marker_slot = stream && (phase == '0) && (flit_count == MarkCount);
  assign train_slot = (phase == '0) && (slot_on != '0) && ((~slot_on | col_train) == '1);
  assign data_col    = flit_en && col_go && !marker_slot && !train_slot && (slot_on != '0) &&
      (stream || !lead_train);

  // A closed stream opens only on a header that is not FT_TRAIN. A damaged
  // training column would otherwise open it early and shift the marker count.
  assign lead_train = column[0].data[3:0] == FT_TRAIN;

  // ===========================================================================
  // Stream state and reassembly
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream         <= 1'b0;
      phase          <= '0;
      flit_count     <= '0;
      train_col      <= 1'b0;
      marker_err_evt <= 1'b0;
      rx_flit_valid  <= 1'b0;
    end else begin
      train_col      <= flit_en && col_go && !marker_slot && train_slot;
      marker_err_evt <= flit_en && col_go && marker_slot && (marker_bad != '0);
      rx_flit_valid  <= data_col && (phase == last_phase(width));

      if (!flit_en) begin
        stream     <= 1'b0;
        phase      <= '0;
        flit_count <= '0;
      end else if (col_go) begin
        if (marker_slot) begin
          flit_count <= '0;
        end else if (train_slot) begin
          stream     <= 1'b0;
          flit_count <= '0;
        end else if (data_col) begin
          stream <= 1'b1;
          if (phase == last_phase(width)) begin
            phase      <= '0;
            flit_count <= flit_count + 1'b1;
          end else begin
            phase <= phase + 2'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) marker_err_lane <= '0;
    else if (flit_en && col_go && marker_slot && (marker_bad != '0))
      marker_err_lane <= marker_bad_phys;
  end

  // Logical lane 0 of a training slot carries the peer's message
  always_ff @(posedge clk) begin
    if (flit_en && col_go && !marker_slot && train_slot) train_slot_word <= column[0].data;
  end

  // Flit word j comes from logical lane j mod W in column j div W
  always_ff @(posedge clk) begin
    for (int j = 0; j < Lanes; j++) begin
      logic [LaneIdxW-1:0] index;
      index = LaneIdxW'(j);
      case (width)
        W_X4: begin
          if (data_col && phase == PhaseW'(index[2])) begin
            rx_flit[j*LaneW+:LaneW] <= column[index[1:0]].data;
          end
        end
        W_X2: begin
          if (data_col && phase == index[2:1]) begin
            rx_flit[j*LaneW+:LaneW] <= column[index[0]].data;
          end
        end
        default: begin
          if (data_col) rx_flit[j*LaneW+:LaneW] <= column[j].data;
        end
      endcase
    end
  end

  // ===========================================================================
  // Marker error counts
  // ===========================================================================

  // Each logical lane counts consecutive bad markers, and a good marker
  // clears the count. A limit of zero disables the retrain request.

  logic [Lanes-1:0][7:0] err_count;
  logic [Lanes-1:0]      err_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_count <= '0;
    end else begin
      for (int k = 0; k < Lanes; k++) begin
        if (!flit_en || !slot_on[k]) err_count[k] <= '0;
        else if (col_go && marker_slot) begin
          if (marker_good[k]) err_count[k] <= '0;
          else if (err_count[k] != '1) err_count[k] <= err_count[k] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      err_high[k] = err_count[k] >= marker_err_limit;
    end
  end

  assign marker_fail = (marker_err_limit != '0) && (err_high != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_read_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) ((rd_en & ~nonempty) == '0));

  a_flit_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit_valid |-> $past(flit_en));

  a_width_stable :
  assert property (@(posedge clk) disable iff (!rst_n) flit_en && $past(
      flit_en
  ) |-> $stable(
      width
  ) && $stable(
      lane_phys
  ));

  a_marker_lane_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_err_evt |-> lanes_used[marker_err_lane]);

  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) flit_en |-> phase <= last_phase(width));

endmodule
