// =============================================================================
// tb_csr.sv : register block against a cycle model of the register map
// =============================================================================

module tb_csr;

  import mc_pkg::*;

  localparam int Events = 18;
  localparam int Sources = 11;
  localparam int Chans = 256;
  localparam int StatCounters = 5;
  localparam int StatReadLag = 6;   // a read done in cycle P counts beats up to P-6
  localparam int StatClearLag = 2;  // a clear written in cycle A drops beats up to A-2
  localparam int StatChans = 4;     // channels that carry beats
  localparam int Tables = 4;
  localparam int TableWaits = 2;
  localparam int RandomTransfers = 3000;

  localparam logic [31:0] ExpId = 32'h4D43_3243;
  localparam logic [31:0] ExpVersion = 32'h0001_0000;
  localparam logic [Events-1:0] Traffic = 18'h10007;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic               clk;
  logic               rst_n;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [11:0] paddr;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;
  logic               irq;
  mc_ctrl_t           ctrl;
  mc_status_t         status;
  mc_event_t          events;
  logic               rec_drop_second;
  mc_tbl_req_t        tbl_req;
  mc_seq_t            exp_seq;
  logic        [ 2:0] marker_lane;
  mc_stat_beat_t      tx_beat;
  mc_stat_beat_t      rx_beat;
  logic        [15:0] tbl_rdata_txbuf;
  logic        [15:0] tbl_rdata_sched;
  logic        [15:0] tbl_rdata_credgen;

  mc_csr #(
      .CFG(CFG_A)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .ctrl             (ctrl),
      .status           (status),
      .events           (events),
      .rec_drop_second  (rec_drop_second),
      .exp_seq          (exp_seq),
      .marker_lane      (marker_lane),
      .tx_beat          (tx_beat),
      .rx_beat          (rx_beat),
      .tbl_req          (tbl_req),
      .tbl_rdata_txbuf  (tbl_rdata_txbuf),
      .tbl_rdata_sched  (tbl_rdata_sched),
      .tbl_rdata_credgen(tbl_rdata_credgen)
  );

  // Register blocks of the two build B tops, on a bus of their own
  localparam int Halves = 2;

  logic        half_psel   [Halves];
  logic        half_penable[Halves];
  logic        half_pwrite;
  logic [11:0] half_paddr;
  logic [31:0] half_pwdata;
  logic [31:0] half_prdata [Halves];
  logic        half_pready [Halves];
  logic        half_pslverr[Halves];
  logic        half_irq    [Halves];
  mc_ctrl_t    half_ctrl   [Halves];
  mc_tbl_req_t half_tbl_req[Halves];

  for (genvar h = 0; h < Halves; h++) begin : g_half
    mc_csr #(
        .CFG (CFG_B),
        .HALF(h == 0 ? HALF_TX : HALF_RX)
    ) u_half (
        .clk              (clk),
        .rst_n            (rst_n),
        .psel             (half_psel[h]),
        .penable          (half_penable[h]),
        .pwrite           (half_pwrite),
        .paddr            (half_paddr),
        .pwdata           (half_pwdata),
        .pstrb            (4'hF),
        .pprot            (3'b0),
        .prdata           (half_prdata[h]),
        .pready           (half_pready[h]),
        .pslverr          (half_pslverr[h]),
        .irq              (half_irq[h]),
        .ctrl             (half_ctrl[h]),
        .status           (status),
        .events           (events),
        .rec_drop_second  (rec_drop_second),
        .exp_seq          (exp_seq),
        .marker_lane      (marker_lane),
        .tx_beat          (tx_beat),
        .rx_beat          (rx_beat),
        .tbl_req          (half_tbl_req[h]),
        .tbl_rdata_txbuf  (16'h0),
        .tbl_rdata_sched  (16'h0),
        .tbl_rdata_credgen(16'h0)
    );
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ===========================================================================
  // Table owners
  // ===========================================================================

  logic [15:0] owner_table[Tables][Chans];

  function automatic logic [15:0] table_reset(int tbl);
    case (tbl)
      TBL_RESV:    return DefResvCells;
      TBL_CAP:     return DefCapCells;
      TBL_QUANTUM: return DefQuantumBytes;
      default:     return DefQuotaCells;
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < Tables; t++) begin
        for (int c = 0; c < Chans; c++) owner_table[t][c] <= table_reset(t);
      end
      tbl_rdata_credgen <= '0;
      tbl_rdata_sched   <= '0;
      tbl_rdata_txbuf   <= '0;
    end else begin
      if (tbl_req.wr) owner_table[tbl_req.tbl][tbl_req.chan] <= tbl_req.wdata;
      if (tbl_req.rd) begin
        case (tbl_req.tbl)
          TBL_RESV, TBL_CAP: tbl_rdata_credgen <= owner_table[tbl_req.tbl][tbl_req.chan];
          TBL_QUANTUM:       tbl_rdata_sched <= owner_table[tbl_req.tbl][tbl_req.chan];
          default:           tbl_rdata_txbuf <= owner_table[tbl_req.tbl][tbl_req.chan];
        endcase
      end
    end
  end

  // ===========================================================================
  // Register model
  // ===========================================================================

  // Register state after the last clock edge
  logic [47:0] m_count         [Events];
  logic [15:0] m_count_hi;
  logic [Sources-1:0] m_int_status;
  logic [Sources-1:0] m_int_enable;
  logic        m_err_valid;
  logic [ 2:0] m_err_kind;
  logic [15:0] m_err_more;
  logic        m_err_chan_valid;
  logic [ 7:0] m_err_chan;
  logic        m_err_seq_valid;
  logic [ 9:0] m_err_seq;
  logic        m_was_active;
  mc_width_e   m_last_tx_width;
  mc_width_e   m_last_rx_width;
  logic [ 7:0] m_tx_chan_d;
  logic [ 7:0] m_tkeep_chan_d;
  logic [ 2:0] m_marker_lane_d;
  logic [ 7:0] m_drop_chan_d;
  logic        m_drop_second_d;
  logic [ 7:0] m_stat_chan;
  logic [ 2:0] m_stat_counter;
  logic        m_stat_clear;
  logic [31:0] m_stat_hi;
  logic        m_link_en;
  logic        m_retrain;
  logic [15:0] m_replay_timer;
  logic [15:0] m_nak_timer;
  logic [ 7:0] m_replay_limit;
  logic [23:0] m_train_timeout;
  logic [ 3:0] m_share_shift;
  logic [ 3:0] m_tx_share_shift;
  logic [15:0] m_release_idle;
  logic [11:0] m_release_floor;
  logic [ 7:0] m_marker_limit;
  logic [ 7:0] m_chan_sel;
  logic [15:0] m_table         [Tables] [Chans];
  logic [Events-1:0] m_events_d;

  // Channel statistics: beats by the edge that sampled them, applied to the
  // counts when a read or a clear reaches their cycle
  typedef struct {
    int     edge_index;
    int     chan;
    longint add[StatCounters];
  } beat_rec_t;

  longint      m_stat[Chans][StatCounters];
  beat_rec_t   m_beats[$];
  bit          t_stat;
  int          t_setup_edge;
  int          stat_reads;
  // Transfer in flight and the response expected for it
  bit          t_busy;
  bit          t_write;
  logic [11:0] t_addr;
  logic [31:0] t_wdata;
  logic [ 3:0] t_strb;
  int          t_done_edge;
  logic [31:0] t_rdata;
  bit          t_err;
  int          edge_count;

  int          errors;
  int          checks;

  function automatic void model_reset();
    for (int i = 0; i < Events; i++) m_count[i] = '0;
    m_count_hi      = '0;
    m_int_status    = '0;
    m_int_enable    = '0;
    m_err_valid     = 1'b0;
    m_err_kind      = '0;
    m_err_more      = '0;
    m_err_chan_valid = 1'b0;
    m_err_chan      = '0;
    m_err_seq_valid = 1'b0;
    m_err_seq       = '0;
    m_was_active    = 1'b0;
    m_last_tx_width = W_X8;
    m_last_rx_width = W_X8;
    m_tx_chan_d     = '0;
    m_tkeep_chan_d  = '0;
    m_marker_lane_d = '0;
    m_drop_chan_d   = '0;
    m_drop_second_d = 1'b0;
    m_stat_chan     = '0;
    m_stat_counter  = '0;
    m_stat_clear    = 1'b0;
    m_stat_hi       = '0;
    foreach (m_stat[c, k]) m_stat[c][k] = 0;
    m_beats.delete();
    t_stat          = 1'b0;
    m_link_en       = 1'b1;
    m_retrain       = 1'b0;
    m_replay_timer  = 16'd640;
    m_nak_timer     = 16'd512;
    m_replay_limit  = 8'd8;
    m_train_timeout = 24'd65536;
    m_share_shift   = 4'd0;
    m_tx_share_shift = 4'd2;
    m_release_idle  = 16'd1024;
    m_release_floor = 12'd16;
    m_marker_limit  = 8'd4;
    m_chan_sel      = '0;
    for (int c = 0; c < Chans; c++) begin
      m_table[TBL_RESV][c]    = 16'd4;
      m_table[TBL_CAP][c]     = 16'd512;
      m_table[TBL_QUANTUM][c] = 16'd256;
      m_table[TBL_QUOTA][c]   = 16'd512;
    end
    m_events_d = '0;
    t_busy     = 1'b0;
  endfunction

  function automatic logic [Events-2:0] event_bits(mc_event_t ev);
    return {
      ev.data_rx,
      ev.link_down,
      ev.link_up,
      ev.train_timeout,
      ev.tkeep_err,
      ev.marker_err,
      ev.rec_drop,
      ev.retrain,
      ev.replay_limit,
      ev.replay,
      ev.nak_rx,
      ev.nak_tx,
      ev.seq_err,
      ev.crc_err,
      ev.flit_rx,
      ev.data_tx,
      ev.flit_tx
    };
  endfunction

  function automatic mc_event_t event_of(logic [Events-2:0] bits);
    mc_event_t ev;
    ev.flit_tx       = bits[0];
    ev.data_tx       = bits[1];
    ev.flit_rx       = bits[2];
    ev.crc_err       = bits[3];
    ev.seq_err       = bits[4];
    ev.nak_tx        = bits[5];
    ev.nak_rx        = bits[6];
    ev.replay        = bits[7];
    ev.replay_limit  = bits[8];
    ev.retrain       = bits[9];
    ev.rec_drop      = bits[10];
    ev.rec_drop_chan = '0;
    ev.marker_err    = bits[11];
    ev.tkeep_err     = bits[12];
    ev.train_timeout = bits[13];
    ev.link_up       = bits[14];
    ev.link_down     = bits[15];
    ev.data_rx       = bits[16];
    return ev;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    return result;
  endfunction

  function automatic int table_of(logic [11:0] addr);
    case (addr & 12'hFFC)
      12'h084: return TBL_RESV;
      12'h088: return TBL_CAP;
      12'h08C: return TBL_QUANTUM;
      12'h090: return TBL_QUOTA;
      default: return -1;
    endcase
  endfunction

  function automatic logic [15:0] table_mask(int tbl);
    case (tbl)
      TBL_RESV, TBL_CAP: return 16'h0FFF;
      TBL_QUANTUM:       return 16'hFFFF;
      default:           return 16'h03FF;
    endcase
  endfunction

  // Read value of an address in the current model state; mapped is cleared
  // for an unmapped address
  function automatic logic [31:0] model_read(logic [11:0] addr, output bit mapped);
    logic [11:0] a;
    a      = addr & 12'hFFC;
    mapped = 1'b1;
    if (a >= 12'h040 && a < 12'h080) return m_count[(a-12'h040)>>2][31:0];
    case (a)
      12'h000: return ExpId;
      12'h004: return ExpVersion;
      12'h008: return {31'b0, m_link_en};
      12'h00C: begin
        return {
          8'b0,
          status.rx_lanes,
          status.tx_lanes,
          status.rx_width,
          status.tx_width,
          1'b0,
          status.state
        };
      end
      12'h010: return {8'b0, status.rx_lane_map};
      12'h014: return 32'(m_int_status);
      12'h018: return 32'(m_int_enable);
      12'h01C: return {m_err_valid, 4'b0, m_err_kind, 8'b0, m_err_more};
      12'h094: return {m_err_seq_valid, 5'b0, m_err_seq, 7'b0, m_err_chan_valid, m_err_chan};
      12'h098: return {16'b0, m_count_hi};
      12'h0A0: return m_count[16][31:0];
      12'h0A4: return m_count[17][31:0];
      12'h0C0: return {15'b0, m_stat_clear, 5'b0, m_stat_counter, m_stat_chan};
      12'h0C4: begin
        mapped = m_stat_counter < 3'(StatCounters);
        return '0;
      end
      12'h0C8: return m_stat_hi;
      12'h0CC: return '0;
      12'h020: return {16'b0, m_replay_timer};
      12'h024: return {16'b0, m_nak_timer};
      12'h028: return {24'b0, m_replay_limit};
      12'h02C: return {8'b0, m_train_timeout};
      12'h030: return {28'b0, m_share_shift};
      12'h09C: return {28'b0, m_tx_share_shift};
      12'h034: return {16'b0, m_release_idle};
      12'h038: return {20'b0, m_release_floor};
      12'h03C: return {24'b0, m_marker_limit};
      12'h080: return {24'b0, m_chan_sel};
      12'h084, 12'h088, 12'h08C, 12'h090: begin
        return {16'b0, m_table[table_of(a)][m_chan_sel] & table_mask(table_of(a))};
      end
      default: begin
        mapped = 1'b0;
        return '0;
      end
    endcase
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // ===========================================================================
  // Model step and checks at every clock edge
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      edge_count++;
      model_edge();
    end
  end

  // The outputs are compared before the edge with the state the model holds
  // after the previous edge, then the model takes this edge.
  task automatic model_edge();
    logic [ Events-1:0] ev;
    logic [Sources-1:0] clear_int;
    logic [Sources-1:0] source;
    logic [        5:0] errs;
    int                 err_total;
    bit                 clear_err;
    bit                 clear_count[Events];
    bit                 mapped;
    bit                 done;
    int                 tbl;
    logic [       31:0] value;
    logic [       11:0] a;
    logic [       16:0] more;
    bit                 entering;
    bit                 narrower;
    beat_rec_t          rec;

    // Outputs
    checks++;
    if (t_busy && t_stat) begin
      done = pready === 1'b1;
      if (edge_count - t_setup_edge > 5) fail("STAT_LO read without pready after four wait states");
      if (done && edge_count - t_setup_edge < 4) fail("STAT_LO read with fewer than three wait states");
      if (done) begin
        stat_advance(edge_count - StatReadLag);
        t_rdata   = m_stat[m_stat_chan][m_stat_counter][31:0];
        m_stat_hi = m_stat[m_stat_chan][m_stat_counter][63:32];
        if (m_stat_clear) m_stat[m_stat_chan][m_stat_counter] = 0;
        stat_reads++;
      end
    end else begin
      done = t_busy && (t_done_edge == edge_count);
      if (pready !== done)
        fail($sformatf("pready %0b, expected %0b at edge %0d", pready, done, edge_count));
    end
    if (done) begin
      if (pslverr !== t_err)
        fail($sformatf("pslverr %0b, expected %0b, address %03h", pslverr, t_err, t_addr));
      if (!t_write && prdata !== t_rdata)
        fail($sformatf("read %03h = %08h, expected %08h", t_addr, prdata, t_rdata));
    end
    if (irq !== |(m_int_status & m_int_enable)) fail("irq differs from the enabled status");
    if (ctrl.link_enable !== m_link_en || ctrl.retrain_req !== m_retrain ||
        ctrl.replay_timer !== m_replay_timer || ctrl.nak_timer !== m_nak_timer ||
        ctrl.replay_limit !== m_replay_limit || ctrl.train_timeout !== m_train_timeout ||
        ctrl.share_shift !== m_share_shift || ctrl.release_idle !== m_release_idle ||
        ctrl.tx_share_shift !== m_tx_share_shift ||
        ctrl.release_floor !== m_release_floor || ctrl.marker_err_limit !== m_marker_limit)
      fail("ctrl differs from the model");

    // Setup phase: capture the read value of this edge
    if (psel && !penable) begin
      if (t_busy) fail("setup while a transfer is open");
      a            = paddr & 12'hFFC;
      tbl          = table_of(paddr);
      value        = model_read(paddr, mapped);
      t_busy       = 1'b1;
      t_write      = pwrite;
      t_addr       = paddr;
      t_wdata      = pwdata;
      t_strb       = pstrb;
      t_err        = !mapped;
      t_rdata      = (pwrite || !mapped) ? '0 : value;
      t_done_edge  = edge_count + 1 + ((tbl >= 0) ? TableWaits : 0);
      t_stat       = a == 12'h0C4 && !pwrite && mapped;
      t_setup_edge = edge_count;
      if (tbl == TBL_RESV && pwrite && status.state == LS_ACTIVE) t_err = 1'b1;
      if (!pwrite && a >= 12'h040 && a < 12'h080) m_count_hi = m_count[(a-12'h040)>>2][47:32];
      if (!pwrite && (a == 12'h0A0 || a == 12'h0A4)) m_count_hi = m_count[16+int'(a[2])][47:32];
    end

    // Write completing at this edge
    clear_int = '0;
    clear_err = 1'b0;
    for (int i = 0; i < Events; i++) clear_count[i] = 1'b0;
    m_retrain = 1'b0;
    if (done) begin
      t_busy = 1'b0;
      t_stat = 1'b0;
      if (t_write && !t_err) begin
        case (t_addr & 12'hFFC)
          12'h008: begin
            m_link_en = merge({31'b0, m_link_en}, t_wdata, t_strb) [0];
            m_retrain = t_strb[0] && t_wdata[1];
          end
          12'h014: clear_int = merge('0, t_wdata, t_strb) [Sources-1:0];
          12'h018: m_int_enable = merge(32'(m_int_enable), t_wdata, t_strb) [Sources-1:0];
          12'h01C: clear_err = 1'b1;
          12'h020: m_replay_timer = merge({16'b0, m_replay_timer}, t_wdata, t_strb) [15:0];
          12'h024: m_nak_timer = merge({16'b0, m_nak_timer}, t_wdata, t_strb) [15:0];
          12'h028: m_replay_limit = merge({24'b0, m_replay_limit}, t_wdata, t_strb) [7:0];
          12'h02C: m_train_timeout = merge({8'b0, m_train_timeout}, t_wdata, t_strb) [23:0];
          12'h030: m_share_shift = merge({28'b0, m_share_shift}, t_wdata, t_strb) [3:0];
          12'h09C: m_tx_share_shift = merge({28'b0, m_tx_share_shift}, t_wdata, t_strb) [3:0];
          12'h034: m_release_idle = merge({16'b0, m_release_idle}, t_wdata, t_strb) [15:0];
          12'h038: m_release_floor = merge({20'b0, m_release_floor}, t_wdata, t_strb) [11:0];
          12'h03C: m_marker_limit = merge({24'b0, m_marker_limit}, t_wdata, t_strb) [7:0];
          12'h080: m_chan_sel = merge({24'b0, m_chan_sel}, t_wdata, t_strb) [7:0];
          12'h084, 12'h088, 12'h08C, 12'h090: begin
            tbl = table_of(t_addr);
            m_table[tbl][m_chan_sel] =
                merge({16'b0, m_table[tbl][m_chan_sel]}, t_wdata, t_strb) [15:0] & table_mask(tbl);
          end
          12'h0A0: clear_count[16] = 1'b1;
          12'h0A4: clear_count[17] = 1'b1;
          12'h0C0: begin
            value = merge({15'b0, m_stat_clear, 5'b0, m_stat_counter, m_stat_chan}, t_wdata, t_strb);
            m_stat_chan    = value[7:0];
            m_stat_counter = value[10:8];
            m_stat_clear   = value[16];
          end
          12'h0CC: begin
            stat_advance(edge_count - StatClearLag);
            for (int c = 0; c < Chans; c++) begin
              if (t_wdata[8] || c == int'(t_wdata[7:0])) begin
                for (int k = 0; k < StatCounters; k++) m_stat[c][k] = 0;
              end
            end
          end
          default: begin
            if ((t_addr & 12'hFFC) >= 12'h040 && (t_addr & 12'hFFC) < 12'h080)
              clear_count[(t_addr&12'h03C)>>2] = 1'b1;
          end
        endcase
      end
    end

    // Events registered at the previous edge. A second dropped record adds
    // one more to COUNT[10] and to the logged errors.
    ev = m_events_d;
    for (int i = 0; i < Events; i++) begin
      longint add;
      add = longint'(ev[i]) + ((i == 10 && ev[i]) ? longint'(m_drop_second_d) : 0);
      if (clear_count[i]) m_count[i] = 48'(add);
      else if (Traffic[i]) m_count[i] = m_count[i] + 48'(add);
      else if (longint'(m_count[i]) + add > 64'hFFFF_FFFF) m_count[i] = 48'hFFFF_FFFF;
      else m_count[i] = m_count[i] + 48'(add);
    end
    source = {ev[8], ev[17], ev[9], ev[15], ev[14], ev[13], ev[12], ev[11], ev[10], ev[4], ev[3]};
    m_int_status = (m_int_status & ~clear_int) | source;
    errs = source[5:0];
    err_total = $countones(errs) + int'(errs[2] && m_drop_second_d);
    if (clear_err || !m_err_valid) begin
      m_err_valid = |errs;
      m_err_kind  = '0;
      for (int k = 5; k >= 0; k--) if (errs[k]) m_err_kind = 3'(k);
      m_err_more       = (err_total > 0) ? 16'(err_total - 1) : '0;
      m_err_chan_valid = (m_err_kind == 3'd4 && errs[4]) || (m_err_kind == 3'd3 && errs[3]) ||
                         (m_err_kind == 3'd2 && errs[2]);
      m_err_chan       = (m_err_kind == 3'd4) ? m_tkeep_chan_d :
                         (m_err_kind == 3'd3) ? {5'b0, m_marker_lane_d} :
                         (m_err_kind == 3'd2) ? m_drop_chan_d : '0;
      m_err_seq_valid  = (m_err_kind == 3'd0 && errs[0]) || (m_err_kind == 3'd1 && errs[1]);
      m_err_seq        = (m_err_kind <= 3'd1 && err_total > 0) ? exp_seq : '0;
    end else begin
      more = 17'(m_err_more) + 17'(err_total);
      m_err_more = more[16] ? 16'hFFFF : more[15:0];
    end

    // Events and beats sampled at this edge
    entering = status.state == LS_ACTIVE && !m_was_active;
    narrower = status.tx_width < m_last_tx_width || status.rx_width < m_last_rx_width;
    m_events_d = {entering && narrower, event_bits(events)};
    m_marker_lane_d = marker_lane;
    m_drop_chan_d = events.rec_drop_chan;
    m_drop_second_d = rec_drop_second;
    m_was_active = status.state == LS_ACTIVE;
    if (entering) begin
      m_last_tx_width = status.tx_width;
      m_last_rx_width = status.rx_width;
    end
    m_tkeep_chan_d = m_tx_chan_d;
    m_tx_chan_d    = tx_beat.chan;

    if (tx_beat.valid) begin
      rec.edge_index = edge_count;
      rec.chan = int'(tx_beat.chan);
      foreach (rec.add[k]) rec.add[k] = 0;
      rec.add[STAT_TX_PACKETS] = longint'(tx_beat.last);
      rec.add[STAT_TX_BYTES] = tx_length(tx_beat.keep, tx_beat.last);
      m_beats.push_back(rec);
    end
    if (rx_beat.valid) begin
      rec.edge_index = edge_count;
      rec.chan = int'(rx_beat.chan);
      foreach (rec.add[k]) rec.add[k] = 0;
      rec.add[STAT_RX_PACKETS] = longint'(rx_beat.last);
      rec.add[STAT_RX_BYTES] = $countones(rx_beat.keep);
      rec.add[STAT_RX_ABORTS] = longint'(rx_beat.last && rx_beat.aborted);
      m_beats.push_back(rec);
    end
  endtask

  function automatic int tx_length(logic [63:0] keep, bit last);
    if (!last) return 64;
    for (int b = 63; b >= 0; b--) if (keep[b]) return b + 1;
    return 1;
  endfunction

  function automatic void stat_advance(int cutoff);
    beat_rec_t rec;
    while (m_beats.size() > 0 && m_beats[0].edge_index <= cutoff) begin
      rec = m_beats.pop_front();
      for (int k = 0; k < StatCounters; k++) m_stat[rec.chan][k] += rec.add[k];
    end
  endfunction

  // ===========================================================================
  // APB driver
  // ===========================================================================

  int wait_cycles;

  // Callers start a transfer away from the rising edge, and the bus is
  // released 1 time unit after the completing edge.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'b0;
    pprot   = 3'($urandom);
    @(posedge clk);
    #1;
    penable     = 1'b1;
    wait_cycles = 0;
    @(posedge clk);
    while (!pready) begin
      wait_cycles++;
      if (wait_cycles > 8) $fatal(1, "no pready for %03h", addr);
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    apb(1'b0, addr, '0, 4'h0, rdata, err);
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  int event_rate;
  int beat_rate;
  int err_logged;

  // CRC, sequence, dropped record, marker, TKEEP and training time-out
  localparam int ErrorEvents[6] = '{3, 4, 10, 11, 12, 13};

  // Events, beats and status change only on the falling edge. An input beat
  // is sent in every cycle, so a TKEEP error always has its beat.
  always @(negedge clk) begin
    logic [Events-2:0] bits;
    if (event_rate > 0) begin
      mc_event_t ev;
      for (int i = 0; i < Events - 1; i++) bits[i] = ($urandom % 100) < event_rate;
      ev = event_of(bits);
      ev.rec_drop_chan = 8'($urandom);
      events <= ev;
      rec_drop_second <= 1'($urandom);
      exp_seq <= 10'($urandom);
      marker_lane <= 3'($urandom);
    end
    tx_beat.valid <= 1'b1;
    tx_beat.chan  <= 8'($urandom % StatChans);
    tx_beat.keep  <= {$urandom, $urandom} >> ($urandom % 64);
    tx_beat.last  <= ($urandom % 2) == 0;
    rx_beat.valid <= ($urandom % 100) < beat_rate;
    rx_beat.chan  <= 8'($urandom % StatChans);
    rx_beat.keep  <= 64'hFFFF_FFFF_FFFF_FFFF >> ($urandom % 65);
    rx_beat.last  <= ($urandom % 2) == 0;
    rx_beat.aborted <= ($urandom % 4) == 0;
  end

  task automatic apply_reset(int hold);
    rst_n = 1'b0;
    model_reset();
    repeat (hold) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // One-cycle event pulse in the cycle that ends at the next edge
  task automatic pulse_event(int index, int other = -1, mc_chan_t drop_chan = '0,
                            bit drop_second = 1'b0);
    logic [Events-2:0] bits;
    mc_event_t         ev;
    bits = '0;
    bits[index] = 1'b1;
    if (other >= 0) bits[other] = 1'b1;
    ev = event_of(bits);
    ev.rec_drop_chan = drop_chan;
    fork
      begin
        events          <= ev;
        rec_drop_second <= drop_second;
        @(posedge clk);
        events          <= '0;
        rec_drop_second <= 1'b0;
      end
    join_none
  endtask

  // Two dropped records in every cycle, the first cycle's earlier one on
  // first_chan and the others on random channels
  task automatic hold_drops(int cycles, mc_chan_t first_chan);
    @(negedge clk);
    events               = event_of(17'(1) << 10);
    events.rec_drop_chan = first_chan;
    rec_drop_second      = 1'b1;
    for (int k = 1; k < cycles; k++) begin
      @(negedge clk);
      events.rec_drop_chan = 8'($urandom);
    end
    @(negedge clk);
    events          = '0;
    rec_drop_second = 1'b0;
    idle(2);
  endtask

  // Every error source for exactly the given number of edges
  task automatic hold_errors(int cycles);
    logic [Events-2:0] bits;
    bits = '0;
    foreach (ErrorEvents[k]) bits[ErrorEvents[k]] = 1'b1;
    @(negedge clk);
    events = event_of(bits);
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    events = '0;
    idle(2);
  endtask

  // ERR_LOG after a clear and then the given number of errors, the first
  // edge holding every source so that CRC_ERR (kind 0) is logged
  function automatic logic [31:0] expect_err_log(int total);
    logic [15:0] more;
    more = (total - 1 > 16'hFFFF) ? 16'hFFFF : 16'(total - 1);
    return {1'b1, 4'b0, 3'd0, 8'b0, more};
  endfunction

  task automatic check_owners();
    for (int t = 0; t < Tables; t++) begin
      for (int c = 0; c < Chans; c++) begin
        if (owner_table[t][c] !== m_table[t][c])
          fail($sformatf(
               "table %0d channel %0d holds %04h, expected %04h",
               t,
               c,
               owner_table[t][c],
               m_table[t][c]
               ));
      end
    end
  endtask

  function automatic logic [11:0] random_addr();
    int pick;
    pick = $urandom % 100;
    if (pick < 10) return 12'(($urandom % 1024) << 2);
    if (pick < 40) return 12'h084 + 12'(($urandom % 4) << 2);
    if (pick < 45) return 12'h080;
    if (pick < 65) return 12'h040 + 12'(($urandom % 16) << 2);
    if (pick < 70) return 12'h094 + 12'(($urandom % 5) << 2);
    if (pick < 85) return 12'h0C0 + 12'(($urandom % 4) << 2);
    return 12'(($urandom % 16) << 2);
  endfunction

  // ===========================================================================
  // Build B halves
  // ===========================================================================

  task automatic half_access(input int h, input bit write, input logic [11:0] addr,
                             input logic [31:0] data, output logic [31:0] rdata, output bit err);
    int waits;
    half_psel[h]    = 1'b1;
    half_penable[h] = 1'b0;
    half_pwrite     = write;
    half_paddr      = addr;
    half_pwdata     = data;
    @(posedge clk);
    #1;
    half_penable[h] = 1'b1;
    waits           = 0;
    @(posedge clk);
    while (!half_pready[h]) begin
      waits++;
      if (waits > 8) $fatal(1, "no pready from half %0d for %03h", h, addr);
      @(posedge clk);
    end
    rdata = half_prdata[h];
    err   = half_pslverr[h];
    #1;
    half_psel[h]    = 1'b0;
    half_penable[h] = 1'b0;
  endtask

  // Registers and counters of one half only, from the register map
  function automatic bit half_absent(int h, logic [11:0] addr);
    logic [11:0] a = addr & 12'hFFC;
    bit tx_only;
    bit rx_only;
    tx_only = a inside {12'h020, 12'h028, 12'h034, 12'h038, 12'h08C, 12'h090, 12'h09C, 12'h040,
                        12'h044, 12'h058, 12'h05C, 12'h060, 12'h070};
    rx_only = a inside {12'h024, 12'h030, 12'h03C, 12'h084, 12'h088, 12'h048, 12'h050,
                        12'h054, 12'h068, 12'h06C, 12'h0A0};
    return (h == 0) ? rx_only : tx_only;
  endfunction

  task automatic check_halves();
    logic [31:0] value;
    logic [31:0] expect_status;
    bit          mapped;
    bit          half_err;
    for (int h = 0; h < Halves; h++) begin
      for (int a = 0; a < 12'h100; a += 4) begin
        void'(model_read(12'(a), mapped));
        if (a == 12'h0C4) continue;
        half_access(h, 1'b0, 12'(a), '0, value, half_err);
        if (half_err !== (!mapped || half_absent(h, 12'(a))))
          fail($sformatf("half %0d address %03h pslverr %0b", h, a, half_err));
      end
      for (int k = 0; k < 8; k++) begin
        half_access(h, 1'b1, 12'h0C0, 32'(k) << 8, value, half_err);
        half_access(h, 1'b0, 12'h0C4, '0, value, half_err);
        if (half_err !== !((h == 0) ? (k < 2) : (k >= 2 && k < StatCounters)))
          fail($sformatf("half %0d STAT_LO of counter %0d pslverr %0b", h, k, half_err));
      end
      @(negedge clk);
      status = mc_status_t'({$urandom, $urandom});
      half_access(h, 1'b0, 12'h00C, '0, value, half_err);
      expect_status = {8'b0, status.rx_lanes, status.tx_lanes, status.rx_width, status.tx_width,
                       1'b0, status.state};
      expect_status &= (h == 0) ? 32'h0000_FF37 : 32'h00FF_00C7;
      if (value !== expect_status)
        fail($sformatf("half %0d STATUS %08h, expected %08h", h, value, expect_status));
      status = '0;
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  logic [                  31:0] rdata;
  bit                            err;
  int                            seed;
  int                            refused;
  int                            collisions;
  logic [$bits(mc_status_t)-1:0] status_raw;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors     = 0;
    checks     = 0;
    edge_count = 0;
    event_rate = 0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    pprot      = '0;
    events     = '0;
    rec_drop_second = 1'b0;
    status     = '0;
    exp_seq    = '0;
    marker_lane = '0;
    half_psel    = '{default: 1'b0};
    half_penable = '{default: 1'b0};
    half_pwrite  = 1'b0;
    half_paddr   = '0;
    half_pwdata  = '0;
    beat_rate  = 50;
    tx_beat    = '0;
    rx_beat    = '0;
    stat_reads = 0;
    rst_n      = 1'b0;
    model_reset();

    // Access in the first cycle after reset
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    read_reg(12'h000, rdata);
    if (rdata !== ExpId) fail("ID in the first cycle after reset");

    // Reset values
    for (int a = 0; a < 12'h100; a += 4) begin
      read_reg(12'(a), rdata);
    end

    // Read and write with random strobes
    for (int i = 0; i < 200; i++) begin
      logic [11:0] addr;
      addr = 12'(($urandom % 40) << 2);
      apb(1'b1, addr, $urandom, 4'($urandom), rdata, err);
      read_reg(addr, rdata);
    end

    // Unmapped addresses
    for (int a = 12'h0A0; a < 12'h100; a += 4) begin
      if (a == 12'h0A0 || a == 12'h0A4 || (a >= 12'h0C0 && a < 12'h0D0)) continue;
      apb(1'b1, 12'(a), $urandom, 4'hF, rdata, err);
      if (!err) fail("unmapped write without pslverr");
      read_reg(12'(a), rdata);
    end
    read_reg(12'hFFC, rdata);

    // Retrain request pulse
    write_reg(12'h008, 32'h3);
    write_reg(12'h008, 32'h1);

    // Interrupt enable and W1C, with a source set in the cycle of the clear
    write_reg(12'h018, 32'hFFFF);
    collisions = 0;
    for (int k = 0; k < Sources; k++) begin
      int source_event[Sources] = '{3, 4, 10, 11, 12, 13, 14, 15, 9, 17, 8};
      if (source_event[k] == 17) continue;
      // The setup edge registers the event, the access edge applies both
      pulse_event(source_event[k]);
      apb(1'b1, 12'h014, 32'(1) << k, 4'hF, rdata, err);
      read_reg(12'h014, rdata);
      if (!rdata[k]) fail($sformatf("INT_STATUS bit %0d cleared by a colliding W1C", k));
      else collisions++;
      write_reg(12'h014, 32'hFFFF);
    end

    // Counter and error log writes meeting an event
    for (int i = 0; i < Events - 1; i++) begin
      logic [11:0] addr;
      addr = (i < 16) ? 12'h040 + 12'(i << 2) : 12'h0A0;
      pulse_event(i);
      apb(1'b1, addr, '0, 4'hF, rdata, err);
      read_reg(addr, rdata);
      if (rdata !== 32'd1) fail($sformatf("COUNT[%0d] after a colliding clear", i));
      pulse_event(i);
      apb(1'b1, 12'h01C, '0, 4'hF, rdata, err);
      read_reg(12'h01C, rdata);
      read_reg(12'h094, rdata);
    end

    // Error log: the first error with its sequence, later ones counted
    write_reg(12'h01C, 0);
    exp_seq = 10'h2A5;
    pulse_event(4);
    idle(3);
    pulse_event(3);
    idle(3);
    pulse_event(12);
    idle(3);
    read_reg(12'h01C, rdata);
    if (rdata !== 32'h8100_0002) fail($sformatf("ERR_LOG %08h after three errors", rdata));
    read_reg(12'h094, rdata);
    if (rdata !== 32'h82A5_0000) fail($sformatf("ERR_INFO %08h for a sequence error", rdata));
    write_reg(12'h01C, 0);
    pulse_event(12);
    idle(3);
    read_reg(12'h094, rdata);
    if (rdata[8] !== 1'b1 || rdata[31] !== 1'b0) fail("ERR_INFO of a TKEEP error");

    // Error log: a dropped record with its channel, alone and with a TKEEP error
    write_reg(12'h01C, 0);
    pulse_event(10, -1, 8'hA7);
    idle(3);
    read_reg(12'h01C, rdata);
    if (rdata !== 32'h8200_0000) fail($sformatf("ERR_LOG %08h after a dropped record", rdata));
    read_reg(12'h094, rdata);
    if (rdata !== 32'h0000_01A7) fail($sformatf("ERR_INFO %08h for a dropped record", rdata));
    write_reg(12'h01C, 0);
    pulse_event(10, 12, 8'h3C);
    idle(3);
    read_reg(12'h01C, rdata);
    if (rdata !== 32'h8200_0001) fail($sformatf("ERR_LOG %08h after a drop and a TKEEP error", rdata));
    read_reg(12'h094, rdata);
    if (rdata !== 32'h0000_013C) fail($sformatf("ERR_INFO %08h for a drop beside a TKEEP error", rdata));

    // Two records dropped in one cycle count twice and log the earlier one
    write_reg(12'h01C, 0);
    write_reg(12'h068, 0);
    pulse_event(10, -1, 8'h5E, 1'b1);
    idle(3);
    read_reg(12'h068, rdata);
    if (rdata !== 32'd2) fail($sformatf("COUNT[10] %0d after two drops in a cycle", rdata));
    read_reg(12'h01C, rdata);
    if (rdata !== 32'h8200_0001) fail($sformatf("ERR_LOG %08h after two drops in a cycle", rdata));
    read_reg(12'h094, rdata);
    if (rdata !== 32'h0000_015E) fail($sformatf("ERR_INFO %08h after two drops in a cycle", rdata));

    // A long burst of drops is counted in full, its first record logged
    write_reg(12'h01C, 0);
    write_reg(12'h068, 0);
    hold_drops(200, 8'h21);
    read_reg(12'h068, rdata);
    if (rdata !== 32'd400) fail($sformatf("COUNT[10] %0d after a burst of 400 drops", rdata));
    read_reg(12'h01C, rdata);
    if (rdata !== 32'h8200_018F) fail($sformatf("ERR_LOG %08h after a burst of 400 drops", rdata));
    read_reg(12'h094, rdata);
    if (rdata !== 32'h0000_0121) fail($sformatf("ERR_INFO %08h after a burst of 400 drops", rdata));

    // Error log: the more count saturates
    write_reg(12'h01C, 0);
    idle(2);
    hold_errors(10000);
    err_logged = 6 * 10000;
    read_reg(12'h01C, rdata);
    if (rdata !== expect_err_log(err_logged))
      fail($sformatf("ERR_LOG %08h after %0d errors", rdata, err_logged));
    hold_errors(1000);
    err_logged += 6 * 1000;
    read_reg(12'h01C, rdata);
    if (rdata !== expect_err_log(err_logged) || rdata[15:0] !== 16'hFFFF)
      fail($sformatf("ERR_LOG %08h after %0d errors", rdata, err_logged));
    hold_errors(20);
    read_reg(12'h01C, rdata);
    if (rdata !== 32'h8000_FFFF) fail($sformatf("ERR_LOG %08h once saturated", rdata));
    write_reg(12'h01C, 0);

    // Degrade: active at x8, retrain, active again at x4
    status = '0;
    status.state = LS_ACTIVE;
    status.tx_width = W_X8;
    status.rx_width = W_X8;
    idle(3);
    status.state = LS_RETRAIN;
    idle(3);
    status.state = LS_ACTIVE;
    status.rx_width = W_X4;
    idle(3);
    read_reg(12'h0A4, rdata);
    if (rdata !== 32'd1) fail($sformatf("COUNT[17] %0d after a degrade", rdata));
    read_reg(12'h014, rdata);
    if (!rdata[9]) fail("no DEGRADE interrupt");
    status = '0;

    // Channel statistics: every counter of the channels with beats, with
    // and without clear on read, and clears by command
    for (int i = 0; i < 100; i++) begin
      write_reg(12'h0C0, {15'b0, 1'($urandom % 3 == 0), 5'b0, 3'($urandom % 5), 8'($urandom % StatChans)});
      read_reg(12'h0C4, rdata);
      read_reg(12'h0C8, rdata);
      if (i % 10 == 9) write_reg(12'h0CC, {23'b0, 1'($urandom % 2), 8'($urandom % StatChans)});
    end
    write_reg(12'h0C0, 32'h0000_0700);
    apb(1'b0, 12'h0C4, '0, 4'h0, rdata, err);
    if (!err) fail("STAT_LO of counter 7 without pslverr");

    // Tables through the owners
    for (int i = 0; i < 300; i++) begin
      logic [11:0] addr;
      write_reg(12'h080, $urandom % Chans);
      addr = 12'h084 + 12'(($urandom % 4) << 2);
      apb(1'b1, addr, $urandom, 4'($urandom), rdata, err);
      if (wait_cycles != TableWaits) fail("table write wait states");
      read_reg(addr, rdata);
      if (wait_cycles != TableWaits) fail("table read wait states");
    end

    // Reservation writes refused while active
    refused = 0;
    status.state = LS_ACTIVE;
    for (int i = 0; i < 20; i++) begin
      write_reg(12'h080, $urandom % Chans);
      apb(1'b1, 12'h084, $urandom, 4'hF, rdata, err);
      if (err) refused++;
      apb(1'b1, 12'h088, $urandom, 4'hF, rdata, err);
      if (err) fail("CHAN_CAP refused while active");
    end
    if (refused != 20) fail("CHAN_RESV write accepted while active");
    status = '0;

    // Random traffic with random events and status
    event_rate = 5;
    for (int i = 0; i < RandomTransfers; i++) begin
      logic [11:0] addr;
      addr = random_addr();
      if ($urandom % 8 == 0) begin
        @(negedge clk);
        status_raw = {$urandom, $urandom};
        status     = mc_status_t'(status_raw);
      end
      apb(1'($urandom), addr, ($urandom % 4 == 0) ? 32'hFFFF_FFFF : $urandom, 4'($urandom), rdata,
          err);
      if ($urandom % 4 == 0) idle($urandom % 3);
    end

    idle(4);
    check_owners();

    // Reset in the middle of a table write, then access in the first cycle
    fork
      begin
        write_reg(12'h080, 32'd7);
        apb(1'b1, 12'h08C, 32'h1234, 4'hF, rdata, err);
      end
      begin
        repeat (3) @(posedge clk);
        #2;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    event_rate = 0;
    events     = '0;
    psel       = 1'b0;
    penable    = 1'b0;
    model_reset();
    repeat (2) @(posedge clk);
    if (pready !== 1'b0) fail("pready during reset");
    if (|tbl_req.wr || |tbl_req.rd) fail("table request during reset");
    @(negedge clk);
    rst_n = 1'b1;

    // A channel counter read in the first cycle after reset
    read_reg(12'h0C4, rdata);
    write_reg(12'h080, 32'd7);
    read_reg(12'h08C, rdata);
    if (rdata !== 32'd256) fail("CHAN_QUANTUM after reset");
    for (int a = 0; a < 12'h100; a += 4) read_reg(12'(a), rdata);

    idle(4);
    check_owners();
    check_halves();

    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (stat_reads < 100) fail($sformatf("only %0d channel counter reads", stat_reads));
    $display("collisions %0d, refused %0d, counter reads %0d, edges checked %0d", collisions,
             refused, stat_reads, checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
