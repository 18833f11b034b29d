// =============================================================================
// mc_csr.sv : APB4 registers, statistics and interrupt
// =============================================================================

module mc_csr
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter mc_half_e HALF = HALF_BOTH,
    parameter type ctrl_t = mc_ctrl_t,
    parameter type status_t = mc_status_t,
    parameter type event_t = mc_event_t,
    parameter type tbl_req_t = mc_tbl_req_t,
    parameter type beat_t = mc_stat_beat_t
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
    input  logic    rec_drop_second,
    input  mc_seq_t exp_seq,
    input  logic [2:0] marker_lane,
    input  beat_t   tx_beat,
    input  beat_t   rx_beat,

    output tbl_req_t    tbl_req,
    input  logic [15:0] tbl_rdata_txbuf,
    input  logic [15:0] tbl_rdata_sched,
    input  logic [15:0] tbl_rdata_credgen
);

  // ===========================================================================
  // Register map (word offsets)
  // ===========================================================================

  localparam int unsigned Counters = 18;
  localparam int unsigned Sources = 11;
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
  localparam word_t RegErrInfo = word_t'('h094 >> 2);
  localparam word_t RegCountHi = word_t'('h098 >> 2);
  localparam word_t RegTxShareShift = word_t'('h09C >> 2);
  localparam word_t RegCountExt = word_t'('h0A0 >> 2);
  localparam word_t RegStatSel = word_t'('h0C0 >> 2);
  localparam word_t RegStatLo = word_t'('h0C4 >> 2);
  localparam word_t RegStatHi = word_t'('h0C8 >> 2);
  localparam word_t RegStatClear = word_t'('h0CC >> 2);

  localparam logic [31:0] IdValue = 32'h4D43_3243;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // Counters of one build B half. COUNT[3] is in both, because mc_top_tx
  // counts its dropped sideband frames there.
  localparam logic [Counters-1:0] TxCounters = 18'h011CB;
  localparam logic [Counters-1:0] RxCounters = 18'h10C3C;
  localparam logic HasTx = HALF != HALF_RX;
  localparam logic HasRx = HALF != HALF_TX;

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
      TBL_RESV:    table_mask = MaskResv;
      TBL_CAP:     table_mask = MaskCap;
      TBL_QUANTUM: table_mask = MaskQuantum;
      default:     table_mask = MaskQuota;
    endcase
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  typedef enum logic [1:0] {
    TBL_IDLE,
    TBL_READ,
    TBL_DATA,
    TBL_STAT
  } tbl_state_e;

  ctrl_t                      ctrl_q;
  logic         [Sources-1:0] int_status;
  logic         [Sources-1:0] int_enable_q;
  logic         [       31:0] err_log;
  logic         [       31:0] err_info;
  logic         [       47:0] count          [Counters];
  logic         [       15:0] count_hi_q;
  mc_chan_t                   chan_sel_q;
  mc_stat_req_t               stat_sel_q;
  logic                       stat_req_q;
  logic         [       31:0] stat_hi_q;
  mc_stat_clr_t               stat_clr_q;
  logic         [       31:0] stat_sel_word;
  logic                       stat_rsp_valid;
  logic         [       63:0] stat_rsp_value;

  // Transfer captured in the setup phase
  word_t                      word_q;
  logic                       write_q;
  logic         [       31:0] wdata_q;
  logic         [        3:0] strobe_q;
  logic                       apply_q;
  logic         [       31:0] prdata_q;
  logic                       pready_q;
  logic                       pslverr_q;

  tbl_state_e                 tbl_state_q;
  tbl_req_t                   tbl_req_q;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic                       setup;
  logic                       start;
  word_t                      word;
  logic                       hit;
  logic                       is_table;
  logic                       is_stat;
  logic                       is_count;
  logic         [        4:0] count_index;
  mc_tbl_e                    table_sel;
  logic         [       31:0] read_value;

  assign setup = psel && !penable;

  // A transfer whose setup phase fell inside reset starts from its access
  // phase, so a master that began right after reset is not left waiting.
  assign start = psel && !pready_q;
  assign word  = paddr[11:2];

  always_comb begin
    hit         = 1'b1;
    is_table    = 1'b0;
    is_stat     = 1'b0;
    table_sel   = TBL_RESV;
    read_value  = '0;
    is_count    = 1'b0;
    count_index = {1'b0, word[3:0]};
    if (word >= RegCountBase && word < RegCountBase + word_t'(16)) begin
      is_count = 1'b1;
    end else if (word == RegCountExt || word == RegCountExt + word_t'(1)) begin
      is_count    = 1'b1;
      count_index = {4'b1000, word[0]};
    end

    if (is_count) begin
      read_value = count[count_index][31:0];
      hit        = count_present(count_index);
    end else begin
      case (word)
        RegId:             read_value = IdValue;
        RegVersion:        read_value = VersionValue;
        RegCtrl:           read_value = {31'b0, ctrl_q.link_enable};
        RegStatus: begin
          read_value = {
            8'b0,
            HasRx ? status.rx_lanes : 8'b0,
            HasTx ? status.tx_lanes : 8'b0,
            HasRx ? status.rx_width : W_NONE,
            HasTx ? status.tx_width : W_NONE,
            1'b0,
            status.state
          };
        end
        RegLaneMap:        read_value = HasRx ? {8'b0, status.rx_lane_map} : '0;
        RegIntStatus:      read_value = 32'(int_status);
        RegIntEnable:      read_value = 32'(int_enable_q);
        RegErrLog:         read_value = err_log;
        RegErrInfo:        read_value = err_info;
        RegCountHi:        read_value = {16'b0, count_hi_q};
        RegReplayTimer:    read_value = {16'b0, ctrl_q.replay_timer};
        RegNakTimer:       read_value = {16'b0, ctrl_q.nak_timer};
        RegReplayLimit:    read_value = {24'b0, ctrl_q.replay_limit};
        RegTrainTimeout:   read_value = {8'b0, ctrl_q.train_timeout};
        RegShareShift:     read_value = {28'b0, ctrl_q.share_shift};
        RegTxShareShift:   read_value = {28'b0, ctrl_q.tx_share_shift};
        RegReleaseIdle:    read_value = {16'b0, ctrl_q.release_idle};
        RegReleaseFloor:   read_value = {20'b0, ctrl_q.release_floor};
        RegMarkerErrLimit: read_value = {24'b0, ctrl_q.marker_err_limit};
        RegChanSel:        read_value = {24'b0, chan_sel_q};
        RegStatSel:        read_value = stat_sel_word;
        RegStatHi:         read_value = stat_hi_q;
        RegStatClear:      ;
        RegStatLo: begin
          is_stat = 1'b1;
          hit     = stat_present(stat_sel_q.counter);
        end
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
      hit      = hit && word_present(word);
      is_table = is_table && hit;
      is_stat  = is_stat && hit;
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
      stat_req_q  <= 1'b0;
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
            end else if (is_stat && !pwrite) begin
              stat_req_q  <= 1'b1;
              tbl_state_q <= TBL_STAT;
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

        TBL_STAT: ;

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
      if (tbl_state_q == TBL_STAT && stat_rsp_valid) begin
        tbl_state_q <= TBL_IDLE;
        stat_req_q  <= 1'b0;
        pready_q    <= 1'b1;
        prdata_q    <= stat_rsp_value[31:0];
      end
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
  logic [        31:0] current;
  logic [        31:0] merged;
  logic                write_ctrl;
  logic                clear_int;
  logic                clear_err;
  logic [Counters-1:0] clear_count;

  always_comb begin
    case (word_q)
      RegCtrl:           current = {31'b0, ctrl_q.link_enable};
      RegIntEnable:      current = 32'(int_enable_q);
      RegReplayTimer:    current = {16'b0, ctrl_q.replay_timer};
      RegNakTimer:       current = {16'b0, ctrl_q.nak_timer};
      RegReplayLimit:    current = {24'b0, ctrl_q.replay_limit};
      RegTrainTimeout:   current = {8'b0, ctrl_q.train_timeout};
      RegShareShift:     current = {28'b0, ctrl_q.share_shift};
      RegTxShareShift:   current = {28'b0, ctrl_q.tx_share_shift};
      RegReleaseIdle:    current = {16'b0, ctrl_q.release_idle};
      RegReleaseFloor:   current = {20'b0, ctrl_q.release_floor};
      RegMarkerErrLimit: current = {24'b0, ctrl_q.marker_err_limit};
      RegChanSel:        current = {24'b0, chan_sel_q};
      RegStatSel:        current = stat_sel_word;
      default:           current = '0;
    endcase
  end

  assign merged     = merge_bytes(current, wdata_q, strobe_q);
  assign write_ctrl = apply_q && (word_q == RegCtrl);
  assign clear_int  = apply_q && (word_q == RegIntStatus);
  assign clear_err  = apply_q && (word_q == RegErrLog);

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      clear_count[i] = apply_q && (word_q == RegCountBase + word_t'(i));
    end
    clear_count[16] = apply_q && (word_q == RegCountExt);
    clear_count[17] = apply_q && (word_q == RegCountExt + word_t'(1));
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
      ctrl_q.tx_share_shift   <= DefTxShareShift;
      ctrl_q.release_idle     <= DefReleaseIdle;
      ctrl_q.release_floor    <= DefReleaseFloor;
      ctrl_q.marker_err_limit <= DefMarkerErrLim;
      int_enable_q            <= '0;
      chan_sel_q              <= '0;
      stat_sel_q              <= '0;
    end else begin
      ctrl_q.retrain_req <= write_ctrl && strobe_q[0] && wdata_q[CtrlRetrainBit];

      if (apply_q) begin
        case (word_q)
          RegCtrl:           ctrl_q.link_enable <= merged[CtrlLinkEnBit];
          RegIntEnable:      int_enable_q <= merged[Sources-1:0];
          RegReplayTimer:    ctrl_q.replay_timer <= merged[15:0];
          RegNakTimer:       ctrl_q.nak_timer <= merged[15:0];
          RegReplayLimit:    ctrl_q.replay_limit <= merged[7:0];
          RegTrainTimeout:   ctrl_q.train_timeout <= merged[23:0];
          RegShareShift:     ctrl_q.share_shift <= merged[3:0];
          RegTxShareShift:   ctrl_q.tx_share_shift <= merged[3:0];
          RegReleaseIdle:    ctrl_q.release_idle <= merged[15:0];
          RegReleaseFloor:   ctrl_q.release_floor <= merged[11:0];
          RegMarkerErrLimit: ctrl_q.marker_err_limit <= merged[7:0];
          RegChanSel:        chan_sel_q <= merged[7:0];
          RegStatSel: begin
            stat_sel_q.chan    <= merged[7:0];
            stat_sel_q.counter <= mc_stat_e'(merged[10:8]);
            stat_sel_q.clear   <= merged[16];
          end
          default:           ;
        endcase
      end
    end
  end

  assign ctrl = ctrl_q;

  // ===========================================================================
  // Link counters, error log and interrupt
  // ===========================================================================

  logic [Sources-1:0] int_clear;
  logic [Sources-1:0] int_enable_d;

  assign int_clear    = clear_int ? Sources'(merge_low('0, wdata_q[15:0], strobe_q[1:0])) : '0;
  assign int_enable_d = (apply_q && word_q == RegIntEnable) ? merged[Sources-1:0] : int_enable_q;

  mc_csr_events #(
      .HALF    (HALF),
      .status_t(status_t),
      .event_t (event_t)
  ) u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .events         (events),
      .rec_drop_second(rec_drop_second),
      .status         (status),
      .exp_seq        (exp_seq),
      .marker_lane    (marker_lane),
      .tx_beat_valid  (tx_beat.valid),
      .tx_beat_chan   (tx_beat.chan),
      .count_clear    (clear_count),
      .int_clear      (int_clear),
      .int_enable_next(int_enable_d),
      .err_clear      (clear_err),
      .count          (count),
      .int_status     (int_status),
      .err_log        (err_log),
      .err_info       (err_info),
      .irq            (irq)
  );

  // High half of a link counter, captured with its low half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_hi_q <= '0;
    end else if (start && tbl_state_q == TBL_IDLE && !pwrite && is_count && hit) begin
      count_hi_q <= count[count_index][47:32];
    end
  end

  // ===========================================================================
  // Channel statistics
  // ===========================================================================

  assign stat_sel_word = {15'b0, stat_sel_q.clear, 5'b0, stat_sel_q.counter, stat_sel_q.chan};

  // A clear is passed on a cycle after its write, so that it meets the beats
  // accepted two cycles before the access cycle in the small counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_clr_q <= '0;
      stat_hi_q  <= '0;
    end else begin
      stat_clr_q.valid <= apply_q && word_q == RegStatClear;
      stat_clr_q.all   <= wdata_q[8];
      stat_clr_q.chan  <= wdata_q[7:0];
      if (tbl_state_q == TBL_STAT && stat_rsp_valid) begin
        stat_hi_q <= stat_rsp_value[63:32];
      end
    end
  end

  mc_stats #(
      .CFG (CFG),
      .HALF(HALF)
  ) u_stats (
      .clk      (clk),
      .rst_n    (rst_n),
      .tx_beat  (tx_beat),
      .rx_beat  (rx_beat),
      .req_valid(stat_req_q),
      .req      (stat_sel_q),
      .rsp_valid(stat_rsp_valid),
      .rsp_value(stat_rsp_value),
      .clr      (stat_clr_q)
  );

  // ===========================================================================
  // Registers of one build B half
  // ===========================================================================

  function automatic logic count_present(logic [4:0] index);
    return (!TxCounters[index] && !RxCounters[index]) || (HasTx && TxCounters[index]) ||
        (HasRx && RxCounters[index]);
  endfunction

  function automatic logic stat_present(logic [2:0] counter);
    case (counter)
      STAT_TX_PACKETS, STAT_TX_BYTES:                 stat_present = HasTx;
      STAT_RX_PACKETS, STAT_RX_BYTES, STAT_RX_ABORTS: stat_present = HasRx;
      default:                                        stat_present = 1'b0;
    endcase
  endfunction

  // Settings of the other half are unmapped
  function automatic logic word_present(word_t index);
    case (index)
      RegReplayTimer, RegReplayLimit, RegReleaseIdle, RegReleaseFloor, RegChanQuantum, RegChanQuota,
          RegTxShareShift:
      word_present = HasTx;
      RegNakTimer, RegShareShift, RegMarkerErrLimit, RegChanResv, RegChanCap: word_present = HasRx;
      default: word_present = 1'b1;
    endcase
  endfunction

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

  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable_q));

  // The channel selection is held while a counter read is open
  assert property (@(posedge clk) disable iff (!rst_n) stat_req_q |=> $stable(stat_sel_q));

  assert property (@(posedge clk) disable iff (!rst_n) ctrl.retrain_req |-> $past(write_ctrl));

endmodule
