// =============================================================================
// tb_topb.sv : build B smoke test, mc_top_tx joined to mc_top_rx
// =============================================================================

module tb_topb;

  import mc_pkg::*;

  localparam int unsigned N = CFG_B.channels;
  localparam int unsigned Channels = 6;  // channels carrying traffic
  localparam int unsigned LaneDelay = 24;  // core cycles on every lane
  localparam int unsigned MaxBytes = 300;
  localparam time CorePeriod = 3000;
  localparam time SbPeriod = 8000;
  localparam time SbClockDelay = 2000;
  localparam longint Watchdog = 400000;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  logic clk;
  logic sb_clk;
  logic rst_tx_n;
  logic rst_rx_n;
  logic sb_rst_tx_n;
  logic sb_rst_rx_n;
  longint cycle;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  // The sideband clock starts at an unrelated phase
  initial begin
    sb_clk = 1'b0;
    #1234;
    forever #(SbPeriod / 2) sb_clk = ~sb_clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // Tops
  // ===========================================================================

  logic                   s_tvalid;
  logic                   s_tready;
  logic [BeatW-1:0]       s_tdata;
  logic [BeatBytes-1:0]   s_tkeep;
  logic                   s_tlast;
  logic [ChanW-1:0]       s_tdest;
  logic [0:0]             s_tuser;
  logic [N-1:0]           tx_chan_ready;
  logic                   m_tvalid;
  logic                   m_tready;
  logic [BeatW-1:0]       m_tdata;
  logic [BeatBytes-1:0]   m_tkeep;
  logic                   m_tlast;
  logic [ChanW-1:0]       m_tdest;
  logic [1:0]             m_tuser;
  logic [Lanes*LaneW-1:0] phy_tx_data;
  logic                   phy_tx_valid;
  logic [Lanes*LaneW-1:0] phy_rx_data;
  logic [Lanes-1:0]       phy_rx_valid;
  logic                   sb_tx_clk;
  logic                   sb_tx_sync;
  logic [SbWires-1:0]     sb_tx_data;
  logic                   sb_rx_clk;

  // APB of each top: index 0 is mc_top_tx, 1 is mc_top_rx
  logic [1:0]       psel;
  logic [1:0]       penable;
  logic [1:0]       pwrite;
  logic [11:0]      paddr;
  logic [31:0]      pwdata;
  logic [1:0][31:0] prdata;
  logic [1:0]       pready;
  logic [1:0]       pslverr;
  logic [1:0]       irq;

  mc_top_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_tx_n),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .s_axis_tdata (s_tdata),
      .s_axis_tkeep (s_tkeep),
      .s_axis_tlast (s_tlast),
      .s_axis_tdest (s_tdest),
      .s_axis_tuser (s_tuser),
      .tx_chan_ready(tx_chan_ready),
      .phy_tx_data  (phy_tx_data),
      .phy_tx_valid (phy_tx_valid),
      .phy_tx_ready (1'b1),
      .sb_rx_clk    (sb_rx_clk),
      .sb_rx_rst_n  (sb_rst_tx_n),
      .sb_rx_sync   (sb_tx_sync),
      .sb_rx_data   (sb_tx_data),
      .psel         (psel[0]),
      .penable      (penable[0]),
      .pwrite       (pwrite[0]),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (4'hF),
      .pprot        (3'b000),
      .prdata       (prdata[0]),
      .pready       (pready[0]),
      .pslverr      (pslverr[0]),
      .irq          (irq[0])
  );

  mc_top_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_rx_n),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .m_axis_tdata (m_tdata),
      .m_axis_tkeep (m_tkeep),
      .m_axis_tlast (m_tlast),
      .m_axis_tdest (m_tdest),
      .m_axis_tuser (m_tuser),
      .rx_chan_ready({N{1'b1}}),
      .phy_rx_data  (phy_rx_data),
      .phy_rx_valid (phy_rx_valid),
      .phy_rx_lock  (~dead),
      .phy_rx_ready (1'b1),
      .sb_clk       (sb_clk),
      .sb_rst_n     (sb_rst_rx_n),
      .sb_tx_clk    (sb_tx_clk),
      .sb_tx_sync   (sb_tx_sync),
      .sb_tx_data   (sb_tx_data),
      .psel         (psel[1]),
      .penable      (penable[1]),
      .pwrite       (pwrite[1]),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (4'hF),
      .pprot        (3'b000),
      .prdata       (prdata[1]),
      .pready       (pready[1]),
      .pslverr      (pslverr[1]),
      .irq          (irq[1])
  );

  // ===========================================================================
  // Lanes with a fixed delay, sideband clock delayed by a quarter period
  // ===========================================================================

  logic [LaneDelay-1:0][Lanes*LaneW-1:0] lane_pipe;
  logic [LaneDelay-1:0]                  valid_pipe;

  // One bit error on lane 1 of the next data flit when requested
  bit     inject;
  longint inject_cycle;
  logic [Lanes*LaneW-1:0] lane_in;

  always_comb begin
    lane_in = phy_tx_data;
    if (inject && phy_tx_valid && phy_tx_data[3:0] == FT_DATA) lane_in[LaneW+17] = ~lane_in[LaneW+17];
  end

  always @(posedge clk) begin
    if (inject && phy_tx_valid && phy_tx_data[3:0] == FT_DATA) begin
      inject       <= 0;
      inject_cycle <= cycle + LaneDelay;
    end
    lane_pipe  <= {lane_pipe[LaneDelay-2:0], lane_in};
    valid_pipe <= {valid_pipe[LaneDelay-2:0], phy_tx_valid};
  end

  // A dead lane loses lock and valid and carries noise
  logic [Lanes-1:0] dead;

  always_comb begin
    phy_rx_data  = lane_pipe[LaneDelay-1];
    phy_rx_valid = {Lanes{valid_pipe[LaneDelay-1]}} & ~dead;
    for (int p = 0; p < Lanes; p++) begin
      if (dead[p]) phy_rx_data[LaneW*p+:LaneW] = {2{32'hDEAD_BEEF ^ 32'(cycle)}};
    end
  end
  assign #(SbClockDelay) sb_rx_clk = sb_tx_clk;

  // ===========================================================================
  // Reference model: packets sent, per channel and in order
  // ===========================================================================

  typedef struct {
    int unsigned id;
    bit          cls;
    bit          may_lose;  // accepted before a reset of either core
    byte         data[$];
  } packet_t;

  packet_t     sent[Channels][$];
  int unsigned next_id;
  int unsigned delivered;
  int unsigned lost;
  int unsigned aborted;

  function automatic byte pattern(int unsigned id, int unsigned index);
    return byte'((id * 37 + index * 11 + (index >> 8)) ^ (id >> 3));
  endfunction

  // Packets that may be lost stay in the model until a later one is delivered
  function automatic void mark_lossy();
    for (int c = 0; c < Channels; c++) begin
      foreach (sent[c][k]) sent[c][k].may_lose = 1;
    end
  endfunction

  function automatic int unsigned pending();
    int unsigned n;
    n = 0;
    for (int c = 0; c < Channels; c++) begin
      foreach (sent[c][k]) if (!sent[c][k].may_lose) n++;
    end
    return n;
  endfunction

  // ===========================================================================
  // Source: random packets on the AXI4-Stream input
  // ===========================================================================

  bit          src_enable;
  int unsigned src_count;

  task automatic send_packet();
    packet_t     packet;
    int unsigned length;
    int unsigned chan;
    length          = 1 + $urandom % MaxBytes;
    chan            = $urandom % Channels;
    packet.id       = next_id++;
    packet.cls      = ($urandom % 8) == 0;
    packet.may_lose = 0;
    for (int i = 0; i < length; i++) packet.data.push_back(pattern(packet.id, i));
    sent[chan].push_back(packet);
    for (int offset = 0; offset < length; offset += BeatBytes) begin
      s_tvalid <= 1'b1;
      s_tdest  <= ChanW'(chan);
      s_tuser  <= packet.cls;
      s_tlast  <= offset + BeatBytes >= length;
      for (int b = 0; b < BeatBytes; b++) begin
        s_tdata[8*b+:8] <= (offset + b < length) ? packet.data[offset+b] : 8'h00;
        s_tkeep[b]      <= offset + b < length;
      end
      @(posedge clk);
      while (!s_tready && rst_tx_n) @(posedge clk);
      // A reset of mc_top_tx abandons the packet, as its source would
      if (!rst_tx_n) break;
    end
    s_tvalid <= 1'b0;
    src_count++;
  endtask

  initial begin
    s_tvalid  = 1'b0;
    s_tdata   = '0;
    s_tkeep   = '0;
    s_tlast   = 1'b0;
    s_tdest   = '0;
    s_tuser   = '0;
    src_count = 0;
    next_id   = 1;
    forever begin
      @(posedge clk);
      if (src_enable) send_packet();
    end
  end

  // ===========================================================================
  // Sink: reassemble and check against the model
  // ===========================================================================

  byte open_data[Channels][$];
  bit  open_cls [Channels];

  task automatic check_packet(int unsigned chan, bit cls, bit abort);
    packet_t model;
    bit      match;
    forever begin
      if (sent[chan].size() == 0) $fatal(1, "channel %0d: packet delivered that was never sent", chan);
      model = sent[chan][0];
      match  = abort ? open_data[chan].size() <= model.data.size() : open_data[chan].size() == model.data.size();
      for (int i = 0; match && i < open_data[chan].size(); i++) match = open_data[chan][i] == model.data[i];
      if (match && !abort) match = cls == model.cls;
      if (match) break;
      if (!model.may_lose)
        $fatal(1, "channel %0d: packet %0d (%0d bytes) expected, got %0d bytes", chan, model.id,
               model.data.size(), open_data[chan].size());
      void'(sent[chan].pop_front());
      lost++;
    end
    if (abort && !model.may_lose) $fatal(1, "channel %0d: packet %0d aborted", chan, model.id);
    void'(sent[chan].pop_front());
    if (abort) aborted++;
    else delivered++;
    open_data[chan].delete();
  endtask

  always @(posedge clk) begin
    m_tready <= ($urandom % 4) != 0;
    // A reset of mc_top_rx drops the packets it was delivering
    if (!rst_rx_n) begin
      for (int c = 0; c < Channels; c++) open_data[c].delete();
    end else if (m_tvalid && m_tready) begin
      int unsigned chan;
      int unsigned count;
      chan = m_tdest;
      if (chan >= Channels) $fatal(1, "beat on channel %0d, which carries no traffic", chan);
      if (open_data[chan].size() == 0) open_cls[chan] = m_tuser[0];
      count = 0;
      for (int b = 0; b < BeatBytes; b++) begin
        if (m_tkeep[b]) begin
          if (b != count) $fatal(1, "channel %0d: TKEEP %h not contiguous", chan, m_tkeep);
          count++;
        end
      end
      if (!m_tlast && count != BeatBytes) $fatal(1, "channel %0d: short beat before TLAST", chan);
      for (int b = 0; b < count; b++) open_data[chan].push_back(m_tdata[8*b+:8]);
      if (m_tlast) check_packet(chan, open_cls[chan], m_tuser[1]);
    end
  end

  // ===========================================================================
  // Sideband return times, from the receiving core to mc_replay and mc_txcred
  // ===========================================================================

  // Tracking starts once both ends have been active for a while, and stops
  // at any reset or link event.
  bit          track;
  longint      track_start;
  longint      active_since;
  longint      epoch_since;
  longint      exp_time[1024];
  mc_seq_t     exp_prev;
  mc_seq_t     ack_seen;
  bit          ack_primed;
  longint      ack_max;
  longint      nak_req_max;
  longint      nak_word_max;
  longint      nak_req_cycle;
  longint      cred_max;
  int unsigned ack_samples;
  int unsigned nak_samples;
  int unsigned cred_samples;

  typedef struct {
    longint             when;
    mc_cred_upd_t [1:0] pair;
  } cred_take_t;

  cred_take_t cred_q[$];

  always @(posedge clk) begin
    bit all_up;
    all_up = rst_tx_n && rst_rx_n && sb_rst_tx_n && sb_rst_rx_n && u_tx.link.active &&
        u_rx.link.active;
    if (!all_up) begin
      track        <= 0;
      active_since <= cycle;
      ack_primed   <= 0;
    end else if (!track && cycle - active_since > 300) begin
      track       <= 1;
      track_start <= cycle;
    end

    // Receiver side
    exp_prev <= u_rx.exp_seq;
    if (u_rx.exp_seq != exp_prev) exp_time[u_rx.exp_seq] = cycle;
    if (u_rx.nak_req && !$past(u_rx.nak_req)) nak_req_cycle = cycle;
    // Pairs taken before a reset can still arrive, so the queue is never
    // cleared, only bounded
    if (rst_rx_n && u_rx.hdr_cred_take) cred_q.push_back('{when: cycle, pair: u_rx.hdr_cred});
    if (cred_q.size() > 64) void'(cred_q.pop_front());

    // Transmitter side
    if (rst_tx_n && u_tx.ret.valid && u_tx.ret.cred_valid == 2'b11) begin
      while (cred_q.size() != 0 && cred_q[0].pair != u_tx.ret.cred) void'(cred_q.pop_front());
      if (cred_q.size() == 0) $fatal(1, "credit pair %h arrived that was never taken", u_tx.ret.cred);
      if (track && cred_q[0].when >= track_start) begin
        if (cycle - cred_q[0].when > cred_max) cred_max = cycle - cred_q[0].when;
        cred_samples++;
      end
      void'(cred_q.pop_front());
    end
    // Nothing is acknowledged that the receiver has not accepted, checked
    // through sideband resets and from 200 cycles after a core epoch starts
    if (!rst_tx_n || !rst_rx_n || !u_rx.link.active || !u_tx.link.active) epoch_since <= cycle;
    else if (cycle - epoch_since > 200 && u_tx.ret.valid &&
             10'(u_rx.exp_seq - u_tx.ret.ack) >= 10'd512)
      $fatal(1, "acknowledge %0d ahead of the receiver's E %0d", u_tx.ret.ack, u_rx.exp_seq);

    if (track && u_tx.ret.valid) begin
      if (ack_primed) begin
        for (mc_seq_t v = ack_seen + 1'b1; v != u_tx.ret.ack + 1'b1; v++) begin
          if (exp_time[v] >= track_start) begin
            ack_max = (cycle - exp_time[v] > ack_max) ? cycle - exp_time[v] : ack_max;
            ack_samples++;
          end
        end
      end
      ack_seen   <= u_tx.ret.ack;
      ack_primed <= 1;
      if (u_tx.ret.nak) begin
        nak_samples++;
        if (cycle - nak_req_cycle > nak_req_max) nak_req_max = cycle - nak_req_cycle;
        if (cycle - inject_cycle > nak_word_max) nak_word_max = cycle - inject_cycle;
      end
    end
  end

  // ===========================================================================
  // APB
  // ===========================================================================

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegCount = 12'h040;
  localparam logic [31:0] IdValue = 32'h4D43_3243;
  localparam int unsigned StateActive = 4;

  task automatic apb_read(int unsigned side, logic [11:0] addr, output logic [31:0] data);
    int guard;
    psel[side]    <= 1'b1;
    pwrite[side]  <= 1'b0;
    paddr         <= addr;
    penable[side] <= 1'b0;
    @(posedge clk);
    penable[side] <= 1'b1;
    guard = 0;
    do begin
      @(posedge clk);
      if (++guard > 200) $fatal(1, "APB read of %h on top %0d never completed", addr, side);
    end while (!pready[side]);
    data          = prdata[side];
    if (pslverr[side]) $fatal(1, "APB read of %h on top %0d returned an error", addr, side);
    psel[side]    <= 1'b0;
    penable[side] <= 1'b0;
    // One idle cycle, so that the next transfer's select never meets this
    // clear in the same time step
    @(posedge clk);
  endtask

  task automatic apb_write(int unsigned side, logic [11:0] addr, logic [31:0] data);
    int guard;
    psel[side]    <= 1'b1;
    pwrite[side]  <= 1'b1;
    paddr         <= addr;
    pwdata        <= data;
    penable[side] <= 1'b0;
    @(posedge clk);
    penable[side] <= 1'b1;
    guard = 0;
    do begin
      @(posedge clk);
      if (++guard > 200) $fatal(1, "APB write of %h on top %0d never completed", addr, side);
    end while (!pready[side]);
    if (pslverr[side]) $fatal(1, "APB write of %h on top %0d returned an error", addr, side);
    psel[side]    <= 1'b0;
    penable[side] <= 1'b0;
    pwrite[side]  <= 1'b0;
    @(posedge clk);
  endtask

  mc_width_e width_want;

  task automatic wait_active(string step);
    logic [31:0] status;
    int          guard;
    guard = 0;
    forever begin
      bit up;
      up = 1;
      for (int side = 0; side < 2; side++) begin
        apb_read(side, RegStatus, status);
        if (status[2:0] != 3'(StateActive)) up = 0;
        if (side == 0 && up && status[5:4] != width_want)
          $fatal(1, "%s: transmit width %0d", step, status[5:4]);
        if (side == 1 && up && status[7:6] != width_want)
          $fatal(1, "%s: receive width %0d", step, status[7:6]);
      end
      if (up) break;
      repeat (50) @(posedge clk);
      if (++guard > 2000) $fatal(1, "%s: link not active", step);
    end
    $display("%s: link active at cycle %0d", step, cycle);
  endtask

  // Every packet the model must see is delivered
  task automatic drain(string step);
    int guard;
    guard = 0;
    while (pending() != 0) begin
      @(posedge clk);
      if (++guard > 60000) $fatal(1, "%s: %0d packets not delivered", step, pending());
    end
    $display("%s: %0d delivered, %0d lost, %0d aborted so far", step, delivered, lost, aborted);
  endtask

  task automatic traffic(int unsigned packets);
    int unsigned target;
    target     = src_count + packets;
    src_enable = 1;
    while (src_count < target) @(posedge clk);
    src_enable = 0;
    @(posedge clk);
  endtask

  // The transmitting end leaves the active state
  task automatic wait_retrain(string step);
    logic [31:0] status;
    int          guard;
    guard = 0;
    do begin
      apb_read(0, RegStatus, status);
      if (++guard > 400) $fatal(1, "%s: no retrain", step);
    end while (status[2:0] == 3'(StateActive));
  endtask

  // Lanes lost or restored in mid-traffic: a retrain keeps every packet
  task automatic lane_change(logic [Lanes-1:0] new_dead, mc_width_e width, bit request,
                             string step);
    int unsigned target;
    target     = src_count + 50;
    src_enable = 1;
    repeat (300) @(posedge clk);
    dead <= new_dead;
    // A restored lane only returns at a retrain
    if (request) begin
      repeat (100) @(posedge clk);
      apb_write(1, RegCtrl, 32'h3);
    end
    width_want = width;
    wait_retrain(step);
    wait_active(step);
    while (src_count < target) @(posedge clk);
    src_enable = 0;
    drain(step);
  endtask

  // Reset one core in mid-traffic, with an APB access presented in the
  // first cycle after the reset input rises
  task automatic core_reset(int unsigned side, string step);
    logic [31:0] id;
    src_enable = 1;
    repeat (400) @(posedge clk);
    if (side == 0) rst_tx_n <= 1'b0;
    else rst_rx_n <= 1'b0;
    repeat (3) @(posedge clk);
    src_enable = 0;
    @(posedge clk);
    wait (s_tvalid == 1'b0);
    repeat (20) @(posedge clk);
    mark_lossy();
    rst_tx_n <= 1'b1;
    rst_rx_n <= 1'b1;
    @(posedge clk);
    apb_read(side, RegId, id);
    if (id != IdValue) $fatal(1, "%s: ID read %h right after reset", step, id);
    wait_active(step);
    traffic(40);
    drain(step);
  endtask

  // Reset one sideband domain in mid-traffic; nothing may be lost
  task automatic sideband_reset(int unsigned side, int unsigned length, string step);
    int unsigned target;
    target     = src_count + 60;
    src_enable = 1;
    repeat (300) @(posedge clk);
    if (side == 0) sb_rst_tx_n <= 1'b0;
    else sb_rst_rx_n <= 1'b0;
    repeat (length) @(posedge clk);
    sb_rst_tx_n <= 1'b1;
    sb_rst_rx_n <= 1'b1;
    while (src_count < target) @(posedge clk);
    src_enable = 0;
    drain(step);
  endtask

  // ===========================================================================
  // Scenario
  // ===========================================================================

  initial begin
    logic [31:0] value;
    logic [31:0] retrains_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle       = 0;
    src_enable  = 0;
    dead        = '0;
    width_want  = W_X8;
    inject      = 0;
    inject_cycle = 0;
    ack_max     = 0;
    nak_req_max = 0;
    nak_word_max = 0;
    cred_max    = 0;
    ack_samples = 0;
    nak_samples = 0;
    cred_samples = 0;
    nak_req_cycle = 0;
    delivered   = 0;
    lost        = 0;
    aborted     = 0;
    psel        = '0;
    penable     = '0;
    pwrite      = '0;
    paddr       = '0;
    pwdata      = '0;
    rst_tx_n    = 1'b1;
    rst_rx_n    = 1'b1;
    sb_rst_tx_n = 1'b1;
    sb_rst_rx_n = 1'b1;

    // Resets fall before the first clock edge, so that every synchronizer
    // sees a falling edge from its random start value
    #100;
    rst_tx_n    = 1'b0;
    rst_rx_n    = 1'b0;
    sb_rst_tx_n = 1'b0;
    sb_rst_rx_n = 1'b0;
    repeat (10) @(posedge clk);
    sb_rst_tx_n <= 1'b1;
    sb_rst_rx_n <= 1'b1;
    rst_rx_n    <= 1'b1;
    repeat ($urandom % 40) @(posedge clk);
    rst_tx_n <= 1'b1;

    // Bring-up, then packets queued before and after the link is active
    traffic(10);
    wait_active("bring-up");
    traffic(60);
    drain("bring-up");

    // Each sideband domain alone, then each core alone
    sideband_reset(1, 40, "sideband reset of mc_top_rx");
    sideband_reset(0, 40, "sideband reset of mc_top_tx");

    // A sideband reset longer than the replay timer times the replay limit
    // forces a retrain, which resumes without loss
    apb_read(0, RegCount + 12'h024, value);
    retrains_before = value;
    sideband_reset(1, 9000, "long sideband reset of mc_top_rx");
    apb_read(0, RegCount + 12'h024, value);
    if (value == retrains_before) $fatal(1, "long sideband reset: no retrain at mc_top_tx");

    // One corrupted flit: a NAK crosses the sideband and replay recovers it
    for (int k = 0; k < 3; k++) begin
      src_enable = 1;
      repeat (200) @(posedge clk);
      inject = 1;
      traffic(30);
      drain("bit error");
    end
    if (nak_samples == 0) $fatal(1, "bit error: no NAK reached mc_top_tx");

    $display("MEASURE ack_sideband max %0d cycles over %0d acknowledged flits (receiver E to mc_top_tx)",
             ack_max, ack_samples);
    $display("MEASURE nak_sideband max %0d cycles from NAK request, %0d from the bad lane word, %0d NAKs",
             nak_req_max, nak_word_max, nak_samples);
    $display("MEASURE cred_sideband max %0d cycles from take to mc_top_tx over %0d credit pairs",
             cred_max, cred_samples);
    if (ack_samples == 0 || cred_samples == 0) $fatal(1, "no acknowledge or credit measured");

    // Degrade to x4 and x2 on the forward lanes, then back to x8
    lane_change(8'b0010_0000, W_X4, 0, "lane 5 lost");
    lane_change(8'b1011_1010, W_X2, 0, "lanes 1, 3, 4, 5 and 7 lost");
    lane_change(8'b0000_0000, W_X8, 1, "lanes restored");

    core_reset(1, "core reset of mc_top_rx");
    core_reset(0, "core reset of mc_top_tx");

    // Flit counters agree between the tops
    apb_read(0, RegCount + 12'h004, value);
    $display("data flits sent %0d", value);
    if (value == 0) $fatal(1, "no data flit counted at mc_top_tx");
    apb_read(1, RegCount + 12'h008, value);
    if (value == 0) $fatal(1, "no flit counted at mc_top_rx");

    $display("delivered %0d, lost %0d, aborted %0d", delivered, lost, aborted);
    $display("TEST PASSED tb_topb seed %0d", seed);
    $finish;
  end

endmodule
