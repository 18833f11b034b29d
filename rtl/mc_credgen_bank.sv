// =============================================================================
// mc_credgen_bank.sv : credit registers of one bank of channels
// =============================================================================

module mc_credgen_bank
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG   = CFG_A,
    parameter  int unsigned Chans = 32,
    localparam int unsigned CW    = CFG.cred_bits,
    localparam int unsigned Regs  = 5,
    localparam int unsigned Slots = 6
) (
    input  logic                          clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          init,
    // Update stage, one-hot per slot
    input  logic [Slots-1:0][  Chans-1:0] slot_sel,
    input  logic [Slots-1:0][Regs*CW-1:0] slot_regs,
    // Tables
    input  logic [Chans-1:0]              resv_we,
    input  logic [   CW-1:0]              resv_wdata,
    input  logic [Chans-1:0]              cap_we,
    input  logic [   CW-1:0]              cap_wdata,
    // Registers
    output logic [Chans-1:0][     CW-1:0] limit,
    output logic [Chans-1:0][     CW-1:0] unused,
    output logic [Chans-1:0][     CW-1:0] room,
    output logic [Chans-1:0][     CW-1:0] window,
    output logic [Chans-1:0][     CW-1:0] borrow,
    output logic [Chans-1:0][     CW-1:0] resv,
    output logic [Chans-1:0][     CW-1:0] cap
);

  typedef logic [CW-1:0] count_t;
  typedef logic [CW-2:0] half_t;

  // ===========================================================================
  // Channels
  // ===========================================================================

  // The slots compute every new value, so a channel only selects the result
  // of the slot that owns it.
  for (genvar c = 0; c < Chans; c++) begin : g_chan
    logic   [  Slots-1:0] sel;
    logic   [Regs*CW-1:0] regs_w;
    count_t               limit_new;
    count_t               unused_new;
    count_t               room_new;
    count_t               window_new;
    count_t               borrow_new;
    half_t                unused_bits;
    half_t                room_bits;
    half_t                window_bits;
    half_t                borrow_bits;

    always_comb begin
      for (int s = 0; s < Slots; s++) sel[s] = slot_sel[s][c];

      regs_w = '0;
      for (int s = 0; s < Slots; s++) regs_w |= sel[s] ? slot_regs[s] : '0;
    end

    assign {limit_new, unused_new, room_new, window_new, borrow_new} = regs_w;

    // U, D, T and B never exceed 2,047, so their top bit is not stored
    assign unused[c] = {1'b0, unused_bits};
    assign room[c] = {1'b0, room_bits};
    assign window[c] = {1'b0, window_bits};
    assign borrow[c] = {1'b0, borrow_bits};

    // Initialization keeps T and the occupied cells, so L and U restart at D
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit[c]    <= count_t'(DefResvCells);
        unused_bits <= half_t'(DefResvCells);
        room_bits   <= half_t'(DefResvCells);
        window_bits <= half_t'(DefResvCells);
        borrow_bits <= '0;
      end else begin
        if (sel != '0) begin
          limit[c]    <= limit_new;
          unused_bits <= unused_new[CW-2:0];
          room_bits   <= room_new[CW-2:0];
          window_bits <= window_new[CW-2:0];
          borrow_bits <= borrow_new[CW-2:0];
        end else if (init) begin
          limit[c]    <= room[c];
          unused_bits <= room_bits;
        end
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
  for (genvar c = 0; c < Chans; c++) begin : g_width_check
    a_top_bit_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_chan[c].sel != '0 |-> !g_chan[c].unused_new[CW-1] && !g_chan[c].room_new[CW-1] &&
      !g_chan[c].window_new[CW-1] && !g_chan[c].borrow_new[CW-1]);
  end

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
