// =============================================================================
// tb_env.svh : two tops, their traffic and the link between them
// =============================================================================

typedef struct packed {
  logic                 s_tready;
  logic [255:0]         tx_chan_ready;
  logic                 m_tvalid;
  logic [BeatW-1:0]     m_tdata;
  logic [63:0]          m_tkeep;
  logic                 m_tlast;
  logic [7:0]           m_tdest;
  logic [1:0]           m_tuser;
  logic [FlitW-1:0]     phy_tx_data;
  logic                 phy_tx_valid;
  logic [31:0]          prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 irq;
} tb_dut_out_t;

class tb_env;
  tb_link_model     model;
  tb_axis_source    source[2];
  tb_axis_sink      sink[2];
  tb_apb_driver     apb[2];
  tb_lane_model     lane[2];
  tb_wire_monitor   monitor[2];

  // Reset and PHY drive values
  bit               rst_n[2];
  bit               phy_tx_ready[2] = '{1, 1};
  int unsigned      phy_tx_ready_pct = 100;

  // Watchdog
  longint unsigned  watchdog_limit = 100000;

  // Outputs are not checked in the first cycles of simulation, where they
  // still hold their random initial values
  localparam int unsigned PowerUpCycles = 3;

  function new();
    model = new();
    for (int i = 0; i < 2; i++) begin
      source[i] = new(i, model);
      sink[i]   = new(i, model);
      apb[i]    = new(i);
      lane[i]   = new(i);
      monitor[i]   = new(i, model);
      model.monitor[i] = monitor[i];
    end
    monitor[0].peer = monitor[1];
    monitor[1].peer = monitor[0];
    for (int i = 0; i < 2; i++) begin
      monitor[i].lanes = lane[i];
      lane[i].mon      = monitor[i];
    end
  endfunction

  // Outputs that must be low while the instance is held in reset
  function void check_reset_outputs(longint cycle, int unsigned i, tb_dut_out_t o);
    if (o.s_tready || o.m_tvalid || o.phy_tx_valid || o.pready || o.irq || o.tx_chan_ready != '0)
      tb_fail($sformatf("inst %0d in reset: s_axis_tready %0d m_axis_tvalid %0d phy_tx_valid %0d pready %0d irq %0d tx_chan_ready %0d",
                        i, o.s_tready, o.m_tvalid, o.phy_tx_valid, o.pready, o.irq,
                        o.tx_chan_ready != '0));
  endfunction

  function void step(longint cycle, tb_dut_out_t out_a, tb_dut_out_t out_b, bit [1:0] in_reset);
    tb_dut_out_t out[2];
    out[0] = out_a;
    out[1] = out_b;
    if (cycle <= PowerUpCycles) return;
    for (int i = 0; i < 2; i++) begin
      bit tx_fire = out[i].phy_tx_valid && phy_tx_ready[i];
      if (in_reset[i] && cycle > PowerUpCycles) begin
        check_reset_outputs(cycle, i, out[i]);
        monitor[i].sender_reset();
      end
      source[i].step(cycle, out[i].s_tready, out[i].tx_chan_ready);
      if (!in_reset[i]) sink[i].step(cycle, out[i].m_tvalid, out[i].m_tdata, out[i].m_tkeep, out[i].m_tlast,
                   out[i].m_tdest, out[i].m_tuser);
      monitor[i].step(cycle, tx_fire, out[i].phy_tx_data);
      lane[i].step(cycle, tx_fire, out[i].phy_tx_data);
      apb[i].step(cycle, out[i].pready, out[i].prdata, out[i].pslverr);
      if (phy_tx_ready_pct < 100) phy_tx_ready[i] = ($urandom % 100) < phy_tx_ready_pct;
    end

    // Watchdog
    if (cycle - model.last_progress > watchdog_limit && busy())
      tb_fail($sformatf("watchdog: no acceptance or delivery for %0d cycles with traffic pending",
                        watchdog_limit));
  endfunction

  function bit busy();
    return !source[0].idle() || !source[1].idle() ||
           model.outstanding(0, 1) != 0 || model.outstanding(1, 1) != 0;
  endfunction

  function bit sources_idle();
    return source[0].idle() && source[1].idle();
  endfunction
endclass
