// =============================================================================
// mc_csr.sv : APB4 registers, link statistics and interrupt
// =============================================================================

module mc_csr
  import mc_pkg::*;
#(
    // Every unit takes the configuration, this one needs none of it
    /* verilator lint_off UNUSEDPARAM */
    parameter mc_cfg_t CFG = CFG_A,
    /* verilator lint_on UNUSEDPARAM */
    parameter type ctrl_t = mc_ctrl_t,
    parameter type status_t = mc_status_t,
    parameter type event_t = mc_event_t,
    parameter type tbl_req_t = mc_tbl_req_t
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    // Bits 1:0 of the address and the protection type are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] paddr,
    input  logic [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    output ctrl_t   ctrl,
    input  status_t status,
    input  event_t  events,

    output tbl_req_t    tbl_req,
    input  logic [15:0] tbl_rdata_txbuf,
    input  logic [15:0] tbl_rdata_sched,
    input  logic [15:0] tbl_rdata_credgen
);

  // ===========================================================================
  // Register map (word offsets)
  // ===========================================================================

  localparam int unsigned Events = 16;
  localparam int unsigned WordW = 10;

  typedef logic [WordW-1:0] word_t;

  localparam word_t RegId = word_t'('h000 >> 2);
  localparam word_t RegVersion = word_t'('h004 >> 2);
  localparam word_t RegCtrl = word_t'('h008 >> 2);
  localparam word_t RegStatus = word_t'('h00C >> 2);
  localparam word_t RegLaneMap = word_t'('h010 >> 2);
  localparam word_t RegIntStatus = word_t'('h014 >> 2);
  localparam word_t RegIntEnable = word_t'('h018 >> 2);
  localparam word_t RegErrLog = word_t'('h01C >> 2);
  localparam word_t RegReplayTimer = word_t'('h020 >> 2);
  localparam word_t RegNakTimer = word_t'('h024 >> 2);
  localparam word_t RegReplayLimit = word_t'('h028 >> 2);
  localparam word_t RegTrainTimeout = word_t'('h02C >> 2);
  localparam word_t RegShareShift = word_t'('h030 >> 2);
  localparam word_t RegReleaseIdle = word_t'('h034 >> 2);
  localparam word_t RegReleaseFloor = word_t'('h038 >> 2);
  localparam word_t RegMarkerErrLimit = word_t'('h03C >> 2);
  localparam word_t RegCountBase = word_t'('h040 >> 2);
  localparam word_t RegChanSel = word_t'('h080 >> 2);
  localparam word_t RegChanResv = word_t'('h084 >> 2);
  localparam word_t RegChanCap = word_t'('h088 >> 2);
  localparam word_t RegChanQuantum = word_t'('h08C >> 2);
  localparam word_t RegChanQuota = word_t'('h090 >> 2);

  localparam logic [31:0] IdValue = 32'h4D43_3243;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // CRC, sequence, replay limit, retrain, record drop, marker, TKEEP, training
  localparam logic [Events-1:0] ErrorEvents = 16'h3F18;

  localparam int unsigned ErrValidBit = 31;
  localparam int unsigned ErrIndexW = 4;
  localparam int unsigned CtrlLinkEnBit = 0;
  localparam int unsigned CtrlRetrainBit = 1;

  localparam logic [15:0] MaskResv = 16'h0FFF;
  localparam logic [15:0] MaskCap = 16'h0FFF;
  localparam logic [15:0] MaskQuantum = 16'hFFFF;
  localparam logic [15:0] MaskQuota = 16'h03FF;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [15:0] merge_low(logic [15:0] old_value, logic [15:0] new_value,
                                            logic [1:0] strobe);
    return {
      strobe[1] ? new_value[15:8] : old_value[15:8], strobe[0] ? new_value[7:0] : old_value[7:0]
    };
  endfunction

  function automatic logic [15:0] table_mask(mc_tbl_e tbl);
    case (tbl)
      TBL_RESV:    return MaskResv;
      TBL_CAP:     return MaskCap;
      TBL_QUANTUM: return MaskQuantum;
      default:     return MaskQuota;
    endcase
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  typedef enum logic [1:0] {
    TBL_IDLE,
    TBL_READ,
    TBL_DATA
  } tbl_state_e;

  ctrl_t                      ctrl_q;
  logic       [   Events-1:0] int_status_q;
  logic       [   Events-1:0] int_enable_q;
  logic                       err_valid_q;
  logic       [ErrIndexW-1:0] err_index_q;
  logic       [         31:0] count_q      [Events];
  mc_chan_t                   chan_sel_q;
  logic       [   Events-1:0] event_q;

  // Transfer captured in the setup phase
  word_t                      word_q;
  logic                       write_q;
  logic       [         31:0] wdata_q;
  logic       [          3:0] strobe_q;
  logic                       apply_q;
  logic       [         31:0] prdata_q;
  logic                       pready_q;
  logic                       pslverr_q;
  logic                       irq_q;

  tbl_state_e                 tbl_state_q;
  tbl_req_t                   tbl_req_q;

  // ===========================================================================
  // Events by register index
  // ===========================================================================

  logic       [   Events-1:0] event_vec;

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
  end

  // Events come from every unit, so they are registered before use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= event_vec;
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic           setup;
  logic           start;
  word_t          word;
  logic           hit;
  logic           is_table;
  mc_tbl_e        table_sel;
  logic    [31:0] read_value;

  assign setup = psel && !penable;

  // A transfer whose setup phase fell inside reset starts from its access
  // phase, so a master that began right after reset is not left waiting.
  assign start = psel && !pready_q;
  assign word  = paddr[11:2];

  always_comb begin
    hit        = 1'b1;
    is_table   = 1'b0;
    table_sel  = TBL_RESV;
    read_value = '0;

    if (word >= RegCountBase && word < RegCountBase + word_t'(Events)) begin
      read_value = count_q[word[3:0]];
    end else begin
      case (word)
        RegId:             read_value = IdValue;
        RegVersion:        read_value = VersionValue;
        RegCtrl:           read_value = {31'b0, ctrl_q.link_enable};
        RegStatus: begin
          read_value = {
            8'b0,
            status.rx_lanes,
            status.tx_lanes,
            status.rx_width,
            status.tx_width,
            1'b0,
            status.state
          };
        end
        RegLaneMap:        read_value = {8'b0, status.rx_lane_map};
        RegIntStatus:      read_value = {16'b0, int_status_q};
        RegIntEnable:      read_value = {16'b0, int_enable_q};
        RegErrLog: begin
          read_value[ErrValidBit]   = err_valid_q;
          read_value[ErrIndexW-1:0] = err_index_q;
        end
        RegReplayTimer:    read_value = {16'b0, ctrl_q.replay_timer};
        RegNakTimer:       read_value = {16'b0, ctrl_q.nak_timer};
        RegReplayLimit:    read_value = {24'b0, ctrl_q.replay_limit};
        RegTrainTimeout:   read_value = {8'b0, ctrl_q.train_timeout};
        RegShareShift:     read_value = {28'b0, ctrl_q.share_shift};
        RegReleaseIdle:    read_value = {16'b0, ctrl_q.release_idle};
        RegReleaseFloor:   read_value = {20'b0, ctrl_q.release_floor};
        RegMarkerErrLimit: read_value = {24'b0, ctrl_q.marker_err_limit};
        RegChanSel:        read_value = {24'b0, chan_sel_q};
        RegChanResv: begin
          is_table  = 1'b1;
          table_sel = TBL_RESV;
        end
        RegChanCap: begin
          is_table  = 1'b1;
          table_sel = TBL_CAP;
        end
        RegChanQuantum: begin
          is_table  = 1'b1;
          table_sel = TBL_QUANTUM;
        end
        RegChanQuota: begin
          is_table  = 1'b1;
          table_sel = TBL_QUOTA;
        end
        default:           hit = 1'b0;
      endcase
    end
  end

  // ===========================================================================
  // APB transfer
  // ===========================================================================

  logic [15:0] tbl_rdata;
  logic [15:0] tbl_merged;
  logic        tbl_refused;
  logic        resv_blocked;

  always_comb begin
    case (tbl_req_q.tbl)
      TBL_RESV, TBL_CAP: tbl_rdata = tbl_rdata_credgen;
      TBL_QUANTUM:       tbl_rdata = tbl_rdata_sched;
      default:           tbl_rdata = tbl_rdata_txbuf;
    endcase
  end

  assign tbl_merged = merge_low(
      tbl_rdata, wdata_q[15:0], strobe_q[1:0]
  ) & table_mask(
      tbl_req_q.tbl
  );

  assign resv_blocked = status.state == LS_ACTIVE;
  assign tbl_refused = (tbl_req_q.tbl == TBL_RESV) && resv_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q      <= '0;
      write_q     <= 1'b0;
      wdata_q     <= '0;
      strobe_q    <= '0;
      apply_q     <= 1'b0;
      prdata_q    <= '0;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      tbl_state_q <= TBL_IDLE;
      tbl_req_q   <= '0;
    end else begin
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      apply_q      <= 1'b0;
      tbl_req_q.rd <= 1'b0;
      tbl_req_q.wr <= 1'b0;

      case (tbl_state_q)
        TBL_IDLE: begin
          if (start) begin
            word_q   <= word;
            write_q  <= pwrite;
            wdata_q  <= pwdata;
            strobe_q <= pstrb;
            prdata_q <= '0;

            // Table entries are always read first, so that a write can keep
            // the bytes its strobes leave out
            if (is_table) begin
              tbl_req_q.rd   <= 1'b1;
              tbl_req_q.tbl  <= table_sel;
              tbl_req_q.chan <= chan_sel_q;
              tbl_state_q    <= TBL_READ;
            end else begin
              pready_q  <= 1'b1;
              pslverr_q <= !hit;
              apply_q   <= hit && pwrite;
              if (!pwrite && hit) begin
                prdata_q <= read_value;
              end
            end
          end
        end

        TBL_READ: begin
          tbl_state_q <= TBL_DATA;
        end

        default: begin
          tbl_state_q <= TBL_IDLE;
          pready_q    <= 1'b1;
          if (!write_q) begin
            prdata_q <= {16'b0, tbl_rdata & table_mask(tbl_req_q.tbl)};
          end else if (tbl_refused) begin
            pslverr_q <= 1'b1;
          end else begin
            tbl_req_q.wr    <= 1'b1;
            tbl_req_q.wdata <= tbl_merged;
          end
        end
      endcase
    end
  end

  assign prdata  = prdata_q;
  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign tbl_req = tbl_req_q;

  // ===========================================================================
  // Register writes
  // ===========================================================================

  // A write lands at the end of the access cycle, the one with pready high
  logic [      31:0] current;
  logic [      31:0] merged;
  logic              write_ctrl;
  logic              clear_int;
  logic              clear_err;
  logic [Events-1:0] clear_count;

  always_comb begin
    case (word_q)
      RegCtrl:           current = {31'b0, ctrl_q.link_enable};
      RegIntEnable:      current = {16'b0, int_enable_q};
      RegReplayTimer:    current = {16'b0, ctrl_q.replay_timer};
      RegNakTimer:       current = {16'b0, ctrl_q.nak_timer};
      RegReplayLimit:    current = {24'b0, ctrl_q.replay_limit};
      RegTrainTimeout:   current = {8'b0, ctrl_q.train_timeout};
      RegShareShift:     current = {28'b0, ctrl_q.share_shift};
      RegReleaseIdle:    current = {16'b0, ctrl_q.release_idle};
      RegReleaseFloor:   current = {20'b0, ctrl_q.release_floor};
      RegMarkerErrLimit: current = {24'b0, ctrl_q.marker_err_limit};
      RegChanSel:        current = {24'b0, chan_sel_q};
      default:           current = '0;
    endcase
  end

  assign merged     = merge_bytes(current, wdata_q, strobe_q);
  assign write_ctrl = apply_q && (word_q == RegCtrl);
  assign clear_int  = apply_q && (word_q == RegIntStatus);
  assign clear_err  = apply_q && (word_q == RegErrLog);

  always_comb begin
    for (int i = 0; i < Events; i++) begin
      clear_count[i] = apply_q && (word_q == RegCountBase + word_t'(i));
    end
  end

  // Settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q.link_enable      <= 1'b1;
      ctrl_q.retrain_req      <= 1'b0;
      ctrl_q.replay_timer     <= DefReplayTimer;
      ctrl_q.nak_timer        <= DefNakTimer;
      ctrl_q.replay_limit     <= DefReplayLimit;
      ctrl_q.train_timeout    <= DefTrainTimeout;
      ctrl_q.share_shift      <= DefShareShift;
      ctrl_q.release_idle     <= DefReleaseIdle;
      ctrl_q.release_floor    <= DefReleaseFloor;
      ctrl_q.marker_err_limit <= DefMarkerErrLim;
      int_enable_q            <= '0;
      chan_sel_q              <= '0;
    end else begin
      ctrl_q.retrain_req <= write_ctrl && strobe_q[0] && wdata_q[CtrlRetrainBit];

      if (apply_q) begin
        case (word_q)
          RegCtrl:           ctrl_q.link_enable <= merged[CtrlLinkEnBit];
          RegIntEnable:      int_enable_q <= merged[Events-1:0];
          RegReplayTimer:    ctrl_q.replay_timer <= merged[15:0];
          RegNakTimer:       ctrl_q.nak_timer <= merged[15:0];
          RegReplayLimit:    ctrl_q.replay_limit <= merged[7:0];
          RegTrainTimeout:   ctrl_q.train_timeout <= merged[23:0];
          RegShareShift:     ctrl_q.share_shift <= merged[3:0];
          RegReleaseIdle:    ctrl_q.release_idle <= merged[15:0];
          RegReleaseFloor:   ctrl_q.release_floor <= merged[11:0];
          RegMarkerErrLimit: ctrl_q.marker_err_limit <= merged[7:0];
          RegChanSel:        chan_sel_q <= merged[7:0];
          default:           ;
        endcase
      end
    end
  end

  assign ctrl = ctrl_q;

  // ===========================================================================
  // Interrupt status, error log and counters
  // ===========================================================================

  logic [   Events-1:0] int_status_d;
  logic [   Events-1:0] error_hits;
  logic [ErrIndexW-1:0] first_error;

  logic [   Events-1:0] int_clear;
  logic [   Events-1:0] int_enable_d;

  // A set from an event wins over a clear in the same cycle
  assign int_clear    = clear_int ? merge_low('0, wdata_q[15:0], strobe_q[1:0]) : '0;
  assign int_status_d = (int_status_q & ~int_clear) | event_q;
  assign int_enable_d = (apply_q && word_q == RegIntEnable) ? merged[Events-1:0] : int_enable_q;

  assign error_hits = event_q & ErrorEvents;

  always_comb begin
    first_error = '0;
    for (int i = Events - 1; i >= 0; i--) begin
      if (error_hits[i]) begin
        first_error = ErrIndexW'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      err_valid_q  <= 1'b0;
      err_index_q  <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= int_status_d;
      irq_q        <= |(int_status_d & int_enable_d);

      if (clear_err || !err_valid_q) begin
        err_valid_q <= |error_hits;
        err_index_q <= first_error;
      end
    end
  end

  assign irq = irq_q;

  for (genvar i = 0; i < Events; i++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[i] <= '0;
      end else if (clear_count[i]) begin
        count_q[i] <= {31'b0, event_q[i]};
      end else if (event_q[i]) begin
        count_q[i] <= count_q[i] + 32'd1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  assert property (@(posedge clk) disable iff (!rst_n) setup |-> tbl_state_q == TBL_IDLE);

  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_req.rd && tbl_req.wr));

  // A reservation write is decided on the state of the cycle before it is issued
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_req.wr && tbl_req.tbl == TBL_RESV |-> !$past(
      resv_blocked
  ));

  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status_q & int_enable_q));

  assert property (@(posedge clk) disable iff (!rst_n) ctrl.retrain_req |-> $past(write_ctrl));

endmodule
