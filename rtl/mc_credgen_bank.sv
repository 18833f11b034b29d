// =============================================================================
// mc_credgen_bank.sv : credit registers of one bank of channels
// =============================================================================

module mc_credgen_bank
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG   = CFG_A,
    parameter  int unsigned Chans = 32,
    localparam int unsigned CW    = CFG.cred_bits,
    localparam int unsigned RelW  = 6,
    localparam int unsigned StepW = RelW + 3,
    localparam int unsigned Slots = 6,
    localparam int unsigned Early = 3
) (
    input  logic                        clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        init,
    // Update stage, one-hot per slot
    input  logic [Slots-1:0][Chans-1:0] slot_sel,
    input  logic [Slots-1:0][StepW-1:0] limit_step,
    input  logic [Slots-1:0][StepW-1:0] unused_step,
    input  logic [Slots-1:0][StepW-1:0] room_step,
    input  logic [Slots-1:0][   CW-1:0] window_next,
    input  logic [Slots-1:0][   CW-1:0] borrow_next,
    // Early avail, one-hot per event
    input  logic [Early-1:0][Chans-1:0] early_sel,
    input  logic [Early-1:0][      1:0] early_avail,
    // Tables
    input  logic [Chans-1:0]            resv_we,
    input  logic [   CW-1:0]            resv_wdata,
    input  logic [Chans-1:0]            cap_we,
    input  logic [   CW-1:0]            cap_wdata,
    // Registers
    output logic [Chans-1:0][   CW-1:0] limit,
    output logic [Chans-1:0][   CW-1:0] unused,
    output logic [Chans-1:0][   CW-1:0] room,
    output logic [Chans-1:0][   CW-1:0] window,
    output logic [Chans-1:0][   CW-1:0] borrow,
    output logic [Chans-1:0][   CW-1:0] resv,
    output logic [Chans-1:0][   CW-1:0] cap,
    output logic [Chans-1:0]            avail_ge1,
    output logic [Chans-1:0]            avail_ge2
);

  typedef logic [CW-1:0] count_t;
  typedef logic [StepW-1:0] step_t;

  function automatic count_t widen(step_t value);
    return {{(CW - StepW) {value[StepW-1]}}, value};
  endfunction

  function automatic logic [1:0] at_least(count_t value);
    return {!value[CW-1] && (value[CW-2:1] != '0), !value[CW-1] && (value != '0)};
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================

  // L, U and D take the step of the owning slot through their own adder, so
  // the update stage reads only T and B. T and B take the slot's new value.
  for (genvar c = 0; c < Chans; c++) begin : g_chan
    logic   [Slots-1:0] sel;
    logic   [Early-1:0] early_hit;
    step_t              limit_add;
    step_t              unused_add;
    step_t              room_add;
    count_t             window_w;
    count_t             borrow_w;
    count_t             limit_w;
    count_t             unused_w;
    count_t             room_w;
    logic   [      1:0] early_w;

    always_comb begin
      for (int s = 0; s < Slots; s++) sel[s] = slot_sel[s][c];
      for (int e = 0; e < Early; e++) early_hit[e] = early_sel[e][c];

      limit_add  = '0;
      unused_add = '0;
      room_add   = '0;
      window_w   = '0;
      borrow_w   = '0;
      early_w    = '0;
      for (int s = 0; s < Slots; s++) begin
        limit_add |= sel[s] ? limit_step[s] : '0;
        unused_add |= sel[s] ? unused_step[s] : '0;
        room_add |= sel[s] ? room_step[s] : '0;
        window_w |= sel[s] ? window_next[s] : '0;
        borrow_w |= sel[s] ? borrow_next[s] : '0;
      end
      for (int e = 0; e < Early; e++) early_w |= early_hit[e] ? early_avail[e] : '0;

      limit_w  = limit[c] + widen(limit_add);
      unused_w = unused[c] + widen(unused_add);
      room_w   = room[c] + widen(room_add);
    end

    // Initialization keeps T and the occupied cells, so L and U restart at D
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit[c]     <= count_t'(DefResvCells);
        unused[c]    <= count_t'(DefResvCells);
        room[c]      <= count_t'(DefResvCells);
        window[c]    <= count_t'(DefResvCells);
        borrow[c]    <= '0;
        avail_ge1[c] <= DefResvCells >= 16'd1;
        avail_ge2[c] <= DefResvCells >= 16'd2;
      end else begin
        if (init) begin
          limit[c]  <= room_w;
          unused[c] <= room_w;
        end else if (sel != '0) begin
          limit[c]  <= limit_w;
          unused[c] <= unused_w;
        end
        if (sel != '0) begin
          room[c]   <= room_w;
          window[c] <= window_w;
          borrow[c] <= borrow_w;
        end

        if (early_hit != '0) {avail_ge2[c], avail_ge1[c]} <= early_w;
        else if (init) {avail_ge2[c], avail_ge1[c]} <= at_least(room_w);
        else if (sel != '0) {avail_ge2[c], avail_ge1[c]} <= at_least(unused_w);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        resv[c] <= count_t'(DefResvCells);
        cap[c]  <= count_t'(DefCapCells);
      end else begin
        if (resv_we[c]) resv[c] <= resv_wdata;
        if (cap_we[c]) cap[c] <= cap_wdata;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar s = 0; s < Slots; s++) begin : g_sel_check
    a_slot_sel_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_sel[s]));
  end

  a_resv_we_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(resv_we));

  a_cap_we_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cap_we));
`endif

endmodule
