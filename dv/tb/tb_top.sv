// =============================================================================
// tb_top.sv : two build A tops joined through the lane model
// =============================================================================

module tb_top;
  import mc_pkg::*;
  import tb_pkg::*;

  timeunit 1ps; timeprecision 1ps;

`ifdef MC_REDUCED
  localparam int unsigned N = CFG_REDUCED.channels;
`else
  localparam int unsigned N = CFG_A.channels;
`endif

  logic clk = 1'b0;
  always #1500 clk = ~clk;

  tb_env env = new();

  // ===========================================================================
  // Instance signals, index 0 is A and 1 is B
  // ===========================================================================

  logic                   rst_n         [2];
  logic                   s_tvalid      [2];
  logic                   s_tready      [2];
  logic [BeatW-1:0]       s_tdata       [2];
  logic [BeatBytes-1:0]   s_tkeep       [2];
  logic                   s_tlast       [2];
  logic [ChanW-1:0]       s_tdest       [2];
  logic [0:0]             s_tuser       [2];
  logic [N-1:0]           tx_chan_ready [2];
  logic                   m_tvalid      [2];
  logic                   m_tready      [2];
  logic [BeatW-1:0]       m_tdata       [2];
  logic [BeatBytes-1:0]   m_tkeep       [2];
  logic                   m_tlast       [2];
  logic [ChanW-1:0]       m_tdest       [2];
  logic [1:0]             m_tuser       [2];
  logic [N-1:0]           rx_chan_ready [2];
  logic [Lanes*LaneW-1:0] phy_tx_data   [2];
  logic                   phy_tx_valid  [2];
  logic                   phy_tx_ready  [2];
  logic [Lanes*LaneW-1:0] phy_rx_data   [2];
  logic [Lanes-1:0]       phy_rx_valid  [2];
  logic [Lanes-1:0]       phy_rx_lock   [2];
  logic                   phy_rx_ready  [2];
  logic                   psel          [2];
  logic                   penable       [2];
  logic                   pwrite        [2];
  logic [11:0]            paddr         [2];
  logic [31:0]            pwdata        [2];
  logic [3:0]             pstrb         [2];
  logic [2:0]             pprot         [2];
  logic [31:0]            prdata        [2];
  logic                   pready        [2];
  logic                   pslverr       [2];
  logic                   irq           [2];

  // ===========================================================================
  // Instances
  // ===========================================================================

  // The reduced build takes the wrapper, as RTL or as its netlist
  for (genvar i = 0; i < 2; i++) begin : g_dut
`ifdef MC_REDUCED
    mc_top_duplex_reduced u_dut (
`else
    mc_top_duplex #(
        .CFG(CFG_A)
    ) u_dut (
`endif
        .clk          (clk),
        .rst_n        (rst_n[i]),
        .s_axis_tvalid(s_tvalid[i]),
        .s_axis_tready(s_tready[i]),
        .s_axis_tdata (s_tdata[i]),
        .s_axis_tkeep (s_tkeep[i]),
        .s_axis_tlast (s_tlast[i]),
        .s_axis_tdest (s_tdest[i]),
        .s_axis_tuser (s_tuser[i]),
        .tx_chan_ready(tx_chan_ready[i]),
        .m_axis_tvalid(m_tvalid[i]),
        .m_axis_tready(m_tready[i]),
        .m_axis_tdata (m_tdata[i]),
        .m_axis_tkeep (m_tkeep[i]),
        .m_axis_tlast (m_tlast[i]),
        .m_axis_tdest (m_tdest[i]),
        .m_axis_tuser (m_tuser[i]),
        .rx_chan_ready(rx_chan_ready[i]),
        .phy_tx_data  (phy_tx_data[i]),
        .phy_tx_valid (phy_tx_valid[i]),
        .phy_tx_ready (phy_tx_ready[i]),
        .phy_rx_data  (phy_rx_data[i]),
        .phy_rx_valid (phy_rx_valid[i]),
        .phy_rx_lock  (phy_rx_lock[i]),
        .phy_rx_ready (phy_rx_ready[i]),
        .psel         (psel[i]),
        .penable      (penable[i]),
        .pwrite       (pwrite[i]),
        .paddr        (paddr[i]),
        .pwdata       (pwdata[i]),
        .pstrb        (pstrb[i]),
        .pprot        (pprot[i]),
        .prdata       (prdata[i]),
        .pready       (pready[i]),
        .pslverr      (pslverr[i]),
        .irq          (irq[i])
    );
  end

  // ===========================================================================
  // PHY transmit ready
  // ===========================================================================

  // The port takes the lane model's value one rising edge after the model set
  // it. A test that holds the port sets it at the falling edge instead, so that
  // the DUT and the wire monitor see a change at the same rising edge.
  logic phy_ready_model [2];
  logic phy_ready_test  [2];
  logic phy_ready_held  [2];

  for (genvar i = 0; i < 2; i++) begin : g_phy_ready
    assign phy_tx_ready[i] = phy_ready_held[i] ? phy_ready_test[i] : phy_ready_model[i];
  end

  // ===========================================================================
  // Cycle step
  // ===========================================================================

  function automatic tb_dut_out_t sample(int i);
    tb_dut_out_t o;
    o.s_tready      = s_tready[i];
    o.tx_chan_ready = tx_chan_ready[i];
    o.m_tvalid      = m_tvalid[i];
    o.m_tdata       = m_tdata[i];
    o.m_tkeep       = m_tkeep[i];
    o.m_tlast       = m_tlast[i];
    o.m_tdest       = m_tdest[i];
    o.m_tuser       = m_tuser[i];
    o.phy_tx_data   = phy_tx_data[i];
    o.phy_tx_valid  = phy_tx_valid[i];
    o.prdata        = prdata[i];
    o.pready        = pready[i];
    o.pslverr       = pslverr[i];
    o.irq           = irq[i];
    return o;
  endfunction

  // rst_n falls before the first edge so that every asynchronous reset sees
  // an edge from its random initial state
  initial begin
    for (int i = 0; i < 2; i++) begin
      rst_n[i]           = 1'b1;
      s_tvalid[i]        = 1'b0;
      s_tdata[i]         = '0;
      s_tkeep[i]         = '0;
      s_tlast[i]         = 1'b0;
      s_tdest[i]         = '0;
      s_tuser[i]         = '0;
      m_tready[i]        = 1'b0;
      rx_chan_ready[i]   = '1;
      phy_ready_model[i] = 1'b0;
      phy_ready_test[i]  = 1'b0;
      phy_ready_held[i]  = 1'b0;
      phy_rx_data[i]     = '0;
      phy_rx_valid[i]    = '0;
      phy_rx_lock[i]     = '0;
      phy_rx_ready[i]    = 1'b0;
      psel[i]            = 1'b0;
      penable[i]         = 1'b0;
      pwrite[i]          = 1'b0;
      paddr[i]           = '0;
      pwdata[i]          = '0;
      pstrb[i]           = '0;
      pprot[i]           = '0;
    end
    #100;
    for (int i = 0; i < 2; i++) rst_n[i] = 1'b0;
  end

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    env.step(tb_cycle, sample(0), sample(1), {!rst_n[1], !rst_n[0]});
    for (int i = 0; i < 2; i++) begin
      rst_n[i]           <= env.rst_n[i];
      s_tvalid[i]        <= env.source[i].tvalid;
      s_tdata[i]         <= env.source[i].tdata;
      s_tkeep[i]         <= env.source[i].tkeep;
      s_tlast[i]         <= env.source[i].tlast;
      s_tdest[i]         <= env.source[i].tdest;
      s_tuser[i]         <= env.source[i].tuser;
      m_tready[i]        <= env.sink[i].tready;
      rx_chan_ready[i]   <= env.sink[i].chan_ready;
      phy_ready_model[i] <= env.phy_tx_ready[i];
      psel[i]            <= env.apb[i].psel;
      penable[i]         <= env.apb[i].penable;
      pwrite[i]          <= env.apb[i].pwrite;
      paddr[i]           <= env.apb[i].paddr;
      pwdata[i]          <= env.apb[i].pwdata;
      pstrb[i]           <= env.apb[i].pstrb;
    end

    // Lane 0 model carries A to B, lane 1 model carries B to A
    phy_rx_data[1]  <= env.lane[0].rx_data;
    phy_rx_valid[1] <= env.lane[0].rx_valid;
    phy_rx_lock[1]  <= env.lane[0].rx_lock;
    phy_rx_ready[1] <= env.lane[0].rx_ready;
    phy_rx_data[0]  <= env.lane[1].rx_data;
    phy_rx_valid[0] <= env.lane[1].rx_valid;
    phy_rx_lock[0]  <= env.lane[1].rx_lock;
    phy_rx_ready[0] <= env.lane[1].rx_ready;
  end

  tb_cover u_cover (.clk(clk));

  // ===========================================================================
  // Tests
  // ===========================================================================

`include "tb_tests.svh"

endmodule
