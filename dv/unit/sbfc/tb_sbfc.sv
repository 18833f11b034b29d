// =============================================================================
// tb_sbfc.sv : sideband framer and deframer back to back
// =============================================================================

module tb_sbfc;

  import mc_pkg::*;

  localparam int unsigned StepPs = 50;
  localparam int unsigned LineDepth = 512;
  localparam int unsigned QuarterPs = 2000;
  localparam int unsigned MonitorPs = 1000;
  localparam longint WatchdogPs = 64'd900_000_000;

  typedef logic [2*$bits(mc_cred_upd_t)-1:0] pair_t;

  typedef struct {
    pair_t  pair;
    longint t;
  } take_t;

  typedef struct {
    int unsigned value;
    longint      t;
  } hist_t;

  typedef struct {
    mc_sb_frame_t frame;
    logic         corrupt;
    longint       t;
    longint       t_nak;
    longint       t_cred;
    logic         generated;
  } wire_t;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  int unsigned seed;
  int unsigned tx_core_half;
  int unsigned rx_core_half;
  int unsigned sb_half;
  int unsigned sb_phase;
  logic        sb_phase_set;
  int unsigned wire_ps;
  int unsigned errors;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endtask

  // ===========================================================================
  // Clocks
  // ===========================================================================

  logic clk_t;
  logic clk_r;
  logic sb_clk;
  logic clocks_go;

  initial begin
    clk_t = 1'b0;
    wait (clocks_go);
    #($urandom_range(0, 2999));
    forever #(tx_core_half) clk_t = ~clk_t;
  end

  initial begin
    clk_r = 1'b0;
    wait (clocks_go);
    #($urandom_range(0, 2999));
    forever #(rx_core_half) clk_r = ~clk_r;
  end

  initial begin
    sb_clk = 1'b0;
    wait (clocks_go);
    if (sb_phase_set) #(sb_phase);
    else #($urandom_range(0, 7999));
    forever #(sb_half) sb_clk = ~sb_clk;
  end

  // ===========================================================================
  // Devices
  // ===========================================================================

  logic                       rst_t_n;
  logic                       rst_r_n;
  logic                       sb_rst_n;
  logic                       sb_rx_rst_n;
  mc_link_ctl_t               link;
  mc_seq_t                    exp_seq;
  logic                       nak_req;
  logic                       nak_sent;
  mc_cred_upd_t [        1:0] hdr_cred;
  logic                       hdr_cred_take;
  logic                       train_en;
  mc_sb_body_t                train_in;
  logic                       sb_tx_clk;
  logic                       sb_tx_sync;
  logic         [SbWires-1:0] sb_tx_data;
  logic                       sb_rx_clk;
  logic                       sb_rx_sync;
  logic         [SbWires-1:0] sb_rx_data;
  mc_ret_t                    ret;
  logic                       train_valid;
  mc_sb_body_t                train_out;
  logic                       crc_err_evt;

  mc_sbfc_tx #(
      .CFG(CFG_B)
  ) u_tx (
      .clk          (clk_t),
      .rst_n        (rst_t_n),
      .link         (link),
      .exp_seq      (exp_seq),
      .nak_req      (nak_req),
      .nak_sent     (nak_sent),
      .hdr_cred     (hdr_cred),
      .hdr_cred_take(hdr_cred_take),
      .train_en     (train_en),
      .train_body   (train_in),
      .sb_clk       (sb_clk),
      .sb_rst_n     (sb_rst_n),
      .sb_tx_clk    (sb_tx_clk),
      .sb_tx_sync   (sb_tx_sync),
      .sb_tx_data   (sb_tx_data)
  );

  mc_sbfc_rx #(
      .CFG(CFG_B)
  ) u_rx (
      .clk        (clk_r),
      .rst_n      (rst_r_n),
      .sb_rx_clk  (sb_rx_clk),
      .sb_rx_rst_n(sb_rx_rst_n),
      .sb_rx_sync (sb_rx_sync),
      .sb_rx_data (sb_rx_data),
      .ret        (ret),
      .train_valid(train_valid),
      .train_body (train_out),
      .crc_err_evt(crc_err_evt)
  );

  // ===========================================================================
  // Power-up state
  // ===========================================================================

  // The framer's reset synchronizers and frame register are loaded with ones
  // after the resets have fallen, as a random power-up state leaves them when
  // the reset input is low from time zero. The type 0xF is then rejected by
  // a_type_known unless the framer is still held in reset.
  initial begin
    #2;
    force u_tx.u_core_cross_rst.chain = '1;
    force u_tx.u_sb_cross_rst.chain = '1;
    force u_tx.u_sb_local_rst.chain = '1;
    force u_tx.started = 1'b1;
    force u_tx.type_q = mc_sb_type_e'(4'hF);
    #1;
    release u_tx.u_core_cross_rst.chain;
    release u_tx.u_sb_cross_rst.chain;
    release u_tx.u_sb_local_rst.chain;
    release u_tx.started;
    release u_tx.type_q;

    @(posedge sb_clk);
    if (u_tx.sb_local_rst_n || u_tx.sb_cross_rst_n)
      fail("framer sideband reset released at power-up while sb_rst_n is low");
    @(posedge clk_t);
    if (u_tx.core_cross_rst_n) fail("framer core reset released at power-up while rst_n is low");
  end

  // ===========================================================================
  // Reference CRC-8
  // ===========================================================================

  // Table of byte remainders, built by long division over a 16-bit word
  logic [7:0] crc_table[256];

  function automatic logic [7:0] divide_byte(logic [7:0] value);
    logic [15:0] word;
    word = {value, 8'h00};
    for (int position = 15; position >= 8; position--) begin
      if (word[position]) word = word ^ (16'h0107 << (position - 8));
    end
    return word[7:0];
  endfunction

  function automatic logic [7:0] ref_crc8(logic [55:0] bits);
    logic [7:0] crc;
    crc = 8'h00;
    for (int index = 0; index < 7; index++) crc = crc_table[crc^bits[8*index+:8]];
    return crc;
  endfunction

  task automatic crc_self_test();
    logic  [7:0] crc;
    string       text;
    text = "123456789";
    crc  = 8'h00;
    for (int index = 0; index < text.len(); index++) crc = crc_table[crc^text[index]];
    if (crc != 8'hF4) fail($sformatf("reference CRC-8 check value %02x, not f4", crc));
  endtask

  // ===========================================================================
  // Disturbance times
  // ===========================================================================

  longint      tx_disturb;  // last end of a transmit-side reset or flush
  longint      flush_time;  // last link.init or start of a transmit-side reset
  longint      rx_disturb;  // last end of a reset that can lose frames in flight
  longint      ack_disturb;  // last end of any event that stops normal frames
  logic        nak_pause;

  // ===========================================================================
  // Transmit core stimulus
  // ===========================================================================

  int unsigned exp_model;
  int unsigned step_percent;
  int unsigned nak_percent;
  int unsigned cred_serial;
  logic        exp_jump;
  int unsigned exp_jump_value;
  hist_t       ack_hist                                                          [$];
  longint      ack_base;
  longint      ack_last;
  mc_sb_body_t train_hist                                                        [$];
  int          train_last;
  take_t       taken                                                             [$];
  longint      nak_times                                                         [$];
  int unsigned nak_sent_count;
  int unsigned cred_take_count;
  int unsigned sb_low_edges;

  function automatic pair_t make_pair(int unsigned serial);
    mc_cred_upd_t [1:0] pair;
    pair[0].chan  = serial[19:12];
    pair[0].limit = serial[11:0];
    pair[1].chan  = serial[19:12] ^ 8'h5A;
    pair[1].limit = serial[11:0] ^ 12'hC33;
    return pair;
  endfunction

  always @(posedge clk_t) begin
    // Transfers taken at this edge
    if (!sb_rst_n) sb_low_edges++;
    else sb_low_edges = 0;
    if (nak_sent) begin
      if (!nak_req) fail("nak_sent without nak_req");
      // The sideband half already dropped it
      if (sb_rst_n) nak_times.push_back($time);
      nak_sent_count++;
    end
    if (hdr_cred_take) begin
      taken.push_back('{pair: hdr_cred, t: $time});
      cred_take_count++;
      cred_serial++;
    end

    // The core half follows a sideband reset at the second or third edge
    if ((!rst_t_n || sb_low_edges > 3) && (nak_sent || hdr_cred_take))
      fail("transfer accepted while the transmit side is in reset");

    // Next inputs
    if (!rst_t_n) begin
      exp_model = 0;
    end else if (exp_jump) begin
      exp_model = exp_jump_value;
      exp_jump  = 1'b0;
    end else if ($urandom_range(0, 99) < step_percent) begin
      exp_model = (exp_model + 1) % (1 << SeqW);
    end
    if (exp_model != exp_seq) ack_hist.push_back('{value: exp_model, t: $time});
    exp_seq  <= mc_seq_t'(exp_model);
    hdr_cred <= make_pair(cred_serial);
    if (nak_sent) nak_req <= 1'b0;
    else if (!nak_req && !nak_pause && $urandom_range(0, 999) < nak_percent) nak_req <= 1'b1;
  end

  // ===========================================================================
  // Wire, monitor and error injection
  // ===========================================================================

  logic        [ SbWires+1:0] line             [LineDepth];
  logic        [ SbWires-1:0] mask_line        [LineDepth];
  int unsigned                write_index;
  logic        [ SbWires-1:0] err_mask;
  logic                       mon_clk;
  logic                       in_frame;
  int unsigned                nibble;
  logic        [SbFrameW-1:0] frame_bits;
  logic        [SbFrameW-1:0] err_pattern;
  logic                       frame_corrupt;
  logic                       frame_aborted;
  int unsigned                err_percent;
  int unsigned                burst_left;
  int unsigned                corrupt_count;
  int unsigned                wire_frames;
  int unsigned                wire_naks;
  longint                     last_tx_sb_reset;
  wire_t                      wire_q           [        $];
  logic                       tx_quiet;
  longint                     tx_core_fall;
  longint                     last_sync;
  int                         wire_train_index;
  int unsigned                held_slots;
  int unsigned                first_frames;

  function automatic logic [SbFrameW-1:0] pick_error();
    logic        [SbFrameW-1:0] pattern;
    int unsigned                start;
    do begin
      pattern = '0;
      case ($urandom_range(
          0, 2
      ))
        0: pattern[$urandom_range(0, SbFrameW-1)] = 1'b1;
        1: begin
          start = $urandom_range(0, SbFrameW - 8);
          pattern[start+:8] = 8'($urandom_range(1, 255));
        end
        default: repeat ($urandom_range(2, 6)) pattern[$urandom_range(0, SbFrameW-1)] ^= 1'b1;
      endcase
      // The CRC is linear, so a pattern that is itself a codeword would pass
    end while (pattern == '0 || ref_crc8(
        pattern[55:0]
    ) == pattern[63:56]);
    return pattern;
  endfunction

  task automatic wire_frame_done();
    mc_sb_frame_t frame;
    wire_t        entry;
    pair_t        pair;
    frame = mc_sb_frame_t'(frame_bits);
    entry = '{
        frame: frame,
        corrupt: frame_corrupt,
        t: $time,
        t_nak: 0,
        t_cred: 0,
        generated: 1'b0
    };
    wire_frames++;
    if (ref_crc8(frame_bits[55:0]) != frame.crc)
      fail($sformatf("frame CRC %02x, reference %02x", frame.crc, ref_crc8(frame_bits[55:0])));
    if (!(frame.ftype inside {SB_CRED0, SB_CRED1, SB_CRED2, SB_TRAIN}))
      fail($sformatf("frame type %0h sent", frame.ftype));

    if (frame.ftype != SB_TRAIN) begin
      if (frame.body.nak) begin
        wire_naks++;
        if (nak_times.size() == 0) fail("NAK frame without a NAK taken");
        else entry.t_nak = nak_times.pop_front();
      end
      if (frame.ftype == SB_CRED2) begin
        pair = {frame.body.cred1, frame.body.cred0};
        forever begin
          if (taken.size() == 0) begin
            fail("credit pair on the wire that was never taken");
            break;
          end
          if (taken[0].pair == pair) begin
            // A frame already built when the flush came may still leave
            if (taken[0].t < flush_time && $time > flush_time + 200_000)
              fail($sformatf("credit pair %h of the old epoch sent after a flush", pair));
            entry.t_cred = taken.pop_front().t;
            break;
          end
          if (taken[0].t > tx_disturb) begin
            fail($sformatf("credit pair %h out of order, expected %h", pair, taken[0].pair));
            break;
          end
          void'(taken.pop_front());
        end
      end else if (frame.ftype != SB_CRED0) begin
        fail("the framer sent a frame type it never uses");
      end
    end else if (!gen_mode) begin
      // A training frame carries a body offered since the last reset of the
      // transmit side, never the value the reset left in the register
      while (wire_train_index < train_hist.size() && train_hist[wire_train_index] != frame.body)
      wire_train_index++;
      if (wire_train_index >= train_hist.size())
        fail($sformatf(
             "training frame on the wire with body %h, not offered since the reset", frame.body));
    end
    if (!gen_mode) wire_q.push_back(entry);
  endtask

  always @(posedge mon_clk or negedge mon_clk) begin
    if (mon_clk && sb_tx_sync) begin
      if (in_frame && nibble != 16 && !frame_aborted && $time - last_tx_sb_reset > 200_000)
        fail("sync inside a frame");
      if (!rst_t_n && $time - tx_core_fall > quiet_bound_ps())
        fail("frame started while the framer core is in reset");
      if (rst_t_n && sb_rst_n) tx_quiet = 1'b0;
      last_sync     = $time;
      in_frame      = 1'b1;
      nibble        = 0;
      frame_aborted = !sb_rst_n;
      frame_corrupt = 1'b0;
      err_pattern   = '0;
      if (burst_left > 0) begin
        burst_left--;
        frame_corrupt = 1'b1;
      end else if ($urandom_range(0, 999) < err_percent) begin
        frame_corrupt = 1'b1;
      end
      if (frame_corrupt) err_pattern = pick_error();
    end else if (mon_clk && in_frame && nibble == 16) begin
      in_frame = 1'b0;
      if (!tx_quiet && $time - last_tx_sb_reset > 200_000) fail("gap after a frame");
    end
    if (!sb_rst_n) frame_aborted = 1'b1;
    err_mask = '0;
    if (in_frame && nibble < 16) begin
      frame_bits[4*nibble+:4] = sb_tx_data;
      err_mask = err_pattern[4*nibble+:4];
      nibble++;
      if (nibble == 16 && !frame_aborted) begin
        if (frame_corrupt) corrupt_count++;
        wire_frame_done();
      end
    end
  end

  // A reset of either transmit domain clears the training body crossing, so
  // the framer may leave frame slots empty until the body crosses again
  always @(negedge rst_t_n) begin
    tx_quiet     = 1'b1;
    tx_core_fall = $time;
  end

  always @(negedge sb_rst_n) tx_quiet = 1'b1;

  // Sampled delay line: the clock and the monitor see the same samples, so
  // the quantization moves every edge together.
  function automatic int unsigned back(int unsigned ps);
    return (write_index + LineDepth - ps / StepPs) % LineDepth;
  endfunction

  initial begin
    write_index = 0;
    for (int index = 0; index < LineDepth; index++) begin
      line[index]      = '0;
      mask_line[index] = '0;
    end
    err_mask = '0;
    forever begin
      #(StepPs);
      write_index = (write_index + 1) % LineDepth;
      if (gen_mode) line[write_index] = {sb_clk, gen_sync, gen_data};
      else line[write_index] = {sb_tx_clk === 1'b1, sb_tx_sync === 1'b1, sb_tx_data};
      mask_line[write_index] = err_mask;
      mon_clk                = line[back(MonitorPs)][SbWires+1];
      sb_rx_clk              = line[back(wire_ps+QuarterPs)][SbWires+1];
      sb_rx_sync             = line[back(wire_ps)][SbWires];
      sb_rx_data             = line[back(wire_ps)][3:0] ^ mask_line[back(wire_ps)];
    end
  end

  // ===========================================================================
  // Receive core checks
  // ===========================================================================

  int unsigned good_frames;
  int unsigned train_frames;
  int unsigned err_events;
  int unsigned nak_rx;
  int unsigned cred_rx;
  int unsigned lost_frames;
  int unsigned corrupt_skipped;
  longint      ack_lag_max;
  longint      ack_lag_sum;
  int unsigned ack_lag_n;
  longint      nak_lag_max;
  longint      nak_lag_sum;
  int unsigned nak_lag_n;
  longint      cred_lag_max;
  longint      cred_lag_sum;
  int unsigned cred_lag_n;
  mc_seq_t     held_ack;
  logic        held_valid;

  function automatic logic event_matches(wire_t entry);
    mc_sb_frame_t frame;
    frame = entry.frame;
    if (train_valid) return frame.ftype == SB_TRAIN && frame.body == train_out;
    if (frame.ftype == SB_TRAIN) return 1'b0;
    if (ret.ack != frame.body.ack || ret.nak != frame.body.nak) return 1'b0;
    case (frame.ftype)
      SB_CRED0: return ret.cred_valid == 2'b00;
      SB_CRED1: return ret.cred_valid == 2'b01 && ret.cred[0] == frame.body.cred0;
      SB_CRED2:
      return ret.cred_valid == 2'b11 && ret.cred[0] == frame.body.cred0 &&
          ret.cred[1] == frame.body.cred1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic check_ack(longint now, int unsigned skipped);
    longint found;
    longint lag;
    int     slot;
    int     lowest;
    found  = -1;
    lowest = (ack_last > ack_base) ? int'(ack_last - ack_base) : 0;
    // A value younger than the shortest path through both crossings and a
    // whole frame cannot have arrived yet. Skipping it keeps a value that
    // repeats within a short time, for example zero after a reset just past
    // a wrap, from matching the wrong entry.
    for (slot = ack_hist.size() - 1; slot >= lowest; slot--) begin
      if (ack_hist[slot].t > now - 64'(2 * sb_half) * 14) continue;
      if (ack_hist[slot].value == 32'(ret.ack)) begin
        found = ack_base + 64'(slot);
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("acknowledge %0d is not a value of exp_seq since the last one", ret.ack));
      return;
    end
    slot = int'(found - ack_base);

    // Every value newly covered by this acknowledge is delivered now. A value
    // set before or just after the last disturbance is not timed.
    for (int index = lowest + 1; index <= slot; index++) begin
      if (ack_hist[index].t > ack_disturb + 300_000) begin
        lag = now - ack_hist[index].t;
        // Each dropped frame before this one adds a frame time
        if (lag > ack_bound_ps() + 64'(skipped) * 16 * sb_half)
          fail($sformatf("acknowledge lag %0d ps after %0d dropped frames", lag, skipped));
        if (skipped == 0) begin
          if (lag > ack_lag_max) ack_lag_max = lag;
          ack_lag_sum += lag;
          ack_lag_n++;
        end
      end
    end
    ack_last = found;

    // Keep the values that a later frame can still report
    while (ack_hist.size() > 4 && ack_base + 2 < ack_last && ack_hist[0].t < now - 20_000_000) begin
      void'(ack_hist.pop_front());
      ack_base++;
    end
  endtask

  always @(posedge clk_r) begin
    wire_t       entry;
    logic        matched;
    int unsigned skipped;
    if (!rst_r_n) begin
      held_valid = 1'b0;
    end else if (ret.valid || train_valid) begin
      matched = 1'b0;
      skipped = 0;
      while (wire_q.size() > 0) begin
        entry = wire_q.pop_front();
        if (entry.corrupt) begin
          corrupt_skipped++;
          skipped++;
          continue;
        end
        if (event_matches(entry)) begin
          matched = 1'b1;
          break;
        end
        if (entry.t > rx_disturb + 400_000 && entry.t > last_tx_sb_reset + 400_000)
          fail($sformatf("good frame sent at %0t lost", entry.t));
        lost_frames++;
        skipped++;
      end
      if (!matched) fail("frame delivered that was not sent");
      if (ret.valid && matched) begin
        good_frames++;
        if (!entry.generated) check_ack($time, skipped);
        held_ack   = ret.ack;
        held_valid = 1'b1;
        if (ret.nak) begin
          nak_rx++;
          if (entry.t_nak > tx_disturb + 300_000) begin
            if ($time - entry.t_nak > nak_bound_ps())
              fail($sformatf("NAK lag %0d ps", $time - entry.t_nak));
            if ($time - entry.t_nak > nak_lag_max) nak_lag_max = $time - entry.t_nak;
            nak_lag_sum += $time - entry.t_nak;
            nak_lag_n++;
          end
        end
        if (ret.cred_valid != 2'b00) begin
          cred_rx++;
          if (entry.t_cred > tx_disturb + 300_000) begin
            if ($time - entry.t_cred > cred_bound_ps())
              fail($sformatf("credit lag %0d ps", $time - entry.t_cred));
            if ($time - entry.t_cred > cred_lag_max) cred_lag_max = $time - entry.t_cred;
            cred_lag_sum += $time - entry.t_cred;
            cred_lag_n++;
          end
        end
      end
      if (train_valid && matched) begin
        train_frames++;
        if (!entry.generated) begin
          while (train_last < train_hist.size() && train_hist[train_last] != train_out)
          train_last++;
          if (train_last >= train_hist.size()) fail("training body that was never offered");
        end
      end
    end else if (held_valid && ret.ack != held_ack) begin
      fail("acknowledge changed without a good frame");
    end
    if (crc_err_evt) err_events++;
    if (!rst_r_n && (ret.valid || train_valid || crc_err_evt)) fail("output while in reset");
  end

  // ===========================================================================
  // Bounds
  // ===========================================================================

  // Worst lags from the transmit core input to the receive core output. The
  // sideband part is counted in sideband cycles, the rest in core cycles.
  // The last term covers the sampling step of the wire model.
  function automatic longint ack_bound_ps();
    return 64'(2 * tx_core_half) + 64'(2 * sb_half) * 24 + QuarterPs + wire_ps +
        64'(2 * rx_core_half) * 4 + 64'(2 * StepPs);
  endfunction

  // A frame already built may still leave after the framer core reset falls
  function automatic longint quiet_bound_ps();
    return 64'(2 * sb_half) * 12 + MonitorPs;
  endfunction

  // Core reset synchronizer and handshake, sideband synchronizer, wait for
  // the frame slot, load and the output register
  function automatic longint first_frame_bound_ps();
    return 64'(2 * tx_core_half) * 6 + 64'(2 * sb_half) * 18 + MonitorPs;
  endfunction

  function automatic longint nak_bound_ps();
    return ack_bound_ps();
  endfunction

  function automatic longint cred_bound_ps();
    return ack_bound_ps();
  endfunction

  // ===========================================================================
  // Frame generator
  // ===========================================================================

  // Drives the receive wires in place of the framer, with frame types and
  // framing faults that the framer never produces
  logic                      gen_mode;
  logic                      gen_sync;
  logic        [SbWires-1:0] gen_data;
  int unsigned               gen_drops;

  task automatic gen_beats(logic [SbFrameW-1:0] bits, int unsigned beats);
    for (int beat = 0; beat < beats; beat++) begin
      @(posedge sb_clk);
      gen_sync = beat == 0;
      gen_data = bits[8*beat+:4];
      @(negedge sb_clk);
      gen_data = bits[8*beat+4+:4];
    end
  endtask

  task automatic gen_idle(int unsigned beats);
    repeat (beats) begin
      @(posedge sb_clk);
      gen_sync = 1'b0;
      gen_data = '0;
    end
  endtask

  function automatic logic [SbFrameW-1:0] gen_frame(mc_sb_type_e ftype, logic good_crc);
    mc_sb_frame_t frame;
    frame.ftype     = ftype;
    frame.body      = mc_sb_body_t'(SbBodyW'({$urandom, $urandom}));
    frame.body.rsvd = 1'b0;
    frame.crc       = ref_crc8({frame.body, frame.ftype});
    if (!good_crc) frame.crc = frame.crc ^ 8'($urandom_range(1, 255));
    return frame;
  endfunction

  // Head of a frame cut by a framer reset and padded with zeros, drawn until
  // its CRC-8 matches by chance
  function automatic logic [SbFrameW-1:0] gen_cut_head();
    logic        [SbFrameW-1:0] bits;
    int unsigned                edges;
    do begin
      bits  = gen_frame(mc_sb_type_e'($urandom_range(1, 3)), 1'b1);
      edges = $urandom_range(1, 15);
      bits  = bits & ((SbFrameW'(1) << (4 * edges)) - 1'b1);
    end while (ref_crc8(
        bits[55:0]
    ) != bits[SbFrameW-1:56]);
    return bits;
  endfunction

  task automatic gen_push(logic [SbFrameW-1:0] bits, logic drop);
    wire_q.push_back('{frame: bits, corrupt: drop, t: $time, t_nak: 0, t_cred: 0,
                     generated: 1'b1});
    if (drop) gen_drops++;
  endtask

  task automatic generator_phase(int unsigned frames);
    logic        [SbFrameW-1:0] bits;
    mc_sb_type_e                ftype;
    int unsigned                kind;

    // Switch over, and let the frame cut by the switch drop out
    err_percent = 0;
    burst_left  = 0;
    gen_sync    = 1'b0;
    gen_data    = '0;
    @(posedge sb_clk);
    gen_mode   = 1'b1;
    rx_disturb = $time;
    gen_idle(12);
    #(1_000_000);
    err_events = 0;
    gen_drops = 0;

    // The all-zero frame has a good CRC and is still not a frame
    bits = '0;
    gen_beats(bits, 8);
    gen_push(bits, 1'b1);

    repeat (frames) begin
      kind = $urandom_range(0, 9);
      case (kind)
        0, 1, 2, 3, 4: begin
          ftype = mc_sb_type_e'($urandom_range(1, 3));
          bits  = gen_frame(ftype, 1'b1);
          gen_beats(bits, 8);
          gen_push(bits, 1'b0);
        end
        5: begin
          bits = gen_frame(SB_TRAIN, 1'b1);
          gen_beats(bits, 8);
          gen_push(bits, 1'b0);
        end
        6: begin
          do
          ftype = mc_sb_type_e'($urandom_range(0, 15));
          while (ftype inside {SB_CRED0, SB_CRED1, SB_CRED2, SB_TRAIN});
          bits = gen_frame(ftype, 1'b1);
          gen_beats(bits, 8);
          gen_push(bits, 1'b1);
        end
        7: begin
          bits = gen_frame(mc_sb_type_e'($urandom_range(1, 3)), 1'b0);
          gen_beats(bits, 8);
          gen_push(bits, 1'b1);
        end
        8: begin
          // Cut short by the sync of the next frame
          bits = gen_frame(SB_CRED2, 1'b1);
          gen_beats(bits, $urandom_range(1, 7));
          gen_push(bits, 1'b1);
        end
        default: begin
          // Complete, but no sync follows
          bits = gen_frame(SB_CRED2, 1'b1);
          gen_beats(bits, 8);
          gen_push(bits, 1'b1);
          gen_idle($urandom_range(1, 12));
        end
      endcase
    end

    // Cut heads that pass the CRC-8 are rejected by the missing sync alone
    repeat (8) begin
      bits = gen_cut_head();
      gen_beats(bits, 8);
      gen_push(bits, 1'b1);
      gen_idle($urandom_range(1, 12));
    end

    // The last frame needs a sync behind it, so end on one that is dropped
    bits = gen_frame(SB_CRED0, 1'b1);
    gen_beats(bits, 8);
    gen_push(bits, 1'b1);
    gen_idle(20);
    #(2_000_000);
    if (err_events != gen_drops)
      fail($sformatf("generated frames: %0d dropped, %0d expected", err_events, gen_drops));
    foreach (wire_q[index]) begin
      if (wire_q[index].generated && !wire_q[index].corrupt) begin
        fail("generated frame never delivered");
        break;
      end
    end
    $display("generated frames: %0d dropped as expected, %0d good and training frames so far",
             gen_drops, good_frames + train_frames);

    // Switch back
    @(posedge sb_clk);
    gen_mode    = 1'b0;
    rx_disturb  = $time;
    ack_disturb = $time;
    #(1_000_000);
    err_events    = 0;
    corrupt_count = 0;
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic tx_core_cycles(int unsigned count);
    repeat (count) @(posedge clk_t);
  endtask

  task automatic training(int unsigned changes);
    @(posedge clk_t);
    train_en    <= 1'b1;
    link.active <= 1'b0;
    repeat (changes) begin
      tx_core_cycles($urandom_range(30, 200));
      @(posedge clk_t);
      train_in <= mc_sb_body_t'(SbBodyW'({$urandom, $urandom}));
      @(posedge clk_t);
      train_hist.push_back(train_in);
    end
    tx_core_cycles(100);
    exp_jump_value = $urandom_range(0, (1 << SeqW) - 1);
    exp_jump       = 1'b1;
    @(posedge clk_t);
    link.init <= 1'b1;
    flush_time = $time;
    @(posedge clk_t);
    link.init <= 1'b0;
    tx_core_cycles($urandom_range(1, 40));
    train_en    <= 1'b0;
    link.active <= 1'b1;
    tx_disturb  = $time;
    ack_disturb = $time;
  endtask

  // Stop injecting errors and let every frame in flight arrive, then compare
  // the dropped frames with the corrupted ones.
  task automatic checkpoint(string name, logic strict);
    err_percent = 0;
    burst_left  = 0;
    #(3_000_000);
    if (strict && err_events != corrupt_count)
      fail($sformatf("%s: %0d frames dropped, %0d corrupted", name, err_events, corrupt_count));
    $display("%s: %0d frames on the wire, %0d corrupted, %0d dropped, %0d good, %0d training",
             name, wire_frames, corrupt_count, err_events, good_frames, train_frames);
    err_events    = 0;
    corrupt_count = 0;
  endtask

  // After a transmit-side reset ends, the first frame carries the body the
  // core offers now and leaves within the bound
  task automatic expect_first_frame(string what);
    longint release_time;
    release_time     = $time;
    tx_disturb       = $time;
    rx_disturb       = $time;
    ack_disturb      = $time;
    wire_train_index = train_hist.size() - 1;
    #(first_frame_bound_ps());
    if (last_sync < release_time)
      fail($sformatf("no frame within %0d ps after the %s", first_frame_bound_ps(), what));
    else first_frames++;
  endtask

  task automatic reset_one(int unsigned which);
    longint hold;
    nak_pause = 1'b1;
    #(600_000);
    hold = 64'($urandom_range(100_000, 2_000_000));
    case (which)
      0: begin
        $display("%0t: transmit core reset", $time);
        #($urandom_range(0, 2999));
        rst_t_n = 1'b0;
        nak_req = 1'b1;
        flush_time = $time;
        #(hold);
        @(posedge clk_t);
        rst_t_n <= 1'b1;
        @(posedge clk_t);
        expect_first_frame("transmit core reset");
      end
      1: begin
        $display("%0t: transmit sideband reset", $time);
        #($urandom_range(0, 7999));
        sb_rst_n = 1'b0;
        nak_req = 1'b1;
        flush_time = $time;
        last_tx_sb_reset = $time;
        #(hold);
        sb_rst_n = 1'b1;
        last_tx_sb_reset = $time;
        expect_first_frame("transmit sideband reset");
      end
      2: begin
        $display("%0t: receive core reset", $time);
        #($urandom_range(0, 2999));
        rst_r_n = 1'b0;
        nak_req = 1'b1;
        #(hold);
        @(posedge clk_r);
        rst_r_n <= 1'b1;
        @(posedge clk_r);
      end
      default: begin
        $display("%0t: receive sideband reset", $time);
        #($urandom_range(0, 7999));
        sb_rx_rst_n = 1'b0;
        nak_req = 1'b1;
        #(hold);
        sb_rx_rst_n = 1'b1;
      end
    endcase
    if (which < 2) tx_disturb = $time;
    rx_disturb  = $time;
    ack_disturb = $time;
    #(600_000);
    nak_pause = 1'b0;
  endtask

  // The framer core stays in reset after its sideband reset ends, so the
  // framer runs while the training body cannot cross. Every slot must stay
  // empty until the core leaves reset.
  task automatic held_core_reset();
    longint hold;
    longint sb_release;
    nak_pause = 1'b1;
    #(600_000);
    $display("%0t: framer core reset held past its sideband reset", $time);
    #($urandom_range(0, 7999));
    if ($urandom_range(0, 1) == 0) begin
      sb_rst_n = 1'b0;
      #($urandom_range(0, 7999));
      rst_t_n = 1'b0;
    end else begin
      rst_t_n = 1'b0;
      #($urandom_range(0, 7999));
      sb_rst_n = 1'b0;
    end
    nak_req          = 1'b1;
    flush_time       = $time;
    last_tx_sb_reset = $time;
    #($urandom_range(100_000, 600_000));
    sb_rst_n = 1'b1;
    last_tx_sb_reset = $time;
    sb_release = $time;

    hold = 64'($urandom_range(1_000_000, 3_000_000));
    #(hold);
    if (last_sync > sb_release) fail("frame sent before the training body crossed");
    held_slots += int'(hold / (64'(16) * sb_half));
    @(posedge clk_t);
    rst_t_n <= 1'b1;
    @(posedge clk_t);
    expect_first_frame("held framer core reset");
    tx_disturb  = $time;
    rx_disturb  = $time;
    ack_disturb = $time;
    #(600_000);
    nak_pause = 1'b0;
  endtask

  // Sideband resets of the framer released up to 400 ps ahead of a sideband
  // edge, where its own synchronizer wins most over the core side
  task automatic aimed_sideband_reset();
    nak_pause = 1'b1;
    #(600_000);
    @(posedge sb_clk);
    #($urandom_range(0, 7999));
    sb_rst_n         = 1'b0;
    nak_req          = 1'b1;
    flush_time       = $time;
    last_tx_sb_reset = $time;
    #($urandom_range(100_000, 400_000));
    @(posedge sb_clk);
    #(2 * sb_half - $urandom_range(50, 400));
    sb_rst_n = 1'b1;
    last_tx_sb_reset = $time;
    expect_first_frame("aimed sideband reset");
    tx_disturb  = $time;
    rx_disturb  = $time;
    ack_disturb = $time;
    #(600_000);
    nak_pause = 1'b0;
  endtask

  // ===========================================================================
  // Sideband resets between core edges
  // ===========================================================================

  int unsigned edge_trials[3];

  // The reset falls inside a core cycle that ends with a frame popped, a NAK
  // taken or a credit pair taken. Every signal that a core register loads
  // from must still hold its value just before the next edge.
  task automatic edge_reset(int unsigned kind);
    longint      edge_time;
    longint      period;
    longint      hold;
    logic        pop_valid_before;
    logic        bad_before;
    mc_sb_type_e type_before;
    mc_sb_body_t body_before;
    logic        nak_before;
    logic        take_before;
    string       what;

    nak_pause = 1'b1;
    #(600_000);
    hold = 64'($urandom_range(100_000, 400_000));

    // Wait for the transfer
    case (kind)
      0: begin
        what = "frame pop";
        do begin
          @(posedge clk_r);
          edge_time = $time;
          #1;
        end while (!u_rx.pop_normal);
        period = 64'(2 * rx_core_half);
      end
      1: begin
        what = "NAK take";
        // Sample after the request has reached nak_sent
        do begin
          @(posedge clk_t);
          edge_time = $time;
          #1;
          nak_req = 1'b1;
          #1;
        end while (!nak_sent);
        period = 64'(2 * tx_core_half);
      end
      default: begin
        what = "credit take";
        do begin
          @(posedge clk_t);
          edge_time = $time;
          #1;
        end while (!hdr_cred_take);
        period = 64'(2 * tx_core_half);
      end
    endcase
    pop_valid_before = u_rx.pop_valid;
    bad_before       = u_rx.pop_entry.bad;
    type_before      = u_rx.pop_entry.ftype;
    body_before      = u_rx.pop_entry.body;
    nak_before       = nak_sent;
    take_before      = hdr_cred_take;

    // Reset inside the cycle
    #(edge_time + 64'($urandom_range(50, int'(period) - 100)) - $time);
    if (kind == 0) begin
      sb_rx_rst_n = 1'b0;
    end else begin
      sb_rst_n         = 1'b0;
      flush_time       = $time;
      last_tx_sb_reset = $time;
    end

    // Just before the next edge
    #(edge_time + period - 1 - $time);
    if (kind == 0) begin
      if (u_rx.pop_valid != pop_valid_before || u_rx.pop_entry.bad != bad_before ||
          u_rx.pop_entry.ftype != type_before || u_rx.pop_entry.body != body_before)
        fail("sideband reset changed the popped frame before the next core edge");
    end else begin
      if (nak_sent != nak_before)
        fail($sformatf("sideband reset during a %s changed nak_sent before the next edge", what));
      if (hdr_cred_take != take_before)
        fail($sformatf("sideband reset during a %s changed hdr_cred_take before the next edge", what
             ));
    end
    edge_trials[kind]++;

    #(hold);
    if (kind == 0) begin
      sb_rx_rst_n = 1'b1;
    end else begin
      sb_rst_n = 1'b1;
      last_tx_sb_reset = $time;
      expect_first_frame(what);
    end
    tx_disturb  = $time;
    rx_disturb  = $time;
    ack_disturb = $time;
    #(600_000);
    nak_pause = 1'b0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int unsigned order[$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sb_phase_set = 1'b0;
    sb_phase     = 0;
    case (seed % 4)
      0: begin
        sb_half      = 4003;
        tx_core_half = 1500;
        rx_core_half = 1501;
        wire_ps      = 1500;
      end
      1: begin
        sb_half      = 3997;
        tx_core_half = 1501;
        rx_core_half = 1499;
        wire_ps      = 4300;
      end
      2: begin
        sb_half      = 4000;
        tx_core_half = 1499;
        rx_core_half = 1500;
        wire_ps      = $urandom_range(0, 6000);
      end
      default: begin
        sb_half      = 4003;
        tx_core_half = 1500;
        rx_core_half = 1500;
        wire_ps      = 700;
      end
    endcase

    // Sideband clock of the build B acknowledge crossing test, seed 3
    if (seed == 5) begin
      sb_half      = 3996;
      sb_phase     = 2777;
      sb_phase_set = 1'b1;
      wire_ps      = 3000;
    end
    $display("seed %0d: sideband %0d ps, cores %0d and %0d ps, wire %0d ps", seed, 2 * sb_half,
             2 * tx_core_half, 2 * rx_core_half, wire_ps);

    for (int value = 0; value < 256; value++) crc_table[value] = divide_byte(8'(value));
    crc_self_test();

    // Every reset falls once at the start, so that no flop keeps a random
    // value while its reset is held
    errors      = 0;
    rst_t_n     = 1'b1;
    rst_r_n     = 1'b1;
    sb_rst_n    = 1'b1;
    sb_rx_rst_n = 1'b1;
    #1;
    rst_t_n          = 1'b0;
    rst_r_n          = 1'b0;
    sb_rst_n         = 1'b0;
    sb_rx_rst_n      = 1'b0;
    link             = '0;
    exp_seq          = '0;
    exp_model        = 0;
    exp_jump         = 1'b0;
    nak_req          = 1'b0;
    hdr_cred         = '0;
    train_en         = 1'b1;
    train_in         = '0;
    cred_serial      = 1;
    step_percent     = 50;
    nak_percent      = 4;
    err_percent      = 0;
    burst_left       = 0;
    nak_pause        = 1'b0;
    in_frame         = 1'b0;
    nibble           = 0;
    frame_aborted    = 1'b1;
    ack_base         = 0;
    ack_last         = 0;
    train_last       = 0;
    tx_disturb       = 0;
    flush_time       = 0;
    rx_disturb       = 0;
    ack_disturb      = 0;
    last_tx_sb_reset = 0;
    tx_quiet         = 1'b1;
    tx_core_fall     = 0;
    last_sync        = 0;
    wire_train_index = 0;
    held_slots       = 0;
    first_frames     = 0;
    sb_low_edges     = 0;
    edge_trials      = '{0, 0, 0};
    ack_lag_max      = 0;
    nak_lag_max      = 0;
    cred_lag_max     = 0;
    train_hist.push_back('0);
    ack_hist.push_back('{value: 0, t: 0});
    gen_mode  = 1'b0;
    gen_sync  = 1'b0;
    gen_data  = '0;
    gen_drops = 0;
    clocks_go = 1'b1;

    // Watchdog
    fork
      begin
        #(WatchdogPs);
        $display("ERROR: watchdog expired");
        $display("TEST FAILED");
        $finish;
      end
    join_none

    // Bring-up
    #(40_000);
    sb_rst_n = 1'b1;
    #($urandom_range(0, 9000));
    sb_rx_rst_n = 1'b1;
    @(posedge clk_r);
    rst_r_n <= 1'b1;
    @(posedge clk_t);
    rst_t_n <= 1'b1;
    training(6);
    #(2_000_000);
    if (train_frames == 0) fail("no training frame arrived");
    checkpoint("bring-up", 1'b1);

    // Random errors
    err_percent = 30;
    #(40_000_000);
    checkpoint("random errors", 1'b1);

    // Bursts of errors, with every normal frame carrying credits
    repeat (3) begin
      burst_left = $urandom_range(16, 40);
      #(4_000_000);
    end
    checkpoint("error bursts", 1'b1);

    // Frame types and framing faults that the framer never sends
    generator_phase(200);

    // Each reset alone in mid-traffic, in random order, and a retrain
    order = '{0, 1, 2, 3};
    order.shuffle();
    foreach (order[index]) begin
      err_percent = 20;
      #(3_000_000);
      reset_one(order[index]);
      #(6_000_000);
      if (index == 1) training(2);
    end
    checkpoint("resets", 1'b0);

    // Frame slots while the training body cannot cross
    repeat (4) begin
      err_percent = 20;
      #(2_000_000);
      held_core_reset();
      #(2_000_000);
      aimed_sideband_reset();
    end
    checkpoint("held resets", 1'b0);

    // Sideband resets between core edges
    order = '{0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2};
    order.shuffle();
    foreach (order[index]) begin
      err_percent = 10;
      #($urandom_range(1_000_000, 2_000_000));
      edge_reset(order[index]);
    end
    checkpoint("edge resets", 1'b0);
    foreach (edge_trials[kind]) begin
      if (edge_trials[kind] != 6)
        fail($sformatf("%0d sideband resets between core edges of kind %0d", edge_trials[kind], kind
             ));
    end

    // Fast acknowledge steps and NAKs
    step_percent = 100;
    nak_percent  = 40;
    err_percent  = 30;
    #(20_000_000);
    checkpoint("fast traffic", 1'b1);

    // Drain
    nak_pause = 1'b1;
    @(posedge clk_t);
    link.active <= 1'b0;
    #(3_000_000);
    if (nak_times.size() != 0) fail($sformatf("%0d NAKs taken but never sent", nak_times.size()));
    foreach (taken[index]) begin
      if (taken[index].t > tx_disturb) begin
        fail($sformatf("credit pair %h taken but never sent", taken[index].pair));
        break;
      end
    end
    foreach (wire_q[index]) begin
      if (!wire_q[index].corrupt && wire_q[index].t < $time - 1_000_000) begin
        fail($sformatf("good frame sent at %0t never delivered", wire_q[index].t));
        break;
      end
    end

    // Each check above must have had work to do
    if (nak_rx < 50) fail($sformatf("only %0d NAKs delivered", nak_rx));
    if (cred_rx < 500) fail($sformatf("only %0d credit frames delivered", cred_rx));
    if (corrupt_skipped < 50) fail($sformatf("only %0d corrupted frames", corrupt_skipped));
    if (ack_lag_n < 500) fail("too few acknowledge lags measured");
    if (held_slots < 40) fail($sformatf("only %0d frame slots held empty", held_slots));
    if (first_frames < 10) fail($sformatf("only %0d first frames after a reset", first_frames));
    $display("frame slots held empty by the training body rule: %0d, first frames checked: %0d",
             held_slots, first_frames);
    if (u_tx.u_ack_sync.unresolved == 0)
      fail("the acknowledge synchronizer never sampled a change");
    $display("acknowledge sampling edges that took a changing bit as its old value: %0d",
             u_tx.u_ack_sync.unresolved);

    $display("NAKs: %0d taken, %0d on the wire, %0d delivered", nak_sent_count, wire_naks, nak_rx);
    $display("credit pairs: %0d taken, %0d delivered; frames lost to resets: %0d", cred_take_count,
             cred_rx, lost_frames);
    $display("acknowledge lag ps: worst %0d, mean %0d, bound %0d", ack_lag_max,
             ack_lag_sum / (ack_lag_n > 0 ? ack_lag_n : 1), ack_bound_ps());
    $display("NAK lag ps: worst %0d, mean %0d, bound %0d", nak_lag_max,
             nak_lag_sum / (nak_lag_n > 0 ? nak_lag_n : 1), nak_bound_ps());
    $display("credit lag ps: worst %0d, mean %0d, bound %0d", cred_lag_max,
             cred_lag_sum / (cred_lag_n > 0 ? cred_lag_n : 1), cred_bound_ps());

    if (errors == 0) $display("TEST PASSED tb_sbfc seed %0d", seed);
    else $display("TEST FAILED tb_sbfc seed %0d with %0d errors", seed, errors);
    $finish;
  end

endmodule
