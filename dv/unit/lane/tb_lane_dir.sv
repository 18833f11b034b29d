// =============================================================================
// tb_lane_dir.sv : one link direction with its lane model
// =============================================================================

module tb_lane_dir
  import mc_pkg::*;
  import tb_lane_fmt::*;
#(
    parameter mc_cfg_t     CFG     = CFG_A,
    parameter int unsigned DIR     = 0,
    parameter int unsigned SKEW    = 16,
    parameter bit          GAPS    = 1,
    parameter bit          REVERSE = 0,
    parameter int unsigned FLITS   = 1000
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned seed,
    output logic        done
);

  localparam int unsigned MI = CFG.marker_interval;
  localparam int unsigned BaseDelay = 3;
  localparam int unsigned Phases = 4;

  typedef logic [Lanes-1:0][LaneW-1:0] column_t;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                             tx_active;
  mc_width_e                        tx_width;
  logic      [      Lanes-1:0]      tx_lane_en;
  logic      [      Lanes-1:0][2:0] tx_lane_slot;
  logic                             train_valid;
  column_t                          train_word;
  logic                             train_take;
  logic                             flit_valid;
  logic                             flit_ready;
  mc_flit_t                         flit;
  logic      [Lanes*LaneW-1:0]      phy_tx_data;
  logic                             phy_tx_valid;
  logic                             phy_tx_ready;

  logic      [Lanes*LaneW-1:0]      phy_rx_data;
  logic      [      Lanes-1:0]      phy_rx_valid;
  column_t                          lane_word;
  logic      [      Lanes-1:0]      lane_valid;
  logic      [      Lanes-1:0]      lane_train;
  logic      [      Lanes-1:0]      lane_lock;
  logic                             align_start;
  logic      [            7:0]      align_count;
  logic      [      Lanes-1:0]      lanes_used;
  logic                             aligned;
  logic                             align_err;
  mc_width_e                        rx_width;
  logic      [      Lanes-1:0][2:0] lane_phys;
  logic                             flit_en;
  logic                             stream;
  logic                             train_col;
  logic      [      LaneW-1:0]      train_slot_word;
  logic                             marker_err_evt;
  logic      [            2:0]      marker_err_lane;
  logic                             marker_fail;
  logic      [            7:0]      err_limit;
  logic                             rx_flit_valid;
  mc_flit_t                         rx_flit;

  mc_lane_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (tx_active),
      .width       (tx_width),
      .lane_en     (tx_lane_en),
      .lane_slot   (tx_lane_slot),
      .train_valid (train_valid),
      .train_word  (train_word),
      .train_take  (train_take),
      .flit_valid  (flit_valid),
      .flit_ready  (flit_ready),
      .flit        (flit),
      .phy_tx_data (phy_tx_data),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_ready(phy_tx_ready)
  );

  mc_lane_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .phy_rx_data     (phy_rx_data),
      .phy_rx_valid    (phy_rx_valid),
      .phy_rx_lock     ('1),
      .lane_word       (lane_word),
      .lane_valid      (lane_valid),
      .lane_train      (lane_train),
      .lane_lock       (lane_lock),
      .align_start     (align_start),
      .align_count     (align_count),
      .lanes_used      (lanes_used),
      .aligned         (aligned),
      .align_err       (align_err),
      .width           (rx_width),
      .lane_phys       (lane_phys),
      .flit_en         (flit_en),
      .marker_err_limit(err_limit),
      .stream          (stream),
      .train_col       (train_col),
      .train_slot_word (train_slot_word),
      .marker_err_evt  (marker_err_evt),
      .marker_err_lane (marker_err_lane),
      .marker_fail     (marker_fail),
      .rx_flit_valid   (rx_flit_valid),
      .rx_flit         (rx_flit)
  );

  // ===========================================================================
  // Lane model: permutation, per-lane delay, valid gaps
  // ===========================================================================

  typedef struct {
    logic [63:0] word;
    longint      due;
    int          tag;
  } item_t;

  item_t       lane_q             [Lanes]                                            [$];
  int unsigned perm               [Lanes];  // receive lane of transmit lane p
  int unsigned inv_perm           [Lanes];
  int unsigned delay              [Lanes];
  longint      cycle;
  longint      arrive             [int];

  // ===========================================================================
  // Wire monitor and scoreboard state
  // ===========================================================================

  mc_flit_t    wire_q             [    $];
  mc_flit_t    sb_q               [    $];
  int          sent_id;
  int          recv_id;
  int          wire_id;
  logic        wire_is_train;
  int unsigned mon_flits;
  int unsigned mon_col;
  int unsigned markers_seen;
  int unsigned markers_to_corrupt;
  int unsigned corrupt_lane;
  int unsigned corrupt_low_lane;
  int unsigned err_lane_q         [    $];  // receive lane expected per marker error
  int unsigned words_now;
  int unsigned cols_now;
  int unsigned marker_errs;
  int unsigned train_cols;
  bit          fail_seen;
  bit          corrupt_armed;
  bit          expect_marker_err;
  bit          corrupt_every;
  bit          corrupt_train;
  int unsigned train_hit_lane;
  int unsigned train_hits;
  bit          count_check;
  int unsigned bad_run;
  int unsigned phase_end;
  int          min_latency;
  int          max_latency;

  function automatic int unsigned words_of(mc_width_e w);
    case (w)
      W_X8:    return 8;
      W_X4:    return 4;
      W_X2:    return 2;
      default: return 0;
    endcase
  endfunction

  always @(posedge clk) begin
    column_t tx_words;
    column_t rx_words;
    logic [Lanes-1:0] rx_valid;
    int tag;
    cycle <= cycle + 1;
    tx_words = phy_tx_data;
    tag      = -1;

    // Check each transferred column against the transmit rules
    if (rst_n && phy_tx_valid && phy_tx_ready) begin
      if (wire_is_train) begin
        for (int p = 0; p < Lanes; p++) begin
          if (!tb_is_train(tx_words[p]) || tx_words[p][18:16] != 3'(p))
            $fatal(1, "dir %0d: bad training word on lane %0d: %h", DIR, p, tx_words[p]);
        end
        mon_flits = 0;
        mon_col   = 0;
        if (corrupt_train && flit_en) begin
          tx_words[train_hit_lane][40] = ~tx_words[train_hit_lane][40];
          corrupt_train = 0;
          train_hits++;
        end
      end else if (mon_col == 0 && mon_flits == MI) begin
        for (int p = 0; p < Lanes; p++) begin
          logic [63:0] want;
          want = tx_lane_en[p] ? tb_marker(int'(tx_lane_slot[p])) : '0;
          if (tx_words[p] != want)
            $fatal(1, "dir %0d: bad marker on lane %0d: %h want %h", DIR, p, tx_words[p], want);
        end
        markers_seen++;
        mon_flits = 0;
        // The first corrupted marker also fails on a lower logical lane, which
        // must then be the one reported
        if (markers_to_corrupt != 0) begin
          tx_words[corrupt_lane][40] = ~tx_words[corrupt_lane][40];
          if (markers_to_corrupt == 2) begin
            tx_words[corrupt_low_lane][40] = ~tx_words[corrupt_low_lane][40];
            err_lane_q.push_back(perm[corrupt_low_lane]);
          end else begin
            err_lane_q.push_back(perm[corrupt_lane]);
          end
          markers_to_corrupt--;
        end else if (corrupt_every) begin
          tx_words[corrupt_lane][40] = ~tx_words[corrupt_lane][40];
          err_lane_q.push_back(perm[corrupt_lane]);
        end
      end else begin
        mc_flit_t want_flit;
        column_t  want_words;
        if (wire_q.size() == 0) $fatal(1, "dir %0d: data column with no flit accepted", DIR);
        want_flit  = wire_q[0];
        want_words = want_flit;
        for (int p = 0; p < Lanes; p++) begin
          logic [63:0] want;
          want = tx_lane_en[p] ? want_words[mon_col*words_now+int'(tx_lane_slot[p])] : '0;
          if (tx_words[p] != want)
            $fatal(
                1,
                "dir %0d: flit %0d column %0d lane %0d: %h want %h",
                DIR,
                wire_id,
                mon_col,
                p,
                tx_words[p],
                want
            );
        end
        mon_col++;
        if (mon_col == cols_now) begin
          void'(wire_q.pop_front());
          tag = wire_id;
          wire_id++;
          mon_col = 0;
          mon_flits++;
        end
      end
      for (int p = 0; p < Lanes; p++) begin
        lane_q[perm[p]].push_back('{word: tx_words[p], due: cycle + longint'(delay[p]),
                                  tag: tx_lane_en[p] ? tag : -1});
      end
    end

    // Source of the next word in the transmit output register
    if (!phy_tx_valid || phy_tx_ready) wire_is_train <= !tx_active;

    // Deliver each receive lane, with random gaps
    rx_valid = '0;
    rx_words = '0;
    for (int r = 0; r < Lanes; r++) begin
      bit gap;
      gap = GAPS && ($urandom % 100 < 5);
      if (!gap && lane_q[r].size() != 0 && lane_q[r][0].due <= cycle) begin
        item_t item;
        item        = lane_q[r].pop_front();
        rx_valid[r] = 1'b1;
        rx_words[r] = item.word;
        if (item.tag >= 0) begin
          if (!arrive.exists(item.tag) || arrive[item.tag] < cycle + 1)
            arrive[item.tag] = cycle + 1;
        end
      end else begin
        rx_words[r] = {$urandom, $urandom};
      end
    end
    phy_rx_valid <= rx_valid;
    phy_rx_data  <= rx_words;
    phy_tx_ready <= !GAPS || ($urandom % 100 >= 10);

    // Flits accepted from the framer side
    if (rst_n && flit_valid && flit_ready) begin
      wire_q.push_back(flit);
      sb_q.push_back(flit);
      sent_id++;
    end

    // Scoreboard
    if (rst_n && rx_flit_valid) begin
      int latency;
      if (sb_q.size() == 0) $fatal(1, "dir %0d: flit out with none expected", DIR);
      if (rx_flit != sb_q[0])
        $fatal(
            1, "dir %0d: flit %0d corrupted\n got  %h\n want %h", DIR, recv_id, rx_flit, sb_q[0]
        );
      void'(sb_q.pop_front());
      if (!arrive.exists(recv_id)) $fatal(1, "dir %0d: flit %0d out before arrival", DIR, recv_id);
      latency = int'(cycle - arrive[recv_id]);
      if (latency < min_latency) min_latency = latency;
      if (latency > max_latency) max_latency = latency;
      arrive.delete(recv_id);
      recv_id++;
    end

    if (rst_n && align_err) $fatal(1, "dir %0d: deskew FIFO overflow", DIR);
    if (rst_n && marker_err_evt) begin
      if (!expect_marker_err) $fatal(1, "dir %0d: unexpected marker error", DIR);
      if (err_lane_q.size() == 0) $fatal(1, "dir %0d: marker error with no corrupted marker", DIR);
      if (int'(marker_err_lane) != int'(err_lane_q[0]))
        $fatal(
            1, "dir %0d: marker error on lane %0d, want %0d", DIR, marker_err_lane, err_lane_q[0]
        );
      void'(err_lane_q.pop_front());
      marker_errs++;
    end
    if (rst_n && marker_fail) fail_seen = 1;

    // A wrapping error count would drop marker_fail after 256 bad markers
    if (rst_n && count_check) begin
      if (marker_err_evt) bad_run++;
      if (marker_fail !== (bad_run >= int'(err_limit)))
        $fatal(
            1,
            "dir %0d: marker_fail %0b after %0d bad markers, limit %0d",
            DIR,
            marker_fail,
            bad_run,
            err_limit
        );
    end
    if (rst_n && train_col) begin
      if (!tb_is_train(
              train_slot_word
          ) || int'(train_slot_word[18:16]) != int'(inv_perm[lane_phys[0]]))
        $fatal(1, "dir %0d: training slot word %h", DIR, train_slot_word);
      train_cols++;
    end
  end

  // ===========================================================================
  // Training word source
  // ===========================================================================

  int unsigned train_count;

  always_comb begin
    for (int p = 0; p < Lanes; p++) begin
      train_word[p] = tb_train(p, int'(train_count), 28'(DIR * 28'h0101 + train_count));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) train_count <= 0;
    else if (train_valid && train_take) train_count <= (train_count + 1) % 256;
  end

  // ===========================================================================
  // Flit source
  // ===========================================================================

  bit sending;
  bit phase_first;

  always @(posedge clk) begin
    if (flit_valid && flit_ready) phase_first <= 0;
  end

  function automatic mc_flit_t make_flit(bit first_flit);
    column_t words;
    int      kind;
    int      lane;
    for (int j = 0; j < Lanes; j++) words[j] = {$urandom, $urandom};
    kind = int'($urandom % 8);
    lane = int'($urandom % Lanes);
    case (kind)
      0: words[lane] = tb_train(int'($urandom % 8), int'($urandom % 256), 28'($urandom));
      1: words[lane] = tb_marker(int'($urandom % 8));
      2: for (int j = 0; j < Lanes; j++) words[j] = tb_marker(j);
      3: for (int j = 1; j < Lanes; j++) words[j] = tb_train(j, 7, 28'h5);
      4: for (int j = 2; j < Lanes; j++) words[j] = tb_train(j, 9, 28'h3);
      default: ;
    endcase
    // The first flit after activation carries an ordinary header
    if (first_flit) words[0][3:0] = 4'h1;

    // A flit whose first two words are both training words cannot occur
    if (tb_is_train(words[0]) && tb_is_train(words[1])) words[1] = '0;
    return words;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !sending) begin
      flit_valid <= 1'b0;
    end else if (!flit_valid || flit_ready) begin
      if ($urandom % 100 < 80) begin
        flit_valid <= 1'b1;
        flit       <= make_flit(phase_first && !(flit_valid && flit_ready));
      end else begin
        flit_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Sequence: training, alignment, data at each width
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic run_phase(int phase_num, mc_width_e width, logic [Lanes-1:0] tx_set, bit corrupt,
                           bit saturate = 0, int unsigned flits = FLITS);
    int unsigned             tx_lane_of     [Lanes];
    int unsigned             n;
    int                      guard;
    int unsigned             markers_before;
    int unsigned             train_before;
    int                      first_rx;
    logic        [Lanes-1:0] rx_set;

    // Training with the phase's lane set
    tx_active   <= 1'b0;
    flit_en     <= 1'b0;
    train_valid <= 1'b1;
    n = 0;
    rx_set = '0;
    for (int p = 0; p < Lanes; p++) begin
      tx_lane_en[p]   <= tx_set[p];
      tx_lane_slot[p] <= '0;
      if (tx_set[p]) begin
        tx_lane_slot[p] <= 3'(n);
        tx_lane_of[n]   = p;
        rx_set[perm[p]] = 1'b1;
        n++;
      end
    end
    if (n != words_of(width)) $fatal(1, "bad phase setup");
    wait_cycles(40 + SKEW);

    // Align on a training word 32 columns ahead of the first receive lane
    first_rx = -1;
    for (int r = Lanes - 1; r >= 0; r--) if (rx_set[r]) first_rx = r;
    guard = 0;
    while (!lane_train[first_rx]) begin
      @(posedge clk);
      if (++guard > 1000) $fatal(1, "dir %0d: no training words", DIR);
    end
    align_count <= lane_word[first_rx][27:20] + 8'd32;
    lanes_used  <= rx_set;
    align_start <= 1'b1;
    @(posedge clk);
    align_start <= 1'b0;
    guard = 0;
    do begin
      @(posedge clk);
      if (++guard > 2000) $fatal(1, "dir %0d: alignment timeout", DIR);
    end while (!aligned);

    // Lane identification seen by the receiver
    for (int r = 0; r < Lanes; r++) begin
      if (rx_set[r]) begin
        guard = 0;
        while (!lane_train[r]) begin
          @(posedge clk);
          if (++guard > 1000) $fatal(1, "dir %0d: lane %0d lost", DIR, r);
        end
        if (int'(lane_word[r][18:16]) != inv_perm[r])
          $fatal(
              1,
              "dir %0d: receive lane %0d reports lane %0d, want %0d",
              DIR,
              r,
              lane_word[r][18:16],
              inv_perm[r]
          );
      end
    end

    // Data
    for (int k = 0; k < Lanes; k++) lane_phys[k] <= (k < int'(n)) ? 3'(perm[tx_lane_of[k]]) : '0;
    rx_width  <= width;
    tx_width  <= width;
    err_limit <= saturate ? 8'd255 : 8'd2;
    words_now = words_of(width);
    cols_now  = Lanes / words_now;
    @(posedge clk);
    flit_en <= 1'b1;

    // One training column damaged on a lane above logical lane 0 before the
    // stream opens, which the receiver must drop
    train_hit_lane = tx_lane_of[1+$urandom%(n-1)];
    corrupt_train  = 1;
    wait_cycles(4);
    guard = 0;
    while (corrupt_train) begin
      @(posedge clk);
      if (++guard > 100) $fatal(1, "dir %0d: no training column to damage", DIR);
    end
    markers_before    = markers_seen;
    marker_errs       = 0;
    fail_seen         = 0;
    expect_marker_err = corrupt || saturate;
    if (corrupt) begin
      corrupt_low_lane = tx_lane_of[1];
      corrupt_lane     = tx_lane_of[n-1];
      if (n < 3) $fatal(1, "dir %0d: marker corruption needs three lanes", DIR);
    end
    if (saturate) begin
      corrupt_lane  = tx_lane_of[$urandom%n];
      bad_run       = 0;
      count_check   = 1;
      corrupt_every = 1;
    end
    phase_first = 1;
    tx_active <= 1'b1;
    sending   <= 1'b1;
    guard = 0;
    phase_end += flits;
    while (sent_id < int'(phase_end)) begin
      @(posedge clk);
      if (corrupt && !corrupt_armed && markers_seen == markers_before + 2) begin
        markers_to_corrupt = 2;
        corrupt_armed      = 1;
      end
      if (++guard > 100 * int'(flits)) $fatal(1, "dir %0d: transmit stalled", DIR);
    end
    sending <= 1'b0;
    guard = 0;
    while (sb_q.size() != 0 || flit_valid) begin
      @(posedge clk);
      if (++guard > 2000) $fatal(1, "dir %0d: %0d flits lost", DIR, sb_q.size());
    end
    wait_cycles(8);

    // Back to training: the receiver must see a training slot
    train_before = train_cols;
    tx_active <= 1'b0;
    wait_cycles(40 + SKEW);
    if (train_cols == train_before) $fatal(1, "dir %0d: training after data not seen", DIR);
    if (train_hits != phase_num + 1) $fatal(1, "dir %0d: training column not damaged", DIR);
    if (stream) $fatal(1, "dir %0d: stream still open after training", DIR);
    if (markers_seen - markers_before < flits / MI - 1)
      $fatal(1, "dir %0d: only %0d markers", DIR, markers_seen - markers_before);
    if (corrupt) begin
      if (marker_errs != 2) $fatal(1, "dir %0d: %0d marker errors, want 2", DIR, marker_errs);
      if (err_lane_q.size() != 0) $fatal(1, "dir %0d: corrupted marker not reported", DIR);
      if (!fail_seen) $fatal(1, "dir %0d: marker error limit not reported", DIR);
      if (marker_fail) $fatal(1, "dir %0d: marker failure not cleared", DIR);
    end else if (saturate) begin
      if (marker_errs != markers_seen - markers_before)
        $fatal(
            1,
            "dir %0d: %0d marker errors for %0d bad markers",
            DIR,
            marker_errs,
            markers_seen - markers_before
        );
      if (err_lane_q.size() != 0) $fatal(1, "dir %0d: corrupted marker not reported", DIR);
      if (bad_run <= 256) $fatal(1, "dir %0d: only %0d bad markers in a row", DIR, bad_run);
    end else if (marker_errs != 0) begin
      $fatal(1, "dir %0d: %0d marker errors", DIR, marker_errs);
    end
    count_check   = 0;
    corrupt_every = 0;
    flit_en <= 1'b0;
    expect_marker_err = 0;
    if (saturate) begin
      wait_cycles(2);
      if (marker_fail) $fatal(1, "dir %0d: marker failure held without flits", DIR);
    end
    $display("dir %0d phase %0d width %s: %0d flits, %0d markers, latency %0d..%0d", DIR, phase_num,
             width.name(), flits, markers_seen - markers_before, min_latency, max_latency);
  endtask

  initial begin
    int unsigned order[Lanes];
    done               = 0;
    cycle              = 0;
    sent_id            = 0;
    recv_id            = 0;
    wire_id            = 0;
    mon_flits          = 0;
    mon_col            = 0;
    markers_seen       = 0;
    markers_to_corrupt = 0;
    train_cols         = 0;
    sending            = 0;
    tx_active          = 0;
    flit_en            = 0;
    train_valid        = 0;
    align_start        = 0;
    align_count        = '0;
    lanes_used         = '0;
    tx_width           = W_NONE;
    rx_width           = W_NONE;
    tx_lane_en         = '0;
    tx_lane_slot       = '0;
    lane_phys          = '0;
    corrupt_armed      = 0;
    corrupt_every      = 0;
    corrupt_train      = 0;
    train_hits         = 0;
    count_check        = 0;
    bad_run            = 0;
    phase_end          = 0;
    err_limit          = 8'd2;
    wire_is_train      = 1;
    words_now          = 8;
    cols_now           = 1;
    min_latency        = 1 << 30;
    max_latency        = 0;

    // Lane order and skew from the seed, with one lane at zero skew and one at the maximum
    void'($urandom(seed * 7 + DIR));
    for (int p = 0; p < Lanes; p++) order[p] = p;
    if (REVERSE) begin
      for (int p = 0; p < Lanes; p++) order[p] = Lanes - 1 - p;
    end else begin
      for (int p = Lanes - 1; p > 0; p--) begin
        int unsigned q;
        int unsigned t;
        q        = $urandom % (p + 1);
        t        = order[p];
        order[p] = order[q];
        order[q] = t;
      end
    end
    for (int p = 0; p < Lanes; p++) begin
      perm[p]            = order[p];
      inv_perm[order[p]] = p;
      delay[p]           = BaseDelay + ((SKEW == 0) ? 0 : $urandom % (SKEW + 1));
    end
    if (SKEW != 0) begin
      delay[$urandom%Lanes] = BaseDelay;
      delay[$urandom%Lanes] = BaseDelay + SKEW;
    end
    $display("dir %0d: lane map %p delays %p", DIR, perm, delay);

    if (tb_marker(0) != 64'hD100_0000_0000_3C9F) $fatal(1, "reference marker encoder");

    wait (rst_n);
    wait_cycles(5);
    run_phase(0, W_X8, 8'hFF, 0);
    run_phase(1, W_X4, 8'b1010_0101, 1);
    run_phase(2, W_X2, 8'b0100_1000, 0);
    run_phase(3, W_X8, 8'hFF, 0);

    // Every marker of one lane bad, past the saturation of its error count
    run_phase(4, W_X8, 8'hFF, 0, 1, 300 * MI);
    if (SKEW == 0 && !GAPS && (min_latency != 3 || max_latency != 3))
      $fatal(1, "dir %0d: latency %0d..%0d, want 3", DIR, min_latency, max_latency);
    done = 1;
  end

endmodule
