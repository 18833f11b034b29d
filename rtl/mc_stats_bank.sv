// =============================================================================
// mc_stats_bank.sv : small channel counters of one bank
// =============================================================================

module mc_stats_bank #(
    parameter int unsigned FIRST = 0,  // channel of the first row
    parameter int unsigned ROWS = 32,
    parameter type chan_t = logic [7:0],
    parameter type inc_t = logic,
    parameter type tx_small_t = logic,
    parameter type rx_small_t = logic,
    localparam int unsigned RowW = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    // Increments, and rows zeroed by a capture or a clear
    // Only the valid and channel fields of an increment are read
    /* verilator lint_off UNUSEDSIGNAL */
    input inc_t                 tx_inc_q,
    input inc_t                 rx_inc_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input tx_small_t            tx_next,
    input rx_small_t            rx_next,
    input logic      [ROWS-1:0] zero_hit,

    // Row of the increment and row of the capture
    input  logic      [RowW-1:0] tx_row,
    input  logic      [RowW-1:0] rx_row,
    input  logic      [RowW-1:0] capture_row,
    output tx_small_t            tx_rdata,
    output rx_small_t            rx_rdata,
    output tx_small_t            capture_tx,
    output rx_small_t            capture_rx
);

  tx_small_t tx_small_q[ROWS];
  rx_small_t rx_small_q[ROWS];

  // ===========================================================================
  // Rows
  // ===========================================================================

  for (genvar i = FIRST; i < FIRST + ROWS; i++) begin : g_small
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_small_q[i-FIRST] <= '0;
        rx_small_q[i-FIRST] <= '0;
      end else begin
        if (tx_inc_q.valid && tx_inc_q.chan == chan_t'(i)) begin
          tx_small_q[i-FIRST] <= tx_next;
        end else if (zero_hit[i-FIRST]) begin
          tx_small_q[i-FIRST] <= '0;
        end

        if (rx_inc_q.valid && rx_inc_q.chan == chan_t'(i)) begin
          rx_small_q[i-FIRST] <= rx_next;
        end else if (zero_hit[i-FIRST]) begin
          rx_small_q[i-FIRST] <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  assign tx_rdata   = tx_small_q[tx_row];
  assign rx_rdata   = rx_small_q[rx_row];
  assign capture_tx = tx_small_q[capture_row];
  assign capture_rx = rx_small_q[capture_row];

endmodule
