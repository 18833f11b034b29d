// =============================================================================
// tb_lane.svh : lane model and PHY model between two tops
// =============================================================================

typedef enum int {
  HitFlip,
  HitTrainType,
  HitTrainWord
} tb_hit_e;

class tb_lane_model;
  int unsigned      dir;
  localparam int unsigned Depth = 512;

  // Wire monitor of this direction, which classifies every column
  tb_wire_monitor   mon;

  // Knobs
  int unsigned      delay = 96;
  int unsigned      skew[Lanes];
  int unsigned      lane_map[Lanes];
  int unsigned      gap_pct;
  int unsigned      lock_delay[Lanes];
  bit               killed[Lanes];

  // Delay lines, indexed by transmit physical lane
  bit [LaneW-1:0]   line_data[Lanes][Depth];
  bit               line_valid[Lanes][Depth];
  bit [LaneW-1:0]   elastic_data[Lanes][$];
  int unsigned      wr_ptr;
  longint           lock_start;

  // Targeted corruption of the next matching flit slot. The word is the flit
  // word (0 holds the header), -1 picks one at random from word_min up.
  int               corrupt_seq = -1;
  int unsigned      corrupt_idle_count;
  int unsigned      train_type_count;
  int unsigned      train_word_count;
  int               corrupt_cred_chan = -1;
  int unsigned      corrupt_cred_follow;
  bit [CredW-1:0]   follow_limit;
  bit [ChanW-1:0]   follow_chan;
  bit               corrupt_all_data;
  int unsigned      corrupt_marker_count;
  int               marker_lane = -1;
  bit               corrupt_all_flits;
  int               target_word = -1;
  int               target_bit = -1;
  int unsigned      word_min;

  // Exchange words carried with seen set and their CRC-8 made good again
  bit               seen_in_exchange;
  longint unsigned  seen_words;

  // Random single-bit errors, one per error_interval columns on average
  int unsigned      error_interval;
  bit               error_flits_only = 1;
  int unsigned      error_countdown;

  // Plan for the flit slot in progress
  bit               plan_valid;
  tb_hit_e          plan_kind;
  int unsigned      plan_word;
  int unsigned      plan_bit;

  // Record of what was hit
  int unsigned      corrupt_done;
  longint           corrupt_cycles[$];
  mc_link_hdr_t     corrupt_hdrs[$];
  longint unsigned  random_errors;
  longint unsigned  marker_hits;

  // Drive values, indexed by receive physical lane
  bit [Lanes*LaneW-1:0] rx_data;
  bit [Lanes-1:0]   rx_valid;
  bit [Lanes-1:0]   rx_lock;
  bit               rx_ready;

  function new(int unsigned dir);
    this.dir = dir;
    for (int n = 0; n < Lanes; n++) begin
      lane_map[n]   = n;
      lock_delay[n] = 20 + n;
    end
  endfunction

  function void randomize_skew(int unsigned max_skew);
    for (int n = 0; n < Lanes; n++) skew[n] = $urandom % (max_skew + 1);
  endfunction

  function void reverse_lanes();
    for (int n = 0; n < Lanes; n++) lane_map[n] = Lanes - 1 - n;
  endfunction

  function void kill(int unsigned lane);
    killed[lane] = 1;
  endfunction

  function void restore(int unsigned lane);
    killed[lane] = 0;
  endfunction

  function int unsigned live_lanes();
    int unsigned count = 0;
    foreach (killed[n]) if (!killed[n]) count++;
    return count;
  endfunction

  function void restart_lock(longint cycle);
    lock_start = cycle;
  endfunction

  // ===========================================================================
  // Training words
  // ===========================================================================

  // Seen is bit 10 of the message, which starts at bit 28
  function void set_seen(ref bit [FlitW-1:0] column);
    for (int n = 0; n < Lanes; n++) begin
      bit [LaneW-1:0] word = column[n*LaneW+:LaneW];
      if (tb_word_kind(word) != 1 || word[38]) continue;
      word[38]    = 1'b1;
      word[63:56] = tb_lane_check(word[55:0]);
      column[n*LaneW+:LaneW] = word;
      seen_words++;
    end
  endfunction

  // ===========================================================================
  // Corruption
  // ===========================================================================

  function void plan(tb_hit_e kind);
    plan_valid = 1;
    plan_kind  = kind;
    plan_word  = target_word >= 0 ? target_word : word_min + $urandom % (Lanes - word_min);
    plan_bit   = target_bit >= 0 ? target_bit : $urandom % LaneW;
    if (kind != HitFlip) plan_word = 0;
  endfunction

  function void flip(ref bit [FlitW-1:0] column, input int unsigned lane, int unsigned bit_index);
    column[lane*LaneW+bit_index] = !column[lane*LaneW+bit_index];
  endfunction

  // Decides at the first column of a slot which flit to hit, and hits the
  // column that holds the planned word
  function void apply_targets(longint cycle, ref bit [FlitW-1:0] column);
    mc_link_hdr_t hdr;
    bit is_data;
    int unsigned lane;
    if (mon.col_role == ColMarker && corrupt_marker_count > 0) begin
      lane = mon.tx_lane[marker_lane >= 0 ? marker_lane : $urandom % mon.used_lanes];
      flip(column, lane, $urandom % LaneW);
      corrupt_marker_count--;
      marker_hits++;
      $display("[%0d] lane %0d: marker bit error on transmit lane %0d", cycle, dir, lane);
      return;
    end
    if (mon.col_role != ColFlit) return;

    if (mon.col_index == 0) begin
      hdr = mon.slot_hdr;
      is_data = hdr.ftype inside {FT_DATA, FT_DATA_NAK};
      plan_valid = 0;
      if (corrupt_seq >= 0 && is_data && hdr.seq == SeqW'(corrupt_seq)) begin
        plan(HitFlip);
        corrupt_seq = -1;
      end else if (corrupt_idle_count > 0 && hdr.ftype == FT_IDLE) begin
        plan(HitFlip);
        corrupt_idle_count--;
      end else if (train_type_count > 0 && is_data) begin
        plan(HitTrainType);
        train_type_count--;
      end else if (train_word_count > 0 && is_data) begin
        plan(HitTrainWord);
        train_word_count--;
      end else if (corrupt_cred_chan >= 0 &&
                   ((mon.slot_new_cred[0] && hdr.cred0.chan == 8'(corrupt_cred_chan)) ||
                    (mon.slot_new_cred[1] && hdr.cred1.chan == 8'(corrupt_cred_chan)))) begin
        plan(HitFlip);
        follow_chan  = 8'(corrupt_cred_chan);
        follow_limit = hdr.cred0.chan == follow_chan && mon.slot_new_cred[0] ? hdr.cred0.limit :
                       hdr.cred1.limit;
        corrupt_cred_chan = -1;
      end else if (corrupt_cred_chan < 0 && corrupt_cred_follow > 0 &&
                   ((hdr.cred0.chan == follow_chan && hdr.cred0.limit == follow_limit) ||
                    (hdr.cred1.chan == follow_chan && hdr.cred1.limit == follow_limit))) begin
        plan(HitFlip);
        corrupt_cred_follow--;
      end else if ((corrupt_all_data && is_data) || corrupt_all_flits) begin
        plan(HitFlip);
      end
      if (plan_valid) begin
        corrupt_done++;
        corrupt_cycles.push_back(cycle);
        corrupt_hdrs.push_back(hdr);
      end
    end
    if (!plan_valid || plan_word / mon.used_lanes != mon.col_index) return;

    lane = mon.tx_lane[plan_word%mon.used_lanes];
    case (plan_kind)
      HitTrainType: column[lane*LaneW+:4] = FT_TRAIN;
      HitTrainWord:
        column[lane*LaneW+:LaneW] = tb_training_word(lane, 8'($urandom), 28'($urandom));
      default: flip(column, lane, plan_bit);
    endcase
    plan_valid = 0;
  endfunction

  // One bit of one lane in use, anywhere in the column
  function void random_error(longint cycle, ref bit [FlitW-1:0] column);
    int unsigned lane;
    if (error_countdown == 0) error_countdown = 1 + $urandom % (2 * error_interval);
    error_countdown--;
    if (error_countdown != 0) return;
    if (error_flits_only && mon.col_role != ColFlit) return;
    lane = mon.active ? mon.tx_lane[$urandom % mon.used_lanes] : $urandom % Lanes;
    flip(column, lane, $urandom % LaneW);
    random_errors++;
  endfunction

  // ===========================================================================
  // Cycle step
  // ===========================================================================

  function void step(longint cycle, bit tx_valid, bit [FlitW-1:0] tx_data);
    bit [FlitW-1:0] column = tx_data;

    // Seen goes in ahead of the bit errors, whose words must stay bad
    if (tx_valid && seen_in_exchange) set_seen(column);
    if (tx_valid && mon != null) apply_targets(cycle, column);
    if (tx_valid && mon != null && error_interval != 0) random_error(cycle, column);

    // Delay lines
    for (int n = 0; n < Lanes; n++) begin
      line_data[n][wr_ptr]  = column[n*LaneW+:LaneW];
      line_valid[n][wr_ptr] = tx_valid;
    end

    // Receive side: word leaves the delay line, then the elastic queue
    for (int n = 0; n < Lanes; n++) begin
      int unsigned rx_lane = lane_map[n];
      int unsigned age = delay - 1 + skew[n];
      int unsigned rd_ptr = (wr_ptr + Depth - age) % Depth;
      bit gap;
      if (line_valid[n][rd_ptr]) elastic_data[n].push_back(line_data[n][rd_ptr]);
      gap = gap_pct != 0 && elastic_data[n].size() > 0 &&
            elastic_data[n].size() + skew[n] < 16 && ($urandom % 100) < gap_pct;
      if (killed[n]) begin
        rx_valid[rx_lane] = 0;
        rx_data[rx_lane*LaneW+:LaneW] = {$urandom, $urandom};
        elastic_data[n].delete();
      end else if (elastic_data[n].size() > 0 && !gap) begin
        rx_valid[rx_lane] = 1;
        rx_data[rx_lane*LaneW+:LaneW] = elastic_data[n].pop_front();
      end else begin
        rx_valid[rx_lane] = 0;
      end
      rx_lock[rx_lane] = !killed[n] && (cycle - lock_start > lock_delay[n]);
    end
    rx_ready = (cycle - lock_start > 8);
    wr_ptr = (wr_ptr + 1) % Depth;
  endfunction
endclass
