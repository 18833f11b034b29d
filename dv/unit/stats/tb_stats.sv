// =============================================================================
// tb_stats.sv : channel statistics engine against per-beat counts
// =============================================================================

module tb_stats;

  import mc_pkg::*;

  localparam int Chans = 256;
  localparam int Counters = 5;
  localparam int ReadLag = 5;   // a reply in cycle X counts beats of X-5 and earlier
  localparam int ClearLag = 3;  // a clear in cycle C drops beats of C-3 and earlier
  localparam int RandomCycles = 40000;
  localparam int HotCycles = 60000;
  localparam int Watchdog = 400000;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic          clk;
  logic          rst_n;
  mc_stat_beat_t tx_beat;
  mc_stat_beat_t rx_beat;
  logic          req_valid;
  mc_stat_req_t  req;
  logic          rsp_valid;
  logic   [63:0] rsp_value;
  mc_stat_clr_t  clr;

  mc_stats #(
      .CFG(CFG_A)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .tx_beat  (tx_beat),
      .rx_beat  (rx_beat),
      .req_valid(req_valid),
      .req      (req),
      .rsp_valid(rsp_valid),
      .rsp_value(rsp_value),
      .clr      (clr)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ===========================================================================
  // Model
  // ===========================================================================

  typedef struct {
    int     cycle;
    int     chan;
    longint add[Counters];
  } beat_rec_t;

  typedef struct {
    int cycle;
    bit all;
    int chan;
  } clear_rec_t;

  longint     model[Chans][Counters];
  beat_rec_t  beats[$];
  clear_rec_t clears[$];
  int         cycle;
  int         errors;
  int         replies;
  int         forwards;
  int         zero_base_reads;
  int         clear_meets_beat;
  int         clear_meets_capture;
  int         max_gap;
  int         max_small;
  int         last_flush[Chans];

  function automatic int tx_length(logic [63:0] keep, bit last);
    if (!last) return 64;
    for (int b = 63; b >= 0; b--) begin
      if (keep[b]) return b + 1;
    end
    return 1;
  endfunction

  function automatic int rx_length(logic [63:0] keep);
    int n = 0;
    for (int b = 0; b < 64; b++) n += int'(keep[b]);
    return n;
  endfunction

  function automatic void model_clear(int chan);
    for (int k = 0; k < Counters; k++) model[chan][k] = 0;
  endfunction

  // Apply the beats and clears whose effect a reply in cycle now can see
  function automatic void model_beats(int now);
    beat_rec_t b;
    while (beats.size() > 0 && beats[0].cycle <= now - ReadLag) begin
      b = beats.pop_front();
      for (int k = 0; k < Counters; k++) model[b.chan][k] += b.add[k];
    end
  endfunction

  function automatic void model_clears(int now);
    clear_rec_t c;
    while (clears.size() > 0 && clears[0].cycle - ClearLag <= now - ReadLag) begin
      c = clears.pop_front();
      if (c.all) begin
        for (int ch = 0; ch < Chans; ch++) model_clear(ch);
      end else begin
        model_clear(c.chan);
      end
    end
  endfunction

  // ===========================================================================
  // Stimulus state
  // ===========================================================================

  int  mode;  // 0 idle, 1 random, 2 hot channel, 3 hot channel receive only
  int  hot_chan;
  int  beat_pct;
  int  clear_permille;
  int  read_pct;
  bit  read_hot;
  bit  read_after_sweep;
  bit  outstanding;
  int  pending_reads;

  function automatic logic [63:0] random_keep();
    int n = $urandom_range(0, 64);
    logic [63:0] keep = (n == 64) ? '1 : ((64'd1 << n) - 64'd1);
    if ($urandom_range(0, 19) == 0) keep = {$urandom, $urandom};
    return keep;
  endfunction

  function automatic int pick_chan();
    if (mode == 2 && $urandom_range(0, 3) != 0) return hot_chan;
    return $urandom_range(0, Chans - 1);
  endfunction

  function automatic void drive_beats();
    beat_rec_t rec;
    tx_beat = '0;
    rx_beat = '0;
    if (mode == 2) begin
      tx_beat = '{valid: 1'b1, chan: mc_chan_t'(hot_chan), keep: '1, last: 1'b1, aborted: 1'b0};
      rx_beat = '{valid: 1'b1, chan: mc_chan_t'(hot_chan), keep: '1, last: 1'b1, aborted: 1'b1};
    end else if (mode == 3) begin
      rx_beat = '{valid: 1'b1, chan: mc_chan_t'(hot_chan), keep: '1, last: 1'b1, aborted: 1'b0};
    end else if (mode == 1) begin
      if ($urandom_range(0, 99) < beat_pct) begin
        tx_beat.valid = 1'b1;
        tx_beat.chan  = mc_chan_t'(pick_chan());
        tx_beat.keep  = random_keep();
        tx_beat.last  = $urandom_range(0, 2) == 0;
      end
      if ($urandom_range(0, 99) < beat_pct) begin
        rx_beat.valid   = 1'b1;
        rx_beat.chan    = mc_chan_t'(pick_chan());
        rx_beat.keep    = random_keep();
        rx_beat.last    = $urandom_range(0, 2) == 0;
        rx_beat.aborted = $urandom_range(0, 3) == 0;
      end
    end

    if (tx_beat.valid) begin
      rec.cycle = cycle;
      rec.chan = int'(tx_beat.chan);
      foreach (rec.add[k]) rec.add[k] = 0;
      rec.add[STAT_TX_PACKETS] = longint'(tx_beat.last);
      rec.add[STAT_TX_BYTES] = tx_length(tx_beat.keep, tx_beat.last);
      beats.push_back(rec);
    end
    if (rx_beat.valid) begin
      rec.cycle = cycle;
      rec.chan = int'(rx_beat.chan);
      foreach (rec.add[k]) rec.add[k] = 0;
      rec.add[STAT_RX_PACKETS] = longint'(rx_beat.last);
      rec.add[STAT_RX_BYTES] = rx_length(rx_beat.keep);
      rec.add[STAT_RX_ABORTS] = longint'(rx_beat.last && rx_beat.aborted);
      beats.push_back(rec);
    end
  endfunction

  function automatic void drive_clear();
    clear_rec_t rec;
    clr = '0;
    if (clear_permille > 0 && $urandom_range(0, 999) < clear_permille) begin
      clr.valid = 1'b1;
      clr.all   = $urandom_range(0, 9) == 0;
      clr.chan  = mc_chan_t'(pick_chan());
      // Now and then clear the channel the sweep looks at in a read slot
      // without a software read, which it captures if it has counts
      if ($urandom_range(0, 3) == 0 && !u_dut.phase_q && !req_valid) begin
        clr.chan = mc_chan_t'(u_dut.sweep_q);
      end
      rec.cycle = cycle;
      rec.all = clr.all;
      rec.chan = int'(clr.chan);
      clears.push_back(rec);
      if (tx_beat.valid && (clr.all || tx_beat.chan == clr.chan)) clear_meets_beat++;
    end
  endfunction

  function automatic void drive_read();
    if (outstanding) return;
    if (pending_reads == 0 && $urandom_range(0, 99) >= read_pct) begin
      req_valid = 1'b0;
      return;
    end
    // Aim a read of the hot channel at the read slot after the sweep took
    // it, so that it meets the flush still waiting for its write slot
    if (read_after_sweep && !(u_dut.phase_q && u_dut.a_valid_q && !u_dut.a_sw_q &&
                              int'(u_dut.a_chan_q) == hot_chan)) begin
      if ($urandom_range(0, 7) != 0) begin
        req_valid = 1'b0;
        return;
      end
    end
    req_valid   = 1'b1;
    req.chan    = mc_chan_t'(read_hot ? hot_chan : $urandom_range(0, Chans - 1));
    req.counter = mc_stat_e'($urandom_range(0, Counters - 1));
    req.clear   = $urandom_range(0, 3) == 0;
    outstanding = 1'b1;
    if (pending_reads > 0) pending_reads--;
  endfunction

  // ===========================================================================
  // Checker, one step per cycle at the falling edge
  // ===========================================================================

  always @(negedge clk) begin
    longint expect_value;
    int     flushed;
    if (rst_n) begin
      model_beats(cycle);
      if (rsp_valid) begin
        expect_value = model[req.chan][req.counter];
        replies++;
        if (!outstanding) begin
          $display("ERROR cycle %0d: reply without a request", cycle);
          errors++;
        end else if (rsp_value != 64'(expect_value)) begin
          $display("ERROR cycle %0d: chan %0d counter %0d read %0d, expected %0d", cycle,
                   req.chan, req.counter, rsp_value, expect_value);
          errors++;
        end
        if (req.clear) model[req.chan][req.counter] = 0;
        outstanding = 1'b0;
        req_valid   = 1'b0;
      end
      model_clears(cycle);

      // Coverage of the meetings the engine resolves
      if (u_dut.phase_q && u_dut.a_valid_q && u_dut.forward) forwards++;
      if (u_dut.phase_q && u_dut.a_valid_q && u_dut.a_sw_q && u_dut.a_base_zero_q)
        zero_base_reads++;
      if (u_dut.phase_q && u_dut.a_valid_q && clr.valid &&
          (clr.all || clr.chan == mc_chan_t'(u_dut.a_chan_q)))
        clear_meets_capture++;
      if (u_dut.phase_q && u_dut.a_valid_q) begin
        flushed = int'(u_dut.a_chan_q);
        if (flushed == hot_chan && mode == 2 && cycle - last_flush[flushed] > max_gap) begin
          max_gap = cycle - last_flush[flushed];
        end
        if (int'(u_dut.a_tx_q.bytes) > max_small) max_small = int'(u_dut.a_tx_q.bytes);
        last_flush[flushed] = cycle;
      end

      drive_beats();
      drive_read();
      drive_clear();
      cycle++;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain_reads();
    pending_reads = 0;
    read_pct = 0;
    while (outstanding) @(posedge clk);
  endtask

  // Read every counter of every channel and compare
  task automatic read_all();
    mode = 0;
    clear_permille = 0;
    read_hot = 1'b0;
    read_after_sweep = 1'b0;
    drain_reads();
    wait_cycles(8);
    for (int ch = 0; ch < Chans; ch++) begin
      for (int k = 0; k < Counters; k++) begin
        @(negedge clk);
        #1;
        req_valid   = 1'b1;
        req.chan    = mc_chan_t'(ch);
        req.counter = mc_stat_e'(k);
        req.clear   = 1'b0;
        outstanding = 1'b1;
        while (outstanding) @(posedge clk);
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    tx_beat = '0;
    rx_beat = '0;
    req_valid = 1'b0;
    req = '0;
    clr = '0;
    cycle = 0;
    errors = 0;
    max_gap = 0;
    max_small = 0;
    mode = 0;
    beat_pct = 0;
    clear_permille = 0;
    read_pct = 0;
    read_hot = 1'b0;
    read_after_sweep = 1'b0;
    outstanding = 1'b0;
    pending_reads = 0;
    hot_chan = $urandom_range(0, Chans - 1);
    foreach (model[c, k]) model[c][k] = 0;
    foreach (last_flush[c]) last_flush[c] = 0;

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // A read in the first cycle after reset, of a RAM never written
    req_valid   = 1'b1;
    req.chan    = mc_chan_t'(hot_chan);
    req.counter = STAT_RX_BYTES;
    req.clear   = 1'b0;
    outstanding = 1'b1;
    while (outstanding) @(posedge clk);

    // Random beats on every channel, reads and clears
    mode = 1;
    beat_pct = 70;
    read_pct = 20;
    clear_permille = 3;
    wait_cycles(RandomCycles);
    read_all();

    // One channel at the worst rate, software reads on other channels as
    // fast as the engine answers them, so the sweep gets the fewest slots
    mode = 2;
    last_flush[hot_chan] = cycle;
    read_pct = 100;
    clear_permille = 0;
    wait_cycles(HotCycles);

    // Reads of the hot channel that meet its flush, then clears meeting
    // the increments of every cycle
    read_hot = 1'b1;
    read_after_sweep = 1'b1;
    wait_cycles(HotCycles / 4);
    read_after_sweep = 1'b0;
    clear_permille = 20;
    wait_cycles(HotCycles / 4);
    read_all();

    // One channel receiving alone at the worst rate, with no other beat to
    // mark it for the sweep, for longer than its small counter can hold
    mode = 3;
    read_hot = 1'b0;
    read_pct = 0;
    clear_permille = 0;
    wait_cycles(3 * 2048);
    mode = 0;
    read_all();

    $display("replies %0d, forwarded rows %0d, reads of cleared rows %0d", replies, forwards,
             zero_base_reads);
    $display("clears meeting a beat %0d, clears meeting a capture %0d", clear_meets_beat,
             clear_meets_capture);
    $display("hot channel: longest gap between flushes %0d cycles, largest byte count flushed %0d",
             max_gap, max_small);
    if (forwards == 0) begin
      $display("ERROR no read met a flush of the same channel");
      errors++;
    end
    if (clear_meets_beat == 0 || clear_meets_capture == 0) begin
      $display("ERROR no clear met a beat or a capture");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $fatal(1);
  end

endmodule
