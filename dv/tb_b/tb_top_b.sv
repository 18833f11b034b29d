// =============================================================================
// tb_top_b.sv : build B tops joined by lanes and sideband
// =============================================================================

module tb_top_b;
  import mc_pkg::*;
  import tb_pkg::*;
  import tb_b_pkg::*;

  timeunit 1ps; timeprecision 1ps;

`ifdef MC_REDUCED
  localparam int unsigned N = CFG_REDUCED.channels;
`else
  localparam int unsigned N = CFG_B.channels;
`endif
  localparam int unsigned SbClockDelayPs = 2000;
  localparam longint CycleLimit = 2_000_000;

  logic clk = 1'b0;
  always #1500 clk = ~clk;

  tb_env                                env = new();
  tb_sideband_monitor                   sb_seen = new("sideband at mc_top_tx", 1);
  tb_sideband_monitor                   sb_sent = new("sideband at mc_top_rx", 0);
  tb_sideband_errors                    sb_errors = new();
  tb_sb_checker                         sb_check = new();

  // ===========================================================================
  // Top signals, tx is index 0 and rx index 1 where both have the port
  // ===========================================================================

  logic                                 rst_n                                     [2];
  logic                                 s_tvalid;
  logic                                 s_tready;
  logic               [      BeatW-1:0] s_tdata;
  logic               [  BeatBytes-1:0] s_tkeep;
  logic                                 s_tlast;
  logic               [      ChanW-1:0] s_tdest;
  logic               [            0:0] s_tuser;
  logic               [          N-1:0] tx_chan_ready;
  logic                                 m_tvalid;
  logic                                 m_tready;
  logic               [      BeatW-1:0] m_tdata;
  logic               [  BeatBytes-1:0] m_tkeep;
  logic                                 m_tlast;
  logic               [      ChanW-1:0] m_tdest;
  logic               [            1:0] m_tuser;
  logic               [          N-1:0] rx_chan_ready;
  logic               [Lanes*LaneW-1:0] phy_tx_data;
  logic                                 phy_tx_valid;
  logic                                 phy_tx_ready;
  logic               [Lanes*LaneW-1:0] phy_rx_data;
  logic               [      Lanes-1:0] phy_rx_valid;
  logic               [      Lanes-1:0] phy_rx_lock;
  logic                                 phy_rx_ready;
  logic                                 psel                                      [2];
  logic                                 penable                                   [2];
  logic                                 pwrite                                    [2];
  logic               [           11:0] paddr                                     [2];
  logic               [           31:0] pwdata                                    [2];
  logic               [            3:0] pstrb                                     [2];
  logic               [            2:0] pprot                                     [2];
  logic               [           31:0] prdata                                    [2];
  logic                                 pready                                    [2];
  logic                                 pslverr                                   [2];
  logic                                 irq                                       [2];

  // Sideband
  logic                                 sb_clk;
  logic                                 sb_rst_n;
  logic                                 sb_rx_rst_n;
  logic                                 sb_rst_pin_n;
  logic                                 sb_rx_rst_pin_n;
  logic                                 sb_tx_clk;
  logic                                 sb_tx_sync;
  logic               [    SbWires-1:0] sb_tx_data;
  logic                                 sb_rx_clk;
  logic                                 sb_rx_sync;
  logic               [    SbWires-1:0] sb_rx_data;
  logic               [    SbWires-1:0] sb_wire_data;
  logic                                 sb_error_clk;
  logic               [    SbWires-1:0] sb_flip;

  // ===========================================================================
  // Instances
  // ===========================================================================

  // The reduced build takes the wrappers, as RTL or as netlists
`ifdef MC_REDUCED
  mc_top_tx_reduced u_tx (
`else
  mc_top_tx #(
      .CFG(CFG_B)
  ) u_tx (
`endif
      .clk          (clk),
      .rst_n        (rst_n[0]),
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
      .phy_tx_ready (phy_tx_ready),
      .sb_rx_clk    (sb_rx_clk),
      .sb_rx_rst_n  (sb_rx_rst_pin_n),
      .sb_rx_sync   (sb_rx_sync),
      .sb_rx_data   (sb_rx_data),
      .psel         (psel[0]),
      .penable      (penable[0]),
      .pwrite       (pwrite[0]),
      .paddr        (paddr[0]),
      .pwdata       (pwdata[0]),
      .pstrb        (pstrb[0]),
      .pprot        (pprot[0]),
      .prdata       (prdata[0]),
      .pready       (pready[0]),
      .pslverr      (pslverr[0]),
      .irq          (irq[0])
  );

