// =============================================================================
// tb_txbuf_env.sv : staging buffer traffic, model scheduler and checks
// =============================================================================

module tb_txbuf_env
  import mc_pkg::*;
#(
    parameter mc_cfg_t     CFG    = CFG_A,
    parameter int unsigned ACTIVE = 24,
    parameter int unsigned CYCLES = 20000,
    parameter string       NAME   = "cfg_a"
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done
);

  localparam int unsigned N = CFG.channels;
  localparam int unsigned Resv = CFG.tx_resv_cells;
  localparam int unsigned Shared = CFG.tx_cells - N * Resv;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned SlotRing = 8;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                           rst_n;
  mc_link_ctl_t                   link;
  logic                           s_tvalid;
  logic                           s_tready;
  logic           [    BeatW-1:0] s_tdata;
  logic           [BeatBytes-1:0] s_tkeep;
  logic                           s_tlast;
  logic           [    ChanW-1:0] s_tdest;
  logic           [          0:0] s_tuser;
  logic           [        N-1:0] tx_chan_ready;
  logic           [        N-1:0] credit_two;
  logic                           stage_valid;
  mc_chan_t                       stage_chan;
  logic                           stage_two;
  logic           [        N-1:0] head_lat;
  logic           [        N-1:0] head_two_ok;
  logic                           byp_valid;
  mc_bypass_req_t                 byp_req;
  logic                           byp_gnt;
  logic                           grant_valid;
  mc_grant_t                      grant;
  logic           [        N-1:0] grant_onehot;
  mc_rec_pair_t                   rec_out;
  mc_tbl_req_t                    tbl_req;
  logic           [         15:0] tbl_rdata;
  logic                           tkeep_err;
  logic                           byp_allow;
  mc_ctrl_t                       ctrl;

  // The grant field of the release flag has a reserved word as its name, so
  // the flag is driven by its bit position just above rel_m1.
  localparam int unsigned RelBit = 5;

  assign byp_gnt = byp_valid && byp_allow;

  mc_txbuf #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .ctrl         (ctrl),
      .s_tvalid     (s_tvalid),
      .s_tready     (s_tready),
      .s_tdata      (s_tdata),
      .s_tkeep      (s_tkeep),
      .s_tlast      (s_tlast),
      .s_tdest      (s_tdest),
      .s_tuser      (s_tuser),
      .tx_chan_ready(tx_chan_ready),
      .credit_two   (credit_two),
      .stage_valid  (stage_valid),
      .stage_chan   (stage_chan),
      .stage_two    (stage_two),
      .head_lat     (head_lat),
      .head_two_ok  (head_two_ok),
      .byp_valid    (byp_valid),
      .byp_req      (byp_req),
      .byp_gnt      (byp_gnt),
      .grant_valid  (grant_valid),
      .grant        (grant),
      .grant_onehot (grant_onehot),
      .rec_out      (rec_out),
      .tbl_req      (tbl_req),
      .tbl_rdata    (tbl_rdata),
      .tkeep_err    (tkeep_err)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned rnd_below(int unsigned limit);
    return rnd() % limit;
  endfunction

  function automatic logic chance(int unsigned percent);
    return rnd_below(100) < percent;
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================

  typedef struct {
    logic             sop;
    logic             eop;
    logic             cls;
    int unsigned      len_m1;
    int unsigned      chan;
    longint           accepted;
    logic [CellW-1:0] data;
    int               bank;     // staging bank, once written
    longint           written;  // cycle of the write
  } rec_t;

  typedef struct {
    bit          used;
    bit          dropped;
    bit          is_release;
    bit          lat;
    bit          bypass;
    int unsigned chan;
    int unsigned rel_m1;
    int unsigned count;
    rec_t        rec[2];
  } slot_t;

  rec_t        expect_q            [       N] [$];
  longint      last_grant          [       N];
  int          staged              [       N];
  int          used_prev           [       N];
  int          charged_prev        [       N];
  int          quota_prev          [       N];
  int          quota_now           [       N];
  bit          open_pkt            [       N];
  bit          open_cls            [       N];
  int unsigned active_chan         [  ACTIVE];
  slot_t       slot                [SlotRing];

  longint      cycle;
  int          consumed_prev_chan;
  int          consumed_prev_count;
  int          bypass_prev_chan;
  int          bypass_prev_count;
  bit          expect_keep_err;
  bit          first_after_reset;
  bit          rdata_expect_valid;
  int          rdata_expect;
  int          hold_left;
  bit          source_on;
  bit          traffic_on;
  bit          directed;
  bit          held_ready          [       $];
  logic        [N-1:0] ready_last;              // tx_chan_ready of the step before
  logic        [N-1:0] credit_last;             // credit_two of the cycle before
  logic        [N-1:0] credit_drv;              // credit_two driven now
  bit          normal_now          [       N];  // ready by the space rule, this cycle
  bit          normal_last         [       N];  // the same, the cycle before
  int          shift_drv;                       // share shift driven now
  int          shift_hist          [       3];  // shift driven one to three steps ago

  // Scripted scenarios: the source, the grants and the bypass answer follow
  // these settings instead of the random ones.
  typedef struct {
    int unsigned chan;
    int unsigned len;   // bytes, or 0 for a cycle with no beat
    logic        last;
    int          cls;   // class of a first beat, -1 for a random one
  } sc_beat_t;

  bit          scripted;
  sc_beat_t    sc_beats            [       $];
  int          sc_gnt_chan;                     // channel granted each cycle, -1 none
  bit          sc_gnt_two;                      // two-cell grants where allowed
  int          sc_quota_wr         [       $];  // channels whose quota is reset
  bit          sc_gnt_set          [       N];  // channels granted by the fill scenario
  bit          sc_gnt_any;                      // grant any staged channel of the set
  int unsigned sc_fill             [       $];  // channels the fill source offers beats
  int unsigned sc_fill_next;
  int unsigned sc_pkt_chans        [       $];  // channels the packet source offers
  int unsigned sc_pkt_next;
  int          sc_pkt_cur;                      // channel of the last beat, -1 none
  int unsigned sc_pkt_left         [       N];  // packets still to start
  int unsigned sc_pkt_bytes        [       N];  // bytes left of the open packet
  int unsigned sc_pkt_size         [       N];  // packet length, 0 for 64 to 256 bytes
  longint      last_quota_wr;

  // Statistics
  int unsigned n_beats;
  int unsigned n_records;
  int unsigned n_dropped;
  int unsigned n_bypass;
  int unsigned n_grant_two;
  int unsigned n_release;
  int unsigned n_keep_err;
  int unsigned n_stall;
  int unsigned n_two_blocked;
  int unsigned n_resets;
  int unsigned n_inits;
  int unsigned n_quota_wr;
  int unsigned n_split;
  int unsigned n_lat2;
  int unsigned n_sent_ready;
  int unsigned n_sent_late;   // beats sent in the cycle after their bit fell
  int unsigned n_share_low;   // ready bits held low by the share alone
  int unsigned n_credit_only;  // ready bits high by the credit of an empty channel alone
  int unsigned n_place_wait;   // cycles a beat waited in the input register for quota or space
  int unsigned n_shift_wr;

  // Bank shadow: the model's own view of where its records sit, from the
  // bank each write went to, and the rules on the choice of that bank.
  localparam int unsigned Banks = CFG.tx_banks;
  localparam int unsigned BankDepth = CFG.tx_cells / CFG.tx_banks;

  typedef struct {
    longint cyc;
    int     bank;
  } bank_read_t;

  int          occ                 [   Banks];  // cells per bank at the start of the last cycle
  int          cnt_shadow          [       N];  // cells per channel, same time
  int          tail_bank           [       N];  // bank of the last cell written per channel
  int          prev_bank           [       N];  // bank of the cell before it
  bank_read_t  bank_reads          [       $];  // banks read by grants, by cycle
  int          wr_count;                        // cells written in the last cycle
  int          wr_chan;
  int          wr_bank             [       2];
  int          wr_cells_left;                   // cells the beat still had

  // Coverage of the situations of the reworked structures
  int unsigned n_b2b;          // grants of one channel in consecutive cycles, links filled
  int unsigned n_same_cycle;   // append and grant of one channel in one cycle
  int unsigned n_link_prev;    // grant using a link written in the previous cycle
  int unsigned n_same_bank;    // cell written behind a cell of its own bank
  int unsigned n_two_shared;   // two-cell grant wanted while the head pair shares a bank
  int unsigned n_two_after;    // two-cell grant on a channel that had a same-bank pair
  int unsigned n_pair_split;   // two-cell beat written as two behind a same-bank pair
  bit          had_shared          [       N];

  function automatic int over_resv(int cells);
    return (cells > int'(Resv)) ? cells - int'(Resv) : 0;
  endfunction

  function automatic int shared_of(int used[N]);
    int total = 0;
    for (int c = 0; c < N; c++) total += over_resv(used[c]);
    return total;
  endfunction

  // A channel takes a beat of need cells when its shared use stays within its
  // quota and the shared space holds the increase and one more full beat,
  // the beat that a source may send on the bit of the cycle before.
  localparam int unsigned Margin = 2;

  function automatic bit room_for(int used, int quota, int shared_total, int need);
    int increase;
    increase = over_resv(used + need) - over_resv(used);
    return over_resv(
        used + need
    ) <= quota && shared_total + increase + int'(Margin) <= int'(Shared);
  endfunction

  // Cells of all channels with every unused reservation counted, which must
  // never pass the buffer
  function automatic int booked_of(int used[N]);
    int total = 0;
    for (int c = 0; c < N; c++) total += (used[c] > int'(Resv)) ? used[c] : int'(Resv);
    return total;
  endfunction

  // The share is the free shared space at the start of the cycle shifted
  // right. A full beat is admitted when it stays within the reservation, or
  // when the channel's shared use after it and one more full beat is at most
  // the share.
  function automatic int share_of(int shared_total, int shift);
    int free_cells;
    free_cells = int'(Shared) - shared_total;
    if (free_cells < 0) free_cells = 0;
    return free_cells >> shift;
  endfunction

  function automatic bit share_ok(int used, int share);
    return used + 2 <= int'(Resv) || over_resv(used + 4) <= share;
  endfunction

  function automatic void fail(string what);
    $display("[%s] cycle %0d: %s", NAME, cycle, what);
    $fatal(1, "check failed");
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < N; c++) begin
      expect_q[c].delete();
      staged[c]       = 0;
      last_grant[c]   = -8;
      used_prev[c]    = 0;
      charged_prev[c] = 0;
      quota_prev[c]   = int'(DefQuotaCells);
      quota_now[c]    = int'(DefQuotaCells);
      open_pkt[c]     = 0;
      open_cls[c]     = 0;
    end
    for (int s = 0; s < SlotRing; s++) slot[s].used = 0;
    for (int b = 0; b < Banks; b++) occ[b] = 0;
    for (int c = 0; c < N; c++) begin
      cnt_shadow[c] = 0;
      tail_bank[c]  = -1;
      prev_bank[c]  = -1;
      had_shared[c] = 0;
    end
    bank_reads.delete();
    wr_count = 0;
    consumed_prev_chan  = 0;
    consumed_prev_count = 0;
    bypass_prev_chan    = 0;
    bypass_prev_count   = 0;
    expect_keep_err     = 0;
    rdata_expect_valid  = 0;
    hold_left           = 0;
    last_quota_wr       = 0;
    held_ready.delete();
    ready_last          = '0;
    credit_last         = '0;
    for (int c = 0; c < N; c++) begin
      normal_now[c]  = 0;
      normal_last[c] = 0;
    end
    shift_drv           = int'(DefTxShareShift);
    for (int i = 0; i < 3; i++) shift_hist[i] = int'(DefTxShareShift);
  endfunction

  function automatic void pick_active();
    for (int i = 0; i < ACTIVE; i++) active_chan[i] = rnd_below(N);
  endfunction

  // ===========================================================================
  // Beat rules
  // ===========================================================================

  function automatic void expect_beat(logic [BeatW-1:0] data, logic [BeatBytes-1:0] keep,
                                      logic last, int unsigned chan, logic user);
    int   len;
    int   cells;
    bit   sop;
    bit   cls;
    bit   malformed;
    rec_t rec;

    len = BeatBytes;
    if (last) begin
      len = 1;
      for (int i = 0; i < BeatBytes; i++) if (keep[i]) len = i + 1;
    end
    cells = (len > CellBytes) ? 2 : 1;
    sop   = !open_pkt[chan];
    cls   = sop ? user : open_cls[chan];
    if (last) malformed = (keep == '0) || (keep != ((BeatW'(1) << len) - 1));
    else malformed = keep != '1;

    rec.sop    = sop;
    rec.eop    = last && cells == 1;
    rec.cls    = cls;
    rec.len_m1 = (cells == 2) ? CellBytes - 1 : len - 1;
    rec.chan   = chan;
    rec.accepted = cycle;
    rec.data   = data[CellW-1:0];
    rec.bank   = -1;
    rec.written = -1;
    expect_q[chan].push_back(rec);
    if (cells == 2) begin
      rec.sop    = 0;
      rec.eop    = last;
      rec.len_m1 = len - CellBytes - 1;
      rec.data   = data[BeatW-1:CellW];
      expect_q[chan].push_back(rec);
    end

    open_pkt[chan]  = !last;
    open_cls[chan]  = cls;
    expect_keep_err = malformed;
    n_beats++;
    if (malformed) n_keep_err++;
  endfunction

  function automatic void check_record(mc_record_t got, rec_t want, string where);
    if (got.hdr.sop != want.sop || got.hdr.eop != want.eop || got.hdr.cls != want.cls ||
        int'(got.hdr.len_m1) != int'(want.len_m1) || int'(got.hdr.chan) != int'(want.chan)) begin
      fail($sformatf(
           "%s header chan %0d sop %0d eop %0d cls %0d len_m1 %0d, expected chan %0d sop %0d eop %0d cls %0d len_m1 %0d",
           where,
           got.hdr.chan,
           got.hdr.sop,
           got.hdr.eop,
           got.hdr.cls,
           got.hdr.len_m1,
           want.chan,
           want.sop,
           want.eop,
           want.cls,
           want.len_m1
           ));
    end
    for (int b = 0; b <= int'(want.len_m1); b++) begin
      if (got.data[8*b+:8] != want.data[8*b+:8])
        fail($sformatf("%s data byte %0d of channel %0d", where, b, want.chan));
    end
  endfunction

  // ===========================================================================
  // Record slot check
  // ===========================================================================

  task automatic check_slot();
    int    s;
    slot_t want;
    s = int'(cycle % SlotRing);
    want = slot[s];
    slot[s].used = 0;
    if (!want.used || want.dropped) begin
      if (rec_out.valid != 2'b00) fail("record out with no grant behind it");
      return;
    end
    if (rec_out.lat != want.lat) fail("record queue bit");
    if (want.is_release) begin
      if (rec_out.valid != 2'b01) fail("release record valid");
      if (!rec_out.rec[0].hdr.sop || rec_out.rec[0].hdr.eop ||
          int'(rec_out.rec[0].hdr.len_m1) != int'(want.rel_m1) ||
          int'(rec_out.rec[0].hdr.chan) != int'(want.chan))
        fail("release record header");
      return;
    end
    if (rec_out.valid != ((want.count == 2) ? 2'b11 : 2'b01)) begin
      fail($sformatf("record valid %b, expected %0d records", rec_out.valid, want.count));
    end
    for (int r = 0; r < want.count; r++) begin
      check_record(rec_out.rec[r], want.rec[r], $sformatf("record %0d", r));
      n_records++;
    end
    if (want.bypass) begin
      longint latency;
      latency = cycle - want.rec[0].accepted;
      if (latency < 2) fail("bypass record sooner than two cycles after acceptance");
      if (latency == 2) n_lat2++;
      if (directed && latency != 2)
        fail($sformatf("bypass latency %0d on an idle buffer", latency));
    end
  endtask

  function automatic void fill_slot(longint at, bit is_release, bit lat, int unsigned chan,
                                    int unsigned rel_m1, int unsigned count);
    int s;
    s = int'(at % SlotRing);
    if (slot[s].used) fail("two outputs for one record slot");
    slot[s].used       = 1;
    slot[s].dropped    = 0;
    slot[s].is_release = is_release;
    slot[s].lat        = lat;
    slot[s].bypass     = at == cycle + 1;
    slot[s].chan       = chan;
    slot[s].rel_m1     = rel_m1;
    slot[s].count      = count;
    for (int r = 0; r < count; r++) begin
      if (expect_q[chan].size() == 0) fail("grant beyond the accepted records");
      slot[s].rec[r] = expect_q[chan].pop_front();
    end
  endfunction

  // ===========================================================================
  // Bank shadow
  // ===========================================================================

  // Called in cycle t+1 for the cells written in cycle t, before the model
  // drops the cells of the grant presented in cycle t. occ and cnt_shadow
  // hold the state at the start of cycle t.
  function automatic void bank_step();
    bit read_at [Banks];
    int chan;
    int count;

    for (int b = 0; b < Banks; b++) read_at[b] = 0;
    while (bank_reads.size() > 0 && bank_reads[0].cyc < cycle - 1) void'(bank_reads.pop_front());
    foreach (bank_reads[i]) if (bank_reads[i].cyc == cycle - 1) read_at[bank_reads[i].bank] = 1;

    // grants of one channel in consecutive cycles, the second on filled links
    if (grant_valid && !grant[RelBit] && consumed_prev_count > 0 &&
        int'(grant.chan) == consumed_prev_chan && cnt_shadow[consumed_prev_chan] >= 3)
      n_b2b++;

    if (stage_valid) begin
      count = stage_two ? 2 : 1;
      chan  = int'(stage_chan);
      if (wr_count != count || wr_chan != chan) fail("stage event unlike the cells written");
      for (int k = 0; k < count; k++) begin
        if (read_at[wr_bank[k]]) fail("cell written to a bank read in the same cycle");
        if (occ[wr_bank[k]] >= int'(BankDepth)) fail("cell written to a full bank");
      end
      if (count == 2 && wr_bank[0] == wr_bank[1]) fail("two cells of one beat in one bank");
      // The first cell joins the bank of its channel's last cell only when no
      // other bank has room and is free of reads.
      if (cnt_shadow[chan] != 0 && wr_bank[0] == tail_bank[chan]) begin
        for (int b = 0; b < Banks; b++) begin
          if (b != wr_bank[0] && !read_at[b] && occ[b] < int'(BankDepth))
            fail($sformatf("cell of channel %0d in the bank of the cell before it, bank %0d free",
                           chan, b));
        end
        n_same_bank++;
        had_shared[chan] = 1;
      end
      // Two cells are never appended behind two cells of one bank
      if (count == 2 && cnt_shadow[chan] >= 2 && tail_bank[chan] == prev_bank[chan])
        fail("two cells appended behind a same-bank pair");
      // A beat with two cells left is written as one only when no second
      // bank is free of reads with room, or behind a same-bank pair.
      if (count == 1 && wr_cells_left == 2) begin
        int others;
        others = 0;
        for (int b = 0; b < Banks; b++)
          if (b != wr_bank[0] && !read_at[b] && occ[b] < int'(BankDepth)) others++;
        if (cnt_shadow[chan] >= 2 && tail_bank[chan] == prev_bank[chan]) begin
          if (others > 0) n_pair_split++;
        end else if (others > 0) begin
          fail("beat split while a second bank was free");
        end
      end
      // append and grant of one channel in one cycle
      if (consumed_prev_count > 0 && consumed_prev_chan == chan) n_same_cycle++;
      // the new cells are the last staged records of the channel
      for (int k = 0; k < count; k++) begin
        expect_q[chan][staged[chan]-count+k].bank    = wr_bank[k];
        expect_q[chan][staged[chan]-count+k].written = cycle - 1;
        occ[wr_bank[k]]++;
        prev_bank[chan] = tail_bank[chan];
        tail_bank[chan] = wr_bank[k];
      end
      cnt_shadow[chan] += count;
    end

    for (int b = 0; b < Banks; b++) if (read_at[b]) occ[b]--;
    if (consumed_prev_count > 0) cnt_shadow[consumed_prev_chan] -= consumed_prev_count;
    for (int b = 0; b < Banks; b++) if (occ[b] < 0) fail("bank shadow below zero");
  endfunction

  // Checks on the grant presented in this cycle and on head_two_ok, once the
  // cells written in the last cycle are staged.
  function automatic void grant_cover();
    int chan;
    int k;
    if (grant_valid && !grant[RelBit]) begin
      chan = int'(grant.chan);
      k = grant.two ? 2 : 1;
      // The grant's records are gone from the queue: the links read name the
      // records now at its front.
      if (k == 1 && staged[chan] >= 2 && expect_q[chan][1].written == cycle - 1) n_link_prev++;
      if (k == 2 && ((staged[chan] >= 1 && expect_q[chan][0].written == cycle - 1) ||
                     (staged[chan] >= 2 && expect_q[chan][1].written == cycle - 1)))
        n_link_prev++;
    end
    // head_two_ok high: the first two records left after every grant issued
    // are in different banks
    for (int c = 0; c < N; c++) begin
      if (head_two_ok[c] && staged[c] >= 2 && expect_q[c][0].bank == expect_q[c][1].bank)
        fail($sformatf("head_two_ok[%0d] with both head records in bank %0d", c,
                       expect_q[c][0].bank));
    end
  endfunction

  // ===========================================================================
  // Per-cycle model
  // ===========================================================================

  logic [BeatW-1:0] next_data;

  task automatic step();
    int used_now    [N];
    int shared_prev;
    int share_prev;
    bit init_next;
    bit grant_next;
    int chan;
    int count;

    cycle++;

    // reset cycle
    if (!rst_n) begin
      if (s_tready) fail("s_tready high in reset");
      if (tx_chan_ready != '0) fail("tx_chan_ready high in reset");
      if (rec_out.valid != '0) fail("record out in reset");
      return;
    end

    // TKEEP error pulse
    if (tkeep_err != expect_keep_err) fail("tkeep_err");
    expect_keep_err = 0;

    // table read
    if (rdata_expect_valid && int'(tbl_rdata) != rdata_expect) fail("quota table read");
    rdata_expect_valid = 0;

    // channel ready from the previous cycle's charged cells, credit and the
    // share of the cells staged at the start of that cycle. An empty channel
    // with credit for a full beat is ready whatever the space.
    shared_prev = shared_of(charged_prev);
    share_prev  = share_of(shared_of(used_prev), shift_hist[1]);
    normal_last = normal_now;
    for (int c = 0; c < N; c++) begin
      bit want;
      bit room;
      room = !first_after_reset && room_for(charged_prev[c], quota_prev[c], shared_prev, 2);
      normal_now[c] = room && share_ok(charged_prev[c], share_prev);
      want = normal_now[c] ||
          (!first_after_reset && charged_prev[c] == 0 && credit_last[c]);
      if (room && !normal_now[c] && !want) n_share_low++;
      if (want && !normal_now[c]) n_credit_only++;
      if (tx_chan_ready[c] != want)
        fail($sformatf(
             "tx_chan_ready[%0d] = %0d, charged %0d quota %0d shared %0d share %0d",
             c,
             tx_chan_ready[c],
             charged_prev[c],
             quota_prev[c],
             shared_prev,
             share_prev
             ));
    end
    first_after_reset = 0;
    credit_last = credit_two;
    shared_prev = shared_of(used_prev);

    // stage event: cells written in the previous cycle
    used_now = used_prev;
    if (stage_valid) begin
      count = stage_two ? 2 : 1;
      chan  = int'(stage_chan);
      // A beat may pass its quota by its own two cells
      if (over_resv(used_prev[chan] + count) > quota_prev[chan] + 2)
        fail("write beyond the channel quota and one beat");
      staged[chan] += count;
      used_now[chan] += count;
      if (staged[chan] > expect_q[chan].size()) fail("more cells staged than records accepted");
    end
    bank_step();
    grant_cover();
    used_now[consumed_prev_chan] -= consumed_prev_count;
    for (int c = 0; c < N; c++) if (used_now[c] < 0) fail("cells of a channel below zero");
    if (booked_of(used_now) > int'(CFG.tx_cells))
      fail($sformatf("cells with unused reservations %0d, beyond the %0d of the buffer",
                     booked_of(used_now), CFG.tx_cells));
    used_prev = used_now;

    // free lists against the model's cell count
    begin
      int listed;
      listed = 0;
      for (int c = 0; c < N; c++) listed += used_now[c];
      if (int'(u_dut.free_total) != int'(CFG.tx_cells) - listed)
        fail($sformatf("free cells %0d, model holds %0d", u_dut.free_total, listed));
    end

    // quota table as seen by the next cycle
    quota_prev = quota_now;
    if (tbl_req.rd && tbl_req.tbl == TBL_QUOTA) begin
      rdata_expect_valid = 1;
      rdata_expect       = quota_now[int'(tbl_req.chan)];
    end
    if (tbl_req.wr && tbl_req.tbl == TBL_QUOTA) begin
      quota_now[int'(tbl_req.chan)] = int'(tbl_req.wdata);
      n_quota_wr++;
    end

    // record output
    check_slot();

    // class of the head record, allowed to lag grants by two cycles
    for (int c = 0; c < N; c++) begin
      bit granted_now;
      granted_now = grant_valid && !grant[RelBit] && int'(grant.chan) == c;
      if (staged[c] > 0 && !granted_now && last_grant[c] <= cycle - 2 &&
          head_lat[c] != expect_q[c][0].cls)
        fail($sformatf("head_lat[%0d]", c));
    end

    // bypass requests and grants
    if (byp_valid) begin
      if (link.init) fail("bypass request during link.init");
      if (staged[int'(byp_req.chan)] != 0) fail("bypass request for a channel with staged cells");
    end
    if (byp_gnt) begin
      chan  = int'(byp_req.chan);
      count = byp_req.two ? 2 : 1;
      if (expect_q[chan].size() < count) fail("bypass of records never accepted");
      if (expect_q[chan][0].cls != byp_req.lat) fail("bypass class");
      fill_slot(cycle + 1, 0, byp_req.lat, chan, 0, count);
      n_bypass++;
    end

    // accepted beat
    charged_prev[consumed_prev_chan] -= consumed_prev_count;
    charged_prev[bypass_prev_chan] -= bypass_prev_count;
    // The promise covers a beat accepted while its bit is high and a beat
    // accepted in the cycle after, as from a source that registers its choice.
    // A bit high only by the credit of an empty channel promises the first
    // beat, and a second beat may wait for the first one's cells.
    if (u_dut.in_valid && held_ready.size() > 0 && held_ready[0] && !u_dut.quota_ok)
      fail("beat sent while or just after its channel was ready waits for quota or space");
    if (u_dut.in_take && held_ready.size() > 0) void'(held_ready.pop_front());
    if (s_tvalid && s_tready) begin
      held_ready.push_back((tx_chan_ready[s_tdest] || ready_last[s_tdest]) &&
                           (normal_now[s_tdest] || normal_last[s_tdest] ||
                            charged_prev[s_tdest] == 0) && cycle > last_quota_wr + 2);
      if (tx_chan_ready[s_tdest]) n_sent_ready++;
      else if (ready_last[s_tdest]) n_sent_late++;
    end
    ready_last = tx_chan_ready;
    // a new quota applies to beats already held, so they lose the promise
    if (tbl_req.wr && tbl_req.tbl == TBL_QUOTA) begin
      last_quota_wr = cycle;
      foreach (held_ready[i]) held_ready[i] = 0;
    end
    if (s_tvalid && s_tready) begin
      int size_before;
      size_before = expect_q[int'(s_tdest)].size();
      expect_beat(s_tdata, s_tkeep, s_tlast, int'(s_tdest), s_tuser[0]);
      charged_prev[int'(s_tdest)] += expect_q[int'(s_tdest)].size() - size_before;
    end
    for (int c = 0; c < N; c++) if (charged_prev[c] < used_prev[c]) fail("charged below staged");
    if (s_tvalid && !s_tready) n_stall++;
    if (u_dut.in_valid && !u_dut.quota_ok) n_place_wait++;
    if (u_dut.in_split) n_split++;

    // cells written in this cycle, for the bank shadow
    wr_count = int'(u_dut.append);
    wr_cells_left = int'(u_dut.cells_left);
    wr_chan  = int'(u_dut.ac);
    wr_bank[0] = int'(u_dut.new0) / int'(BankDepth);
    wr_bank[1] = int'(u_dut.new1) / int'(BankDepth);

    // grant and bypass in this cycle, counted into next cycle's cells
    consumed_prev_count = 0;
    if (grant_valid && !grant[RelBit]) begin
      last_grant[int'(grant.chan)] = cycle;
      consumed_prev_chan = int'(grant.chan);
      consumed_prev_count = grant.two ? 2 : 1;
    end
    bypass_prev_count = 0;
    if (byp_gnt) begin
      bypass_prev_chan  = int'(byp_req.chan);
      bypass_prev_count = byp_req.two ? 2 : 1;
    end

    // ------------------------------------------------------------------------
    // Stimulus for the next cycle
    // ------------------------------------------------------------------------

    init_next = traffic_on && chance(1) && chance(20);
    link.init <= init_next;
    if (init_next) n_inits++;

    if (hold_left > 0) hold_left--;
    else if (traffic_on && chance(2)) hold_left = 1 + rnd_below(chance(30) ? 300 : 20);

    // model scheduler grant
    grant_next = 0;
    grant_valid <= 1'b0;
    grant <= '0;
    // All ones with no grant, so that a read through the select in an idle
    // cycle would show up as a corrupted record or bank
    grant_onehot <= '1;
    if (scripted ? sc_gnt_chan >= 0 || sc_gnt_any : hold_left == 0 && chance(85)) begin
      mc_grant_t g;
      int        start;
      g = '0;
      start = rnd_below(N);
      chan = -1;
      for (int i = 0; i < N; i++) begin
        int c;
        c = (start + i) % N;
        if (chan < 0 && staged[c] > 0) chan = c;
      end
      if (scripted && sc_gnt_any) begin
        chan = -1;
        for (int i = 0; i < N; i++) begin
          int c;
          c = (start + i) % N;
          if (chan < 0 && sc_gnt_set[c] && staged[c] > 0) chan = c;
        end
      end else if (scripted) begin
        chan = (staged[sc_gnt_chan] > 0) ? sc_gnt_chan : -1;
      end
      if (!scripted && chance(3)) begin
        g.chan = mc_chan_t'(rnd_below(N));
        g.lat = chance(50);
        g.rel_m1 = 5'(rnd_below(CellBytes - 1));
        g[RelBit] = 1'b1;
        grant_next = 1;
        fill_slot(cycle + 3, 1, g.lat, g.chan, g.rel_m1, 0);
        n_release++;
      end else if (chan >= 0) begin
        g.chan = mc_chan_t'(chan);
        g.lat  = chance(50);
        g.two  = 0;
        if (staged[chan] >= 2 && (scripted ? sc_gnt_two : chance(70))) begin
          if (head_two_ok[chan]) g.two = 1;
          else n_two_blocked++;
          if (expect_q[chan][0].bank == expect_q[chan][1].bank) n_two_shared++;
        end
        count = g.two ? 2 : 1;
        if (g.two && expect_q[chan][0].bank == expect_q[chan][1].bank)
          fail("two-cell grant of two records in one bank");
        for (int r = 0; r < count; r++)
          bank_reads.push_back('{cyc: cycle + 1, bank: expect_q[chan][r].bank});
        staged[chan] -= count;
        grant_next = 1;
        fill_slot(cycle + 3, 0, g.lat, chan, 0, count);
        if (g.two) n_grant_two++;
        if (g.two && had_shared[chan]) begin
          n_two_after++;
          had_shared[chan] = 0;
        end
      end
      grant_valid <= grant_next;
      grant <= g;
      if (grant_next) grant_onehot <= N'(1) << g.chan;
    end

    // Records of grants in the read pipeline at link.init are dropped
    if (init_next) begin
      for (int d = 1; d <= 2; d++) begin
        int s;
        s = int'((cycle + 1 + d) % SlotRing);
        if (slot[s].used) begin
          slot[s].dropped = 1;
          n_dropped += slot[s].count;
        end
      end
    end

    byp_allow <= !grant_next && !grant_valid && !init_next && hold_left == 0 && !scripted &&
        (directed || chance(70));

    // source
    if (!(s_tvalid && !s_tready)) begin
      s_tvalid <= 1'b0;
      if (scripted && sc_pkt_chans.size() > 0) begin
        // Packets of several beats, a beat of a channel only on its bit of
        // the cycle just ended. The last channel goes on while its bit stays
        // high, so that a beat often follows the first on the same bit.
        int pick;
        pick = -1;
        if (sc_pkt_cur >= 0 && tx_chan_ready[sc_pkt_cur] &&
            (sc_pkt_bytes[sc_pkt_cur] > 0 || sc_pkt_left[sc_pkt_cur] > 0))
          pick = sc_pkt_cur;
        for (int i = 0; i < sc_pkt_chans.size() && pick < 0; i++) begin
          int unsigned c;
          c = sc_pkt_chans[(sc_pkt_next+i)%sc_pkt_chans.size()];
          if (tx_chan_ready[c] && (sc_pkt_bytes[c] > 0 || sc_pkt_left[c] > 0)) begin
            pick = int'(c);
            sc_pkt_next = (sc_pkt_next + i + 1) % sc_pkt_chans.size();
          end
        end
        sc_pkt_cur = pick;
        if (pick >= 0) begin
          int unsigned len;
          if (sc_pkt_bytes[pick] == 0) begin
            sc_pkt_left[pick]--;
            sc_pkt_bytes[pick] = (sc_pkt_size[pick] != 0) ? sc_pkt_size[pick] : 64 + rnd_below(193);
          end
          len = (sc_pkt_bytes[pick] > BeatBytes) ? BeatBytes : sc_pkt_bytes[pick];
          sc_pkt_bytes[pick] -= len;
          for (int w = 0; w < BeatW / 32; w++) next_data[32*w+:32] = rnd();
          s_tdata  <= next_data;
          s_tdest  <= ChanW'(pick);
          s_tlast  <= sc_pkt_bytes[pick] == 0;
          s_tuser  <= 1'b0;
          s_tkeep  <= (len == BeatBytes) ? '1 : ((BeatBytes'(1) << len) - 1);
          s_tvalid <= 1'b1;
        end
      end else if (scripted && sc_fill.size() > 0) begin
        // Full single-beat packets in turn, on the bit of the cycle just
        // ended, as a source with a registered choice sends them
        int pick;
        pick = -1;
        for (int i = 0; i < sc_fill.size(); i++) begin
          int unsigned c;
          c = sc_fill[(sc_fill_next+i)%sc_fill.size()];
          if (pick < 0 && tx_chan_ready[c]) begin
            pick = int'(c);
            sc_fill_next = (sc_fill_next + i + 1) % sc_fill.size();
          end
        end
        if (pick >= 0) begin
          for (int w = 0; w < BeatW / 32; w++) next_data[32*w+:32] = rnd();
          s_tdata  <= next_data;
          s_tdest  <= ChanW'(pick);
          s_tlast  <= 1'b1;
          s_tuser  <= 1'b0;
          s_tkeep  <= '1;
          s_tvalid <= 1'b1;
        end
      end else if (scripted && sc_beats.size() > 0 && sc_beats[0].len == 0) begin
        void'(sc_beats.pop_front());
      end else if (scripted && sc_beats.size() > 0) begin
        sc_beat_t b;
        b = sc_beats.pop_front();
        for (int w = 0; w < BeatW / 32; w++) next_data[32*w+:32] = rnd();
        s_tdata  <= next_data;
        s_tdest  <= ChanW'(b.chan);
        s_tlast  <= b.last;
        s_tuser  <= (b.cls < 0) ? 1'(chance(50)) : 1'(b.cls);
        s_tkeep  <= (b.len == BeatBytes) ? '1 : ((BeatBytes'(1) << b.len) - 1);
        s_tvalid <= 1'b1;
      end else if (source_on && !directed && chance(80)) begin
        int unsigned pick;
        int unsigned len;
        logic [BeatBytes-1:0] keep;
        logic last;
        pick = active_chan[rnd_below(ACTIVE)];
        if (chance(80)) begin
          for (int i = 0; i < 8; i++) begin
            int unsigned other;
            other = active_chan[rnd_below(ACTIVE)];
            if (tx_chan_ready[pick] == 0 && tx_chan_ready[other]) pick = other;
          end
        end
        for (int w = 0; w < BeatW / 32; w++) next_data[32*w+:32] = rnd();
        last = chance(35);
        s_tlast <= last;
        s_tdest <= ChanW'(pick);
        s_tuser <= 1'(chance(50));
        s_tdata <= next_data;
        if (chance(4)) begin
          keep = {rnd(), rnd()};
        end else if (!last) begin
          keep = '1;
        end else if (chance(3)) begin
          keep = '0;
        end else begin
          case (rnd_below(
              4
          ))
            0: len = 1 + rnd_below(CellBytes);
            1: len = CellBytes + 1 + rnd_below(CellBytes);
            2: len = chance(50) ? CellBytes : BeatBytes;
            default: len = 1 + rnd_below(BeatBytes);
          endcase
          keep = (len == BeatBytes) ? '1 : ((BeatBytes'(1) << len) - 1);
        end
        s_tkeep  <= keep;
        s_tvalid <= 1'b1;
      end
    end

    // share shift, as the register delivers it
    for (int i = 2; i > 0; i--) shift_hist[i] = shift_hist[i-1];
    shift_hist[0] = shift_drv;
    if (traffic_on && chance(1) && chance(10)) begin
      shift_drv = chance(20) ? 15 : int'(rnd_below(4));
      n_shift_wr++;
    end
    ctrl <= '0;
    ctrl.tx_share_shift <= 4'(shift_drv);

    // credit flags
    if (!scripted && chance(5)) begin
      int unsigned c;
      c = rnd_below(N);
      credit_drv[c] = !credit_drv[c];
    end
    credit_two <= credit_drv;

    // quota table
    tbl_req <= '0;
    if (sc_quota_wr.size() > 0) begin
      mc_tbl_req_t t;
      t       = '0;
      t.wr    = 1'b1;
      t.tbl   = TBL_QUOTA;
      t.chan  = mc_chan_t'(sc_quota_wr.pop_front());
      t.wdata = DefQuotaCells;
      tbl_req <= t;
    end else if (traffic_on && chance(3)) begin
      mc_tbl_req_t t;
      t = '0;
      t.chan = mc_chan_t'(chance(60) ? active_chan[rnd_below(ACTIVE)] : rnd_below(N));
      t.tbl = chance(80) ? TBL_QUOTA : mc_tbl_e'(rnd_below(3));
      t.rd = chance(50);
      t.wr = chance(50);
      case (rnd_below(
          6
      ))
        0: t.wdata = 16'd0;
        1: t.wdata = 16'd1;
        2: t.wdata = 16'd2;
        3: t.wdata = 16'd6;
        4: t.wdata = 16'(rnd_below(Shared + 1));
        default: t.wdata = DefQuotaCells;
      endcase
      tbl_req <= t;
    end

    if (chance(1) && chance(10)) pick_active();
  endtask

  // ===========================================================================
  // Scripted scenarios
  // ===========================================================================

  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      step();
    end
  endtask

  // Waits until the script's beats are accepted and their cells staged
  task automatic settle(int unsigned chan, int unsigned cells);
    int unsigned waited;
    waited = 0;
    while (sc_beats.size() > 0 || s_tvalid || u_dut.in_valid || staged[chan] < int'(cells)) begin
      tick();
      if (++waited > 200) fail("scripted beats not staged");
    end
    tick(2);
  endtask

  // Grants the channel until it has no staged record left
  task automatic drain_chan(int unsigned chan, bit two);
    int unsigned waited;
    waited      = 0;
    sc_gnt_chan = int'(chan);
    sc_gnt_two  = two;
    while (staged[chan] > 0 || sc_beats.size() > 0 || s_tvalid || u_dut.in_valid) begin
      tick();
      if (++waited > 400) fail("scripted channel not drained");
    end
    sc_gnt_chan = -1;
    tick(6);
  endtask

  function automatic void beats(int unsigned chan, int unsigned count, int unsigned len,
                                int unsigned gap = 0, int cls = -1);
    for (int i = 0; i < count; i++) begin
      sc_beats.push_back('{chan: chan, len: len, last: 1'b1, cls: cls});
      repeat (gap) sc_beats.push_back('{chan: chan, len: 0, last: 1'b1, cls: cls});
    end
  endfunction

  task automatic run_scenarios();
    int unsigned a;
    int unsigned b;
    int unsigned base_b2b;
    int unsigned base_same;
    int unsigned base_link;
    int unsigned base_bank;
    int unsigned base_shared;
    int unsigned base_after;
    int unsigned base_split;

    a = active_chan[0];
    b = active_chan[(a == active_chan[1 % ACTIVE]) ? 2 % ACTIVE : 1 % ACTIVE];
    if (a == b) b = (a + 1) % N;
    scripted    = 1;
    sc_gnt_chan = -1;
    sc_gnt_two  = 0;
    for (int c = 0; c < N; c++) sc_quota_wr.push_back(c);
    tick(N + 4);

    base_b2b    = n_b2b;
    base_same   = n_same_cycle;
    base_link   = n_link_prev;
    base_bank   = n_same_bank;
    base_shared = n_two_shared;
    base_after  = n_two_after;
    base_split  = n_pair_split;

    // Back-to-back grants of one channel: eight cells, granted in every
    // cycle two at a time, then one at a time.
    for (int two = 1; two >= 0; two--) begin
      beats(a, 4, BeatBytes);
      settle(a, 8);
      drain_chan(a, two[0]);
    end
    if (n_b2b == base_b2b) fail("scenario: no back-to-back grants of one channel");

    // Append and grant of one channel in one cycle: one-cell beats stream in
    // while the channel is granted in every cycle.
    for (int two = 0; two <= 1; two++) begin
      beats(a, 1, BeatBytes);
      settle(a, 2);
      beats(a, 8, two ? BeatBytes : CellBytes);
      drain_chan(a, two[0]);
    end
    if (n_same_cycle == base_same) fail("scenario: no append and grant of one channel in one cycle");

    // A grant using a link written in the previous cycle: two cells staged,
    // one more written, and the grant presented at a range of distances
    // from that write.
    for (int gap = 0; gap < 5; gap++) begin
      for (int two = 0; two <= 1; two++) begin
        beats(a, 1, BeatBytes);
        settle(a, 2);
        beats(a, 1, CellBytes);
        tick(gap);
        drain_chan(a, two[0]);
      end
    end
    if (n_link_prev == base_link) fail("scenario: no grant on a link of the previous cycle");

    // Cells that share a bank: one-cell grants of channel b read a bank in
    // every cycle while one-cell bulk beats of channel a are written every
    // other cycle, so that with few banks a cell of a must join the bank of
    // the one before it. Full beats of a follow once b is drained, behind a
    // same-bank pair, and channel a is then granted two at a time where
    // allowed.
    for (int round = 0; round < 4; round++) begin
      beats(b, 4, BeatBytes);
      settle(b, 8);
      sc_gnt_chan = int'(b);
      sc_gnt_two  = 0;
      beats(a, 3, CellBytes, 1 + round % 2, 0);
      while (sc_beats.size() > 0 || s_tvalid || u_dut.in_valid) tick();
      drain_chan(b, 0);
      beats(a, 2, BeatBytes);
      while (sc_beats.size() > 0 || s_tvalid || u_dut.in_valid) tick();
      tick(2);
      if ($test$plusargs("sc_debug")) begin
        $write("[%s] round %0d banks of a:", NAME, round);
        for (int i = 0; i < staged[a]; i++) $write(" %0d", expect_q[a][i].bank);
        $display(" head_two_ok %0d", head_two_ok[a]);
      end
      drain_chan(a, 1);
    end
    if (Banks <= 2) begin
      if (n_same_bank == base_bank) fail("scenario: no cell in the bank of the cell before it");
      if (n_two_shared == base_shared) fail("scenario: no two-cell grant held back by a shared pair");
      if (n_two_after == base_after) fail("scenario: no two-cell grant after a shared pair");
      if (n_pair_split == base_split) fail("scenario: no beat split behind a shared pair");
    end

    $display("[%s] scenarios: back-to-back %0d, append with grant %0d, links of last cycle %0d, same-bank cells %0d, two held back %0d, two after %0d, split %0d",
             NAME, n_b2b - base_b2b, n_same_cycle - base_same, n_link_prev - base_link,
             n_same_bank - base_bank, n_two_shared - base_shared, n_two_after - base_after,
             n_pair_split - base_split);
    scripted = 0;
  endtask

  // ===========================================================================
  // Stalled fill
  // ===========================================================================

  // Channels that are never granted fill the buffer from empty while served
  // channels are granted whenever they hold cells. The source offers every
  // channel in turn on the bit of the cycle before. A served channel must
  // never wait at the port behind cells of channels without grants, and the
  // stalled channels together must leave the free shared space that the share
  // rule gives them at its fixed point.
  localparam int unsigned FillCycles = 4000;
  localparam int unsigned PortWaitLimit = 8;

  task automatic run_stalled_fill(int unsigned stalled, int unsigned served, int unsigned shift);
    int unsigned chans     [$];
    int unsigned wait_run;
    int unsigned wait_most;
    int unsigned served_beats;
    int unsigned stalled_cells;
    int          free_end;
    int          free_floor;
    int unsigned share_cut_before;

    // Channels from a random start, every served channel after the stalled
    for (int i = 0; i < int'(stalled + served); i++) chans.push_back((seed * 37 + i * 3) % N);
    scripted    = 1;
    sc_gnt_chan = -1;
    sc_gnt_two  = 1;
    for (int c = 0; c < N; c++) sc_gnt_set[c] = 0;
    for (int i = stalled; i < int'(stalled + served); i++) sc_gnt_set[chans[i]] = 1;
    for (int c = 0; c < N; c++) credit_drv[c] = sc_gnt_set[c];
    sc_gnt_any = 1;
    shift_drv  = int'(shift);
    tick(8);

    // Fill
    share_cut_before = n_share_low;
    foreach (chans[i]) sc_fill.push_back(chans[i]);
    sc_fill_next = 0;
    wait_run     = 0;
    wait_most    = 0;
    served_beats = 0;
    repeat (FillCycles) begin
      tick();
      if (s_tvalid && !s_tready) wait_run++;
      else wait_run = 0;
      if (wait_run > wait_most) wait_most = wait_run;
      if (wait_run > PortWaitLimit)
        fail($sformatf("stalled fill: port held %0d cycles by a beat of channel %0d", wait_run,
                       u_dut.ac));
      if (s_tvalid && s_tready && sc_gnt_set[int'(s_tdest)]) served_beats++;
    end
    sc_fill.delete();
    tick(8);

    // The stalled channels stop near Shared * 2^s / (K + 2^s) free cells. Each
    // admission sees the state of up to two beats before, which the floor
    // allows for with 4 cells per stalled channel.
    stalled_cells = 0;
    for (int i = 0; i < int'(stalled); i++) stalled_cells += over_resv(used_prev[chans[i]]);
    free_end   = int'(Shared) - shared_of(used_prev);
    free_floor = (int'(Shared) * (1 << shift) - 4 * int'(stalled) * (1 << shift)) /
        (int'(stalled) + (1 << shift));
    $display("[%s] stalled fill: %0d stalled channels hold %0d shared cells, %0d free (floor %0d), %0d served beats, longest port wait %0d, share shift %0d",
             NAME, stalled, stalled_cells, free_end, free_floor, served_beats, wait_most, shift);
    if (free_end < free_floor)
      fail($sformatf("stalled fill: %0d free shared cells, below %0d", free_end, free_floor));
    if (n_share_low == share_cut_before) fail("stalled fill: the share never held a channel back");
    if (served_beats < FillCycles / 4)
      fail($sformatf("stalled fill: served channels took %0d beats in %0d cycles", served_beats,
                     FillCycles));

    // Drain everything
    for (int c = 0; c < N; c++) sc_gnt_set[c] = 1;
    begin
      int unsigned waited;
      bit          left;
      waited = 0;
      do begin
        tick();
        left = s_tvalid || u_dut.in_valid;
        foreach (chans[i]) if (staged[chans[i]] > 0) left = 1;
        if (++waited > 4 * int'(CFG.tx_cells)) fail("stalled fill: cells left after the drain");
      end while (left);
    end
    tick(8);
    sc_gnt_any = 0;
    for (int c = 0; c < N; c++) sc_gnt_set[c] = 0;
    shift_drv = int'(DefTxShareShift);
    tick(4);
    scripted = 0;
  endtask

  // ===========================================================================
  // Credited channel behind channels without credit
  // ===========================================================================

  // Channels without credit and without grants fill the buffer with packets
  // of 64 to 256 bytes, from a source that sends a beat of a channel only on
  // its bit of the cycle before. An empty channel with credit then sends ten
  // packets of 200 bytes. A legal beat waits at the port at most
  // PortWaitLimit cycles, so the served channel's 40 beats must enter within
  // PortWaitLimit cycles each.
  localparam int unsigned WedgeFill = 4000;
  localparam int unsigned WedgePackets = 10;
  localparam int unsigned WedgeBytes = 200;

  task automatic run_credit_wedge(int unsigned others);
    int unsigned served;
    int unsigned wait_run;
    int unsigned wait_most;
    int          wait_chan;
    int unsigned served_want;
    int unsigned served_in;
    int unsigned bound;
    int unsigned waited;
    int          free_end;

    served = (seed * 53 + 128) % N;
    scripted = 1;
    sc_gnt_chan = -1;
    sc_gnt_two = 1;
    sc_gnt_any = 1;
    for (int c = 0; c < N; c++) begin
      sc_gnt_set[c]   = 0;
      credit_drv[c]   = 0;
      sc_pkt_left[c]  = 0;
      sc_pkt_bytes[c] = 0;
      sc_pkt_size[c]  = 0;
    end
    sc_gnt_set[served] = 1;
    credit_drv[served] = 1;
    tick(8);

    // Fill
    for (int i = 1; i <= int'(others); i++) begin
      int unsigned c;
      c = (served + i) % N;
      sc_pkt_chans.push_back(c);
      sc_pkt_left[c] = 3;
    end
    sc_pkt_next = 0;
    sc_pkt_cur  = -1;
    wait_run    = 0;
    wait_most   = 0;
    wait_chan   = -1;
    repeat (WedgeFill) begin
      tick();
      if (s_tvalid && !s_tready) wait_run++;
      else wait_run = 0;
      if (wait_run > wait_most) begin
        wait_most = wait_run;
        wait_chan = int'(s_tdest);
      end
    end

    // Served channel
    sc_pkt_chans.delete();
    sc_pkt_chans.push_back(served);
    sc_pkt_left[served] = WedgePackets;
    sc_pkt_size[served] = WedgeBytes;
    sc_pkt_cur = -1;
    served_want = WedgePackets * ((WedgeBytes + BeatBytes - 1) / BeatBytes);
    served_in = 0;
    bound = served_want * PortWaitLimit;
    waited = 0;
    while (served_in < served_want && waited < bound) begin
      tick();
      waited++;
      if (s_tvalid && s_tready && int'(s_tdest) == int'(served)) served_in++;
      if (s_tvalid && !s_tready) wait_run++;
      else wait_run = 0;
      if (wait_run > wait_most) begin
        wait_most = wait_run;
        wait_chan = int'(s_tdest);
      end
    end
    free_end = int'(CFG.tx_cells) - booked_of(used_prev);
    $display("[%s] credit wedge: %0d channels without credit, served channel %0d took %0d of %0d beats in %0d cycles (bound %0d), longest port wait %0d cycles on channel %0d, %0d cells free beyond the reservations, %0d beats waited for quota or space",
             NAME, others, served, served_in, served_want, waited, bound, wait_most, wait_chan,
             free_end, n_place_wait);
    if (served_in < served_want)
      fail($sformatf("credit wedge: served channel %0d took %0d of %0d beats in %0d cycles",
                     served, served_in, served_want, bound));
    if (wait_most > PortWaitLimit)
      fail($sformatf("credit wedge: port held %0d cycles by a beat of channel %0d", wait_most,
                     wait_chan));

    // Drain everything
    sc_pkt_chans.delete();
    for (int c = 0; c < N; c++) sc_gnt_set[c] = 1;
    waited = 0;
    while (s_tvalid || u_dut.in_valid || cells_staged()) begin
      tick();
      if (++waited > 4 * int'(CFG.tx_cells)) fail("credit wedge: cells left after the drain");
    end
    tick(8);
    sc_gnt_any = 0;
    for (int c = 0; c < N; c++) sc_gnt_set[c] = 0;
    tick(4);
    scripted = 0;
  endtask

  function automatic bit cells_staged();
    for (int c = 0; c < N; c++) if (staged[c] > 0) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic reset_for(int unsigned cycles);
    rst_n       <= 1'b0;
    s_tvalid    <= 1'b0;
    grant_valid <= 1'b0;
    tbl_req     <= '0;
    link        <= '0;
    byp_allow   <= 1'b0;
    ctrl        <= '0;
    ctrl.tx_share_shift <= DefTxShareShift;
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
      if (s_tready) fail("s_tready high in reset");
      if (tx_chan_ready != '0) fail("tx_chan_ready high in reset");
      if (rec_out.valid != '0) fail("record out in reset");
      if (tkeep_err) fail("tkeep_err in reset");
    end
    model_reset();
    n_resets++;
    first_after_reset = 1;
    rst_n <= 1'b1;
  endtask

  // First cycle after reset: a beat is offered and a quota is written
  task automatic first_access();
    mc_tbl_req_t t;
    for (int w = 0; w < BeatW / 32; w++) next_data[32*w+:32] = rnd();
    s_tvalid <= 1'b1;
    s_tdata  <= next_data;
    s_tkeep  <= '1;
    s_tlast  <= 1'b1;
    s_tdest  <= ChanW'(active_chan[0]);
    s_tuser  <= 1'b1;
    t = '0;
    t.wr = 1'b1;
    t.tbl = TBL_QUOTA;
    t.chan = mc_chan_t'(active_chan[1]);
    t.wdata = 16'd3;
    tbl_req <= t;
  endtask

  // ===========================================================================
  // Runs
  // ===========================================================================

  string test_name;

  task automatic run_full();
    // traffic with a reset in the middle
    reset_for(4);
    first_access();
    repeat (CYCLES / 2 + rnd_below(
        CYCLES / 4
    )) begin
      @(posedge clk);
      step();
    end
    reset_for(2 + rnd_below(4));
    first_access();
    repeat (CYCLES / 2) begin
      @(posedge clk);
      step();
    end

    // drain
    source_on  = 0;
    traffic_on = 0;
    begin
      int unsigned waited;
      bit          empty;
      waited = 0;
      do begin
        @(posedge clk);
        step();
        empty = !s_tvalid;
        for (int c = 0; c < N; c++) if (expect_q[c].size() != 0) empty = 0;
        for (int s = 0; s < SlotRing; s++) if (slot[s].used) empty = 0;
        waited++;
        if (waited > DrainLimit) fail("records left in the buffer after the drain");
      end while (!empty);
    end
    repeat (4) begin
      @(posedge clk);
      step();
    end
    run_scenarios();
    if (N >= 64) begin
      run_stalled_fill(2, 8, 2);
      run_stalled_fill(8, 8, 2);
      run_stalled_fill(64, 8, 2);
      run_stalled_fill(2, 8, 0);
      run_credit_wedge(N - 1);
      run_credit_wedge(192);
    end
    // idle buffer: single beats must bypass in two cycles
    directed = 1;
    for (int k = 0; k < 4; k++) begin
      for (int w = 0; w < BeatW / 32; w++) next_data[32*w+:32] = rnd();
      s_tvalid <= 1'b1;
      s_tdata  <= next_data;
      s_tkeep  <= (k % 2 == 0) ? '1 : 64'h0000_0000_ffff_ffff;
      s_tlast  <= 1'b1;
      s_tdest  <= ChanW'(active_chan[k%ACTIVE]);
      s_tuser  <= 1'(k % 2);
      repeat (8) begin
        @(posedge clk);
        step();
      end
    end
    for (int c = 0; c < N; c++) if (expect_q[c].size() != 0) fail("directed beat not bypassed");
    if (n_lat2 < 4) fail("fewer two-cycle bypasses than directed beats");

    for (int c = 0; c < N; c++) begin
      if (used_prev[c] != 0 || staged[c] != 0) fail("cells left after the drain");
      if (!tx_chan_ready[c]) fail("channel not ready after the drain");
    end

    $display("[%s] beats %0d records %0d dropped %0d bypass %0d two %0d release %0d keep_err %0d",
             NAME, n_beats, n_records, n_dropped, n_bypass, n_grant_two, n_release, n_keep_err);
    $display(
        "[%s] stall cycles %0d two refused %0d split beats %0d resets %0d inits %0d quota writes %0d",
        NAME, n_stall, n_two_blocked, n_split, n_resets, n_inits, n_quota_wr);
    $display("[%s] bypasses in two cycles %0d, beats sent while ready %0d, just after %0d",
             NAME, n_lat2, n_sent_ready, n_sent_late);
    $display("[%s] ready bits held low by the share %0d, share shift changes %0d", NAME,
             n_share_low, n_shift_wr);
    $display("[%s] ready bits high by credit alone %0d, cycles a beat waited for quota or space %0d",
             NAME, n_credit_only, n_place_wait);
    $display(
        "[%s] back-to-back grants %0d, append with grant %0d, links of last cycle %0d, same-bank cells %0d, two wanted on a shared pair %0d, two after a shared pair %0d, split behind a shared pair %0d",
        NAME, n_b2b, n_same_cycle, n_link_prev, n_same_bank, n_two_shared, n_two_after,
        n_pair_split);
  endtask

  // The credit wedge cases alone, from reset
  task automatic run_wedge_only();
    reset_for(4);
    tick(8);
    if (N >= 64) begin
      run_credit_wedge(N - 1);
      run_credit_wedge(192);
    end
  endtask

  initial begin
    done        = 0;
    cycle       = 0;
    rst_n       = 1;
    link        = '0;
    s_tvalid    = 0;
    s_tdata     = '0;
    s_tkeep     = '0;
    s_tlast     = 0;
    s_tdest     = '0;
    s_tuser     = '0;
    grant_valid = 0;
    grant       = '0;
    grant_onehot = '0;
    tbl_req     = '0;
    byp_allow   = 0;
    ctrl        = '0;
    ctrl.tx_share_shift = DefTxShareShift;
    rng_state   = 32'h9e3779b9 ^ (seed * 32'h85ebca6b) ^ NAME.len();
    if (rng_state == 0) rng_state = 1;
    for (int c = 0; c < N; c++) credit_drv[c] = chance(50);
    credit_two  = '0;
    sc_pkt_cur  = -1;
    model_reset();
    pick_active();
    source_on  = 1;
    traffic_on = 1;
    directed   = 0;
    scripted   = 0;
    sc_gnt_chan = -1;
    sc_gnt_two = 0;

    // an edge on rst_n, so that the asynchronous reset acts before the clock
    #1ps rst_n = 0;

    if ($value$plusargs("TEST=%s", test_name) && test_name == "credit_wedge") run_wedge_only();
    else run_full();
    done = 1;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tready && tx_chan_ready == '0);

  a_no_record_in_reset :
  assert property (@(posedge clk) !rst_n |-> rec_out.valid == '0 && !byp_valid);

  a_no_bypass_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) link.init |-> !byp_valid);

  a_tready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_tvalid
  ) && $past(
      s_tready
  ) |-> s_tready);

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec_out.valid != 2'b10);

endmodule
