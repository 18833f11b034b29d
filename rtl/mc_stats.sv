// =============================================================================
// mc_stats.sv : per-channel packet and byte counters
// =============================================================================

module mc_stats
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter mc_half_e HALF = HALF_BOTH,
    parameter type beat_t = mc_stat_beat_t,
    parameter type req_t = mc_stat_req_t,
    parameter type clr_t = mc_stat_clr_t,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned ChW = $clog2(N)
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Port taps
    input beat_t tx_beat,
    input beat_t rx_beat,

    // Software read, held until rsp_valid
    input  logic        req_valid,
    input  req_t        req,
    output logic        rsp_valid,
    output logic [63:0] rsp_value,

    input clr_t clr
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  // A channel is flushed at least every 1,024 cycles and gains at most one
  // packet and 64 bytes per cycle, so 11 and 17 bits hold twice that.
  localparam int unsigned SmallPktW = 11;
  localparam int unsigned SmallByteW = 17;
  localparam int unsigned LenW = $clog2(BeatBytes + 1);

  localparam logic HasTx = HALF != HALF_RX;
  localparam logic HasRx = HALF != HALF_TX;

  typedef logic [ChW-1:0] chan_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [SmallPktW-1:0] small_pkt_t;
  typedef logic [SmallByteW-1:0] small_byte_t;

  typedef struct packed {
    small_byte_t bytes;
    small_pkt_t  pkts;
  } tx_small_t;

  typedef struct packed {
    small_pkt_t  aborts;
    small_byte_t bytes;
    small_pkt_t  pkts;
  } rx_small_t;

  typedef struct packed {
    logic [StatPktW-1:0]  rx_aborts;
    logic [StatByteW-1:0] rx_bytes;
    logic [StatPktW-1:0]  rx_pkts;
    logic [StatByteW-1:0] tx_bytes;
    logic [StatPktW-1:0]  tx_pkts;
  } row_t;

  typedef struct packed {
    logic  valid;
    chan_t chan;
    len_t  bytes;
    logic  last;
    logic  aborted;
  } inc_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Index of the highest set bit plus one, zero when none is set, built as
  // two eight-way priority picks to keep the depth low
  function automatic len_t keep_length(logic [BeatBytes-1:0] keep);
    logic [7:0] group_any;
    logic [2:0] group;
    logic [2:0] bit_index;
    logic [7:0] group_keep;
    for (int g = 0; g < 8; g++) begin
      group_any[g] = |keep[8*g+:8];
    end
    group = '0;
    for (int g = 0; g < 8; g++) begin
      if (group_any[g]) group = 3'(g);
    end
    group_keep = keep[8*group+:8];
    bit_index  = '0;
    for (int b = 0; b < 8; b++) begin
      if (group_keep[b]) bit_index = 3'(b);
    end
    return (group_any == '0) ? '0 : len_t'({group, bit_index}) + len_t'(1);
  endfunction

  // ===========================================================================
  // Tap registers and beat lengths
  // ===========================================================================

  // Input beats carry no abort
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t tx_tap_q;
  inc_t  tx_inc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t rx_tap_q;
  inc_t  rx_inc_q;
  len_t  tx_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_tap_q <= '0;
      rx_tap_q <= '0;
    end else begin
      tx_tap_q <= HasTx ? tx_beat : '0;
      rx_tap_q <= HasRx ? rx_beat : '0;
    end
  end

  // Non-final input beats carry 64 bytes and a final beat at least one
  assign tx_length = keep_length(tx_tap_q.keep);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_inc_q <= '0;
      rx_inc_q <= '0;
    end else begin
      tx_inc_q.valid <= tx_tap_q.valid;
      tx_inc_q.chan <= tx_tap_q.chan[ChW-1:0];
      tx_inc_q.last <= tx_tap_q.last;
      tx_inc_q.aborted <= 1'b0;
      if (!tx_tap_q.last) tx_inc_q.bytes <= len_t'(BeatBytes);
      else if (tx_length == '0) tx_inc_q.bytes <= len_t'(1);
      else tx_inc_q.bytes <= tx_length;

      rx_inc_q.valid <= rx_tap_q.valid;
      rx_inc_q.chan <= rx_tap_q.chan[ChW-1:0];
      rx_inc_q.last <= rx_tap_q.last;
      rx_inc_q.aborted <= rx_tap_q.last && rx_tap_q.aborted;
      rx_inc_q.bytes <= len_t'($countones(rx_tap_q.keep));
    end
  end

  // ===========================================================================
  // Slot control
  // ===========================================================================

  // The RAM port alternates between a read slot (phase 0) and a write slot
  // (phase 1). A software read takes any read slot, and the sweep gets the rest.
  logic          phase_q;
  chan_t         sweep_q;
  logic          sw_busy_q;
  logic  [N-1:0] dirty_q;
  logic  [N-1:0] clear_pending_q;

  logic          sw_take;
  logic          sweep_take;
  logic          capture;
  chan_t         capture_chan;

  assign sw_take    = !phase_q && req_valid && !sw_busy_q;
  assign sweep_take = !phase_q && !sw_take && (dirty_q[sweep_q] || clear_pending_q[sweep_q]);
  assign capture   = sw_take || sweep_take;
  assign capture_chan   = sw_take ? chan_t'(req.chan) : sweep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= 1'b0;
      sweep_q   <= '0;
      sw_busy_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
      if (!phase_q && !sw_take) sweep_q <= sweep_q + chan_t'(1);
      if (sw_take) sw_busy_q <= 1'b1;
      else if (rsp_valid) sw_busy_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Small counters
  // ===========================================================================

  // The rows sit in banks, so that each bank's read multiplexers stay small
  localparam int unsigned Banks = 8;
  localparam int unsigned BankRows = N / Banks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RowW = $clog2(BankRows);

  logic      [       N-1:0] zero_hit;
  logic                     tx_zero;
  logic                     rx_zero;
  tx_small_t                tx_base;
  rx_small_t                rx_base;
  tx_small_t                tx_next;
  rx_small_t                rx_next;
  logic      [ SmallPktW:0] tx_pkts_next;
  logic      [SmallByteW:0] tx_bytes_next;
  logic      [ SmallPktW:0] rx_pkts_next;
  logic      [SmallByteW:0] rx_bytes_next;
  logic      [ SmallPktW:0] rx_aborts_next;
  tx_small_t                bank_tx        [Banks];
  rx_small_t                bank_rx        [Banks];
  tx_small_t                bank_capture_tx[Banks];
  rx_small_t                bank_capture_rx[Banks];
  tx_small_t                capture_tx;
  rx_small_t                capture_rx;

  // A capture or a clear zeroes the counter before this cycle's increment,
  // so no increment is lost to either
  always_comb begin
    for (int i = 0; i < N; i++) begin
      zero_hit[i] = (capture && capture_chan == chan_t'(i)) ||
          (clr.valid && (clr.all || chan_t'(clr.chan) == chan_t'(i)));
    end
  end

  // The zero test of the incremented channel is formed directly, not
  // through the 256-way vector, to keep it off the adder's critical path
  assign tx_zero = (capture && capture_chan == tx_inc_q.chan) ||
      (clr.valid && (clr.all || chan_t'(clr.chan) == tx_inc_q.chan));
  assign rx_zero = (capture && capture_chan == rx_inc_q.chan) ||
      (clr.valid && (clr.all || chan_t'(clr.chan) == rx_inc_q.chan));
  assign tx_base = tx_zero ? '0 : bank_tx[tx_inc_q.chan[ChW-1-:BankW]];
  assign rx_base = rx_zero ? '0 : bank_rx[rx_inc_q.chan[ChW-1-:BankW]];

  assign tx_pkts_next = {1'b0, tx_base.pkts} + (SmallPktW + 1)'(tx_inc_q.last);
  assign tx_bytes_next = {1'b0, tx_base.bytes} + (SmallByteW + 1)'(tx_inc_q.bytes);
  assign rx_pkts_next = {1'b0, rx_base.pkts} + (SmallPktW + 1)'(rx_inc_q.last);
  assign rx_bytes_next = {1'b0, rx_base.bytes} + (SmallByteW + 1)'(rx_inc_q.bytes);
  assign rx_aborts_next = {1'b0, rx_base.aborts} + (SmallPktW + 1)'(rx_inc_q.aborted);

  assign tx_next.pkts = tx_pkts_next[SmallPktW-1:0];
  assign tx_next.bytes = tx_bytes_next[SmallByteW-1:0];
  assign rx_next.pkts = rx_pkts_next[SmallPktW-1:0];
  assign rx_next.bytes = rx_bytes_next[SmallByteW-1:0];
  assign rx_next.aborts = rx_aborts_next[SmallPktW-1:0];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    mc_stats_bank #(
        .FIRST     (b * BankRows),
        .ROWS      (BankRows),
        .chan_t    (chan_t),
        .inc_t     (inc_t),
        .tx_small_t(tx_small_t),
        .rx_small_t(rx_small_t)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .tx_inc_q   (tx_inc_q),
        .rx_inc_q   (rx_inc_q),
        .tx_next    (tx_next),
        .rx_next    (rx_next),
        .zero_hit   (zero_hit[b*BankRows+:BankRows]),
        .tx_row     (tx_inc_q.chan[RowW-1:0]),
        .rx_row     (rx_inc_q.chan[RowW-1:0]),
        .capture_row(capture_chan[RowW-1:0]),
        .tx_rdata   (bank_tx[b]),
        .rx_rdata   (bank_rx[b]),
        .capture_tx (bank_capture_tx[b]),
        .capture_rx (bank_capture_rx[b])
    );
  end

  assign capture_tx = bank_capture_tx[capture_chan[ChW-1-:BankW]];
  assign capture_rx = bank_capture_rx[capture_chan[ChW-1-:BankW]];

  // Dirty marks a channel with counts not yet in the RAM. Clear pending
  // marks a channel whose RAM row no longer counts. Reset sets it for every
  // row, because the RAM is not reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q         <= '0;
      clear_pending_q <= '1;
    end else begin
      for (int i = 0; i < N; i++) begin
        if ((tx_inc_q.valid && tx_inc_q.chan == chan_t'(i)) ||
            (rx_inc_q.valid && rx_inc_q.chan == chan_t'(i))) begin
          dirty_q[i] <= 1'b1;
        end else if (zero_hit[i]) begin
          dirty_q[i] <= 1'b0;
        end

        if (clr.valid && (clr.all || chan_t'(clr.chan) == chan_t'(i))) begin
          clear_pending_q[i] <= 1'b1;
        end else if (capture && capture_chan == chan_t'(i)) begin
          clear_pending_q[i] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Flush pipeline
  // ===========================================================================

  // Read slot: row read, small counters captured (stage a)
  logic      a_valid_q;
  chan_t     a_chan_q;
  logic      a_sw_q;
  mc_stat_e  a_counter_q;
  logic      a_clear_q;
  logic      a_base_zero_q;
  tx_small_t a_tx_q;
  rx_small_t a_rx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q     <= 1'b0;
      a_chan_q      <= '0;
      a_sw_q        <= 1'b0;
      a_counter_q   <= STAT_TX_PACKETS;
      a_clear_q     <= 1'b0;
      a_base_zero_q <= 1'b0;
      a_tx_q        <= '0;
      a_rx_q        <= '0;
    end else begin
      a_valid_q <= capture;
      if (capture) begin
        a_chan_q      <= capture_chan;
        a_sw_q        <= sw_take;
        a_counter_q   <= req.counter;
        a_clear_q     <= sw_take && req.clear;
        a_base_zero_q <= clear_pending_q[capture_chan];
        a_tx_q        <= capture_tx;
        a_rx_q        <= capture_rx;
      end
    end
  end

  // Write slot: the previous sum is written while this one is added
  // (stage b). A row still waiting to be written is forwarded to a read of
  // the same channel, because the RAM holds the older value.
  logic b_valid_q;
  chan_t b_chan_q;
  logic b_sw_q;
  mc_stat_e b_counter_q;
  row_t b_sum_q;
  row_t b_keep_q;
  row_t b_wdata;
  row_t ram_rdata;
  row_t base;
  row_t sum;
  logic forward;

  assign b_wdata = b_sum_q & b_keep_q;
  assign forward = b_valid_q && b_chan_q == a_chan_q;

  always_comb begin
    if (a_base_zero_q) base = '0;
    else if (forward) base = b_wdata;
    else base = ram_rdata;

    sum.tx_pkts   = base.tx_pkts + StatPktW'(a_tx_q.pkts);
    sum.tx_bytes  = base.tx_bytes + StatByteW'(a_tx_q.bytes);
    sum.rx_pkts   = base.rx_pkts + StatPktW'(a_rx_q.pkts);
    sum.rx_bytes  = base.rx_bytes + StatByteW'(a_rx_q.bytes);
    sum.rx_aborts = base.rx_aborts + StatPktW'(a_rx_q.aborts);
  end

  // Field kept in the row written back, cleared by a clear-on-read
  function automatic row_t field_keep(logic clear, mc_stat_e counter);
    row_t keep;
    keep = '1;
    if (clear) begin
      case (counter)
        STAT_TX_PACKETS: keep.tx_pkts = '0;
        STAT_TX_BYTES:   keep.tx_bytes = '0;
        STAT_RX_PACKETS: keep.rx_pkts = '0;
        STAT_RX_BYTES:   keep.rx_bytes = '0;
        default:         keep.rx_aborts = '0;
      endcase
    end
    return keep;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q   <= 1'b0;
      b_chan_q    <= '0;
      b_sw_q      <= 1'b0;
      b_counter_q <= STAT_TX_PACKETS;
      b_sum_q     <= '0;
      b_keep_q    <= '1;
    end else if (phase_q) begin
      b_valid_q <= a_valid_q;
      b_sw_q    <= a_valid_q && a_sw_q;
      if (a_valid_q) begin
        b_chan_q    <= a_chan_q;
        b_counter_q <= a_counter_q;
        b_sum_q     <= sum;
        b_keep_q    <= field_keep(a_clear_q, a_counter_q);
      end
    end
  end

  mc_ram_sp #(
      .DEPTH(N),
      .WIDTH(StatRowW)
  ) u_ram (
      .clk  (clk),
      .ce   (capture || (phase_q && b_valid_q)),
      .we   (phase_q),
      .addr (phase_q ? b_chan_q : capture_chan),
      .wdata(b_wdata),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Software answer
  // ===========================================================================

  assign rsp_valid = !phase_q && b_sw_q;

  always_comb begin
    case (b_counter_q)
      STAT_TX_PACKETS: rsp_value = 64'(b_sum_q.tx_pkts);
      STAT_TX_BYTES:   rsp_value = 64'(b_sum_q.tx_bytes);
      STAT_RX_PACKETS: rsp_value = 64'(b_sum_q.rx_pkts);
      STAT_RX_BYTES:   rsp_value = 64'(b_sum_q.rx_bytes);
      default:         rsp_value = 64'(b_sum_q.rx_aborts);
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // No small counter overflows between two flushes
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_inc_q.valid |-> !tx_pkts_next[SmallPktW] && !tx_bytes_next[SmallByteW]);

  assert property (@(posedge clk) disable iff (!rst_n)
      rx_inc_q.valid |-> !rx_pkts_next[SmallPktW] && !rx_bytes_next[SmallByteW] &&
      !rx_aborts_next[SmallPktW]);

  // Reads only in read slots, writes only in write slots
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> !phase_q);

  // A software read is held until answered and answered once
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !rsp_valid |=> rsp_valid || req_valid && $stable(
      req
  ));

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> sw_busy_q);

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |=> !rsp_valid);

  // Aborts never outnumber packets in one beat
  assert property (@(posedge clk) disable iff (!rst_n) rx_inc_q.aborted |-> rx_inc_q.last);

endmodule