`ifdef MC_REDUCED
  mc_top_rx_reduced u_rx (
`else
  mc_top_rx #(
      .CFG(CFG_B)
  ) u_rx (
`endif
      .clk          (clk),
      .rst_n        (rst_n[1]),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .m_axis_tdata (m_tdata),
      .m_axis_tkeep (m_tkeep),
      .m_axis_tlast (m_tlast),
      .m_axis_tdest (m_tdest),
      .m_axis_tuser (m_tuser),
      .rx_chan_ready(rx_chan_ready),
      .phy_rx_data  (phy_rx_data),
      .phy_rx_valid (phy_rx_valid),
      .phy_rx_lock  (phy_rx_lock),
      .phy_rx_ready (phy_rx_ready),
      .sb_clk       (sb_clk),
      .sb_rst_n     (sb_rst_pin_n),
      .sb_tx_clk    (sb_tx_clk),
      .sb_tx_sync   (sb_tx_sync),
      .sb_tx_data   (sb_tx_data),
      .psel         (psel[1]),
      .penable      (penable[1]),
      .pwrite       (pwrite[1]),
      .paddr        (paddr[1]),
      .pwdata       (pwdata[1]),
      .pstrb        (pstrb[1]),
      .pprot        (pprot[1]),
      .prdata       (prdata[1]),
      .pready       (pready[1]),
      .pslverr      (pslverr[1]),
      .irq          (irq[1])
  );

  // ===========================================================================
  // Sideband reset pins
  // ===========================================================================

  // Each pin follows its test request (sb_rst_n, sb_rx_rst_n) only after its
  // own clock has run PowerOnEdges rising edges. The forwarded clock reaches
  // mc_top_tx one wire delay late, and a synchronizer released before its
  // first edge would leave the logic behind it unreset.
  localparam int unsigned PowerOnEdges = 4;

  logic power_up = 1'b1;
  logic sb_powered = 1'b0;
  logic sb_rx_powered = 1'b0;

  assign sb_rst_pin_n    = power_up || (sb_powered && sb_rst_n);
  assign sb_rx_rst_pin_n = power_up || (sb_rx_powered && sb_rx_rst_n);

  // Released after a falling edge, away from the sampling edge
  initial begin
    repeat (PowerOnEdges) @(posedge sb_clk);
    @(negedge sb_clk);
    sb_powered = 1'b1;
  end

  initial begin
    repeat (PowerOnEdges) @(posedge sb_rx_clk);
    @(negedge sb_rx_clk);
    sb_rx_powered = 1'b1;
  end

  // ===========================================================================
  // Sideband model
  // ===========================================================================

  // Source clock, set by the test at time zero
  int unsigned sb_half_ps = 4000;
  int unsigned sb_phase_ps = 1234;
  int unsigned sb_wire_ps = 3000;

  initial begin
    sb_clk = 1'b0;
    #1;
    #(sb_phase_ps);
    forever #(sb_half_ps) sb_clk = ~sb_clk;
  end

  // Wire delays are transport delays, one process per change
  initial
    forever begin
      logic [SbWires:0] value;
      @(sb_tx_sync or sb_tx_data);
      value = {sb_tx_sync, sb_tx_data};
      fork
        begin
          automatic logic [SbWires:0] held = value;
          #(sb_wire_ps) {sb_rx_sync, sb_wire_data} = held;
        end
      join_none
    end

  initial
    forever begin
      logic value;
      @(sb_tx_clk);
      value = sb_tx_clk;
      fork
        begin
          automatic logic held = value;
          #(sb_wire_ps + SbClockDelayPs / 2) sb_error_clk = held;
        end
        begin
          automatic logic held = value;
          #(sb_wire_ps + SbClockDelayPs) sb_rx_clk = held;
        end
      join_none
    end

  // Bit errors are placed between the data change and the sampling edge
  initial sb_flip = '0;
  always @(sb_error_clk) sb_flip = sb_errors.flip(sb_error_clk === 1'b1, sb_rx_sync === 1'b1);
  assign sb_rx_data = sb_wire_data ^ sb_flip;

  // Time at which the edge now sampled left mc_top_rx
  function automatic longint sb_left_ps();
    return longint'($time) - longint'(sb_wire_ps) - longint'(SbClockDelayPs);
  endfunction

  // Frames as sent and as received, sampled where mc_top_tx samples them
  always @(sb_rx_clk) begin
    if (sb_rx_clk !== 1'bx) begin
      sb_check.sent_edge(sb_rx_clk, sb_rx_sync === 1'b1, sb_wire_data);
      sb_check.seen_edge(sb_rx_clk, sb_rx_sync === 1'b1, sb_rx_data, !sb_rx_rst_pin_n);
      sb_sent.edge_in(sb_rx_clk, sb_rx_sync === 1'b1, sb_wire_data, sb_left_ps());
      if (sb_rx_rst_pin_n) sb_seen.edge_in(sb_rx_clk, sb_rx_sync === 1'b1, sb_rx_data, sb_left_ps());
      else sb_seen.edge_index = -1;
    end
  end

  // Both core resets fall in the same time step when the tops are reset
  // together, and mc_top_tx then decides
  always @(negedge rst_n[0]) sb_seen.core_reset(1, longint'($time));
  always @(negedge rst_n[1]) if (rst_n[0]) sb_seen.core_reset(0, longint'($time));
  always @(negedge rst_n[0]) sb_check.core_reset(1);
  always @(negedge rst_n[1]) sb_check.core_reset(0);

  // Sync and data stay low during a sideband reset of mc_top_rx, once the
  // reset has reached the output registers
  int unsigned sb_reset_edges;
  always @(posedge sb_clk) begin
    if (!sb_rst_pin_n) begin
      sb_reset_edges++;
      if (sb_reset_edges > 2 && (sb_tx_sync !== 1'b0 || sb_tx_data !== '0))
        tb_fail($sformatf("sideband reset of mc_top_rx: sync %b data %b", sb_tx_sync, sb_tx_data));
    end else begin
      sb_reset_edges = 0;
    end
  end

  // No frame starts during a core reset of mc_top_rx once the frame built
  // before it has left, because the training body cannot cross
  int unsigned rx_core_reset_edges;
  always @(posedge sb_clk) begin
    if (!rst_n[1]) begin
      rx_core_reset_edges++;
      if (rx_core_reset_edges > 12 && sb_tx_sync === 1'b1)
        tb_fail("frame started at mc_top_rx during its core reset");
    end else begin
      rx_core_reset_edges = 0;
    end
  end

  // ===========================================================================
  // Cycle step
  // ===========================================================================

  function automatic tb_dut_out_t sample_tx();
    tb_dut_out_t o = '0;
    o.s_tready      = s_tready;
    o.tx_chan_ready = tx_chan_ready;
    o.phy_tx_data   = phy_tx_data;
    o.phy_tx_valid  = phy_tx_valid;
    o.prdata        = prdata[0];
    o.pready        = pready[0];
    o.pslverr       = pslverr[0];
    o.irq           = irq[0];
    return o;
  endfunction

  function automatic tb_dut_out_t sample_rx();
    tb_dut_out_t o = '0;
    o.m_tvalid = m_tvalid;
    o.m_tdata  = m_tdata;
    o.m_tkeep  = m_tkeep;
    o.m_tlast  = m_tlast;
    o.m_tdest  = m_tdest;
    o.m_tuser  = m_tuser;
    o.prdata   = prdata[1];
    o.pready   = pready[1];
    o.pslverr  = pslverr[1];
    o.irq      = irq[1];
    return o;
  endfunction

  // The build A monitor of the return direction sees no flits. It stands in
  // as the peer of the forward monitor and follows its epoch.
  function automatic void join_sideband();
    sb_seen.mon    = env.monitor[0];
    sb_seen.shadow = env.monitor[1];
    sb_sent.mon    = env.monitor[0];
    sb_sent.shadow = env.monitor[1];
    sb_sent.checks  = sb_check;
    sb_check.mon    = env.monitor[0];
    sb_check.lane   = env.lane[0];
    sb_check.sink   = env.sink[1];
    env.monitor[0].tap = sb_check;
  endfunction

  initial begin
    join_sideband();
    for (int i = 0; i < 2; i++) begin
      rst_n[i]   = 1'b1;
      psel[i]    = 1'b0;
      penable[i] = 1'b0;
      pwrite[i]  = 1'b0;
      paddr[i]   = '0;
      pwdata[i]  = '0;
      pstrb[i]   = '0;
      pprot[i]   = '0;
    end
    s_tvalid      = 1'b0;
    s_tdata       = '0;
    s_tkeep       = '0;
    s_tlast       = 1'b0;
    s_tdest       = '0;
    s_tuser       = '0;
    m_tready      = 1'b0;
    rx_chan_ready = '1;
    phy_tx_ready  = 1'b0;
    phy_rx_data   = '0;
    phy_rx_valid  = '0;
    phy_rx_lock   = '0;
    phy_rx_ready  = 1'b0;

    // The sideband requests start low, as the tests also write them low at
    // time zero
    sb_rst_n    = 1'b0;
    sb_rx_rst_n = 1'b0;

    // Every reset pin starts high and falls at 100 ps, before any clock edge,
    // so that each reset flop and synchronizer sees a falling edge from its
    // random start value
    #100;
    for (int i = 0; i < 2; i++) rst_n[i] = 1'b0;
    power_up = 1'b0;
  end

  // Outputs are taken at the falling edge, where they have settled for the
  // cycle that ends at the next rising edge. Sampling at the rising edge
  // itself raced with the sideband processes.
  tb_dut_out_t out_tx;
  tb_dut_out_t out_rx;
  logic [1:0] out_reset;

  always @(negedge clk) begin
    out_tx    = sample_tx();
    out_rx    = sample_rx();
    out_reset = {!rst_n[1], !rst_n[0]};
  end

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    if (tb_cycle > CycleLimit) tb_fail($sformatf("cycle limit of %0d reached", CycleLimit));
    trace_ports();
    env.step(tb_cycle, out_tx, out_rx, out_reset);
    interleave_step(out_tx.tx_chan_ready);
    sb_seen.core_step(tb_cycle);
    sb_check.wire_cycles = (sb_wire_ps + SbClockDelayPs) / 3000;
    sb_check.core_step(tb_cycle, out_tx.phy_tx_data, out_rx.m_tdest, out_rx.m_tkeep);
    for (int i = 0; i < 2; i++) begin
      rst_n[i]   <= env.rst_n[i];
      psel[i]    <= env.apb[i].psel;
      penable[i] <= env.apb[i].penable;
      pwrite[i]  <= env.apb[i].pwrite;
      paddr[i]   <= env.apb[i].paddr;
      pwdata[i]  <= env.apb[i].pwdata;
      pstrb[i]   <= env.apb[i].pstrb;
    end
    s_tvalid      <= env.source[0].tvalid;
    s_tdata       <= env.source[0].tdata;
    s_tkeep       <= env.source[0].tkeep;
    s_tlast       <= env.source[0].tlast;
    s_tdest       <= env.source[0].tdest;
    s_tuser       <= env.source[0].tuser;
    m_tready      <= env.sink[1].tready;
    rx_chan_ready <= env.sink[1].chan_ready;
    phy_tx_ready  <= env.phy_tx_ready[0];
    phy_rx_data   <= env.lane[0].rx_data;
    phy_rx_valid  <= env.lane[0].rx_valid;
    phy_rx_lock   <= env.lane[0].rx_lock;
    phy_rx_ready  <= env.lane[0].rx_ready;
  end

  // ===========================================================================
  // Port trace between +trace_from and +trace_to
  // ===========================================================================

  longint trace_from = -1;
  longint trace_to = -1;
  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  function automatic void trace_ports();
    if (tb_cycle < trace_from || tb_cycle > trace_to) return;
    $display("[%0d] in v%b r%b d%0d l%b k%h data %h | out v%b r%b d%0d l%b u%0d k%h data %h cr %b",
             tb_cycle, s_tvalid, s_tready, s_tdest, s_tlast, s_tkeep, s_tdata[63:0], m_tvalid,
             m_tready, m_tdest, m_tlast, m_tuser, m_tkeep, m_tdata[63:0], rx_chan_ready[m_tdest]);
    if (phy_tx_valid) $display("[%0d] lanes %h", tb_cycle, phy_tx_data[127:0]);
  endfunction

  tb_b_cover u_cover (.clk(clk));

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "tb_tests_b.svh"

endmodule
