// =============================================================================
// mc_sched_bank.sv : staged counts, deficits and quanta of a channel bank
// =============================================================================

module mc_sched_bank
  import mc_pkg::*;
#(
    parameter mc_cfg_t     CFG   = CFG_A,
    parameter int unsigned CHANS = 32
) (
    input  logic             clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             init,
    input  logic [CHANS-1:0] stage_hit,
    input  logic             stage_two,
    input  logic [CHANS-1:0] grant_hit,
    input  logic             grant_two,
    input  logic             grant_bulk,
    input  logic             grant_refill,
    input  logic [CHANS-1:0] bulk_req,
    input  logic [CHANS-1:0] quantum_wr,
    input  logic [     15:0] quantum_wdata,
    input  logic [CHANS-1:0] quantum_rd,
    output logic [     15:0] quantum_rdata,
    output logic [CHANS-1:0] has_one,
    output logic [CHANS-1:0] has_two,
    output logic [CHANS-1:0] drr_pos
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned CountW = $clog2(CFG.tx_cells + 1);
  localparam int unsigned DeficitW = 18;
  localparam int unsigned RecCharge = CellBytes + RecHdrBytes;

  localparam logic [15:0] QuantumMin = 16'(2 * RecCharge);

  typedef logic [CountW-1:0] count_t;
  typedef logic signed [DeficitW-1:0] deficit_t;
  typedef logic signed [2:0] step_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  count_t          count_q  [CHANS];
  deficit_t        deficit_q[CHANS];
  logic     [15:0] quantum_q[CHANS];

  always_comb begin
    for (int c = 0; c < CHANS; c++) begin
      has_one[c] = count_q[c] != '0;
      has_two[c] = |count_q[c][CountW-1:1];
      drr_pos[c] = !deficit_q[c][DeficitW-1] && (deficit_q[c] != '0);
    end
  end

  // ===========================================================================
  // Staged counts
  // ===========================================================================

  // Staged counts move by at most two either way, so each channel adds one
  // small signed step
  step_t  count_step[CHANS];
  count_t count_next[CHANS];

  always_comb begin
    for (int c = 0; c < CHANS; c++) begin
      count_step[c] = (stage_hit[c] ? (stage_two ? step_t'(2) : step_t'(1)) : step_t'(0)) -
          (grant_hit[c] ? (grant_two ? step_t'(2) : step_t'(1)) : step_t'(0));
      count_next[c] = count_q[c] + count_t'(count_step[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANS; c++) count_q[c] <= '0;
    end else begin
      for (int c = 0; c < CHANS; c++) count_q[c] <= count_next[c];
    end
  end

  // ===========================================================================
  // Deficits
  // ===========================================================================

  // The sum with the quantum is formed from flops ahead of the pick, and the
  // grant only selects it and subtracts the charge
  deficit_t refilled    [CHANS];
  deficit_t deficit_base[CHANS];
  deficit_t charge      [CHANS];
  deficit_t deficit_next[CHANS];

  always_comb begin
    for (int c = 0; c < CHANS; c++) begin
      refilled[c] = deficit_q[c] + deficit_t'(quantum_q[c]);
      deficit_base[c] = (grant_refill && bulk_req[c]) ? refilled[c] : deficit_q[c];
      charge[c] = !(grant_bulk && grant_hit[c]) ? '0 :
          (grant_two ? deficit_t'(2 * RecCharge) : deficit_t'(RecCharge));
      deficit_next[c] = has_one[c] ? deficit_base[c] - charge[c] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANS; c++) deficit_q[c] <= '0;
    end else if (init) begin
      for (int c = 0; c < CHANS; c++) deficit_q[c] <= '0;
    end else begin
      for (int c = 0; c < CHANS; c++) deficit_q[c] <= deficit_next[c];
    end
  end

  // ===========================================================================
  // Quanta
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANS; c++) quantum_q[c] <= DefQuantumBytes;
    end else begin
      for (int c = 0; c < CHANS; c++) begin
        if (quantum_wr[c]) quantum_q[c] <= quantum_wdata;
      end
    end
  end

  always_comb begin
    quantum_rdata = '0;
    for (int c = 0; c < CHANS; c++) begin
      quantum_rdata |= quantum_q[c] & {16{quantum_rd[c]}};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic counts_ok;
  logic deficits_ok;

  always_comb begin
    counts_ok   = 1'b1;
    deficits_ok = 1'b1;
    for (int c = 0; c < CHANS; c++) begin
      if (grant_hit[c] && !has_one[c]) counts_ok = 1'b0;
      if (grant_hit[c] && grant_two && !has_two[c]) counts_ok = 1'b0;
      if (stage_hit[c] && (count_q[c] > count_t'(CFG.tx_cells - 2))) counts_ok = 1'b0;
      if (quantum_q[c] < QuantumMin) deficits_ok = 1'b0;
      if (deficit_q[c] < -deficit_t'(2 * RecCharge - 1)) deficits_ok = 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) counts_ok);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_hit));

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(quantum_wr));

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(quantum_rd));

  // Deficit bounds that the quantum minimum guarantees
  assert property (@(posedge clk) disable iff (!rst_n) deficits_ok);

endmodule
