// =============================================================================
// tb_pack.sv : packer and framer unit testbench
// =============================================================================

module tb_pack;
  import mc_pkg::*;

  localparam mc_cfg_t CFG = CFG_A;
  localparam int N = CFG.channels;
  localparam int Depth = CFG.pack_queue_depth;
  localparam int RecBytes = RecHdrBytes + CellBytes;
  localparam int Pay = PayBytes;
  localparam int FeedDelay = 2;

  import "DPI-C" function int unsigned tb_crc32(input bit [CrcLo-1:0] body);

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  mc_link_ctl_t         link;
  mc_rec_pair_t         rec_in;
  logic         [  1:0] lat_pop;
  logic         [  1:0] bulk_pop;
  logic         [N-1:0] bulk_busy;
  logic                 pay_valid;
  logic                 pay_ready;
  mc_payload_t          pay_data;
  logic                 txf_valid;
  logic                 txf_ready;
  mc_txflit_t           txf;
  mc_seq_t              exp_seq;
  logic                 nak_req;
  logic                 nak_sent;
  mc_cred_upd_t [  1:0] hdr_cred;
  logic                 hdr_cred_take;
  logic                 flit_valid;
  logic                 flit_ready;
  mc_flit_t             flit;
  logic                 flit_evt;
  logic                 data_evt;
  logic                 nak_evt;

  always #5 clk = ~clk;

  mc_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .link     (link),
      .rec_in   (rec_in),
      .lat_pop  (lat_pop),
      .bulk_pop (bulk_pop),
      .bulk_busy(bulk_busy),
      .pay_valid(pay_valid),
      .pay_ready(pay_ready),
      .pay_data (pay_data)
  );

  mc_pack_framer #(
      .CFG(CFG)
  ) u_framer (
      .clk          (clk),
      .rst_n        (rst_n),
      .link         (link),
      .txf_valid    (txf_valid),
      .txf_ready    (txf_ready),
      .txf          (txf),
      .exp_seq      (exp_seq),
      .nak_req      (nak_req),
      .nak_sent     (nak_sent),
      .hdr_cred     (hdr_cred),
      .hdr_cred_take(hdr_cred_take),
      .flit_valid   (flit_valid),
      .flit_ready   (flit_ready),
      .flit         (flit),
      .flit_evt     (flit_evt),
      .data_evt     (data_evt),
      .nak_evt      (nak_evt)
  );

  // ===========================================================================
  // Replay stand-in
  // ===========================================================================

  // Sends every payload as a data flit in order and an idle flit otherwise.
  // stand_hold forces idle flits, as a full replay window would. A stalled
  // idle flit stays idle until taken.
  logic    stand_hold;
  logic    stand_idle_lock;
  mc_seq_t next_seq = '0;

  assign txf_valid   = link.active;
  assign txf.data    = pay_valid && !stand_hold && !stand_idle_lock;
  assign txf.seq     = next_seq;
  assign txf.payload = txf.data ? pay_data : '0;
  assign pay_ready   = txf_ready && !stand_hold && !stand_idle_lock;

  always @(posedge clk) begin
    if (link.init) next_seq <= '0;
    else if (txf_valid && txf_ready && txf.data) next_seq <= next_seq + 1'b1;
  end

  // ===========================================================================
  // Reference state
  // ===========================================================================

  typedef struct {
    logic [15:0]           hdr;
    logic [RecBytes*8-1:0] bytes;
    int                    size;
    bit                    lat;
    longint                sent;
  } rec_s;

  typedef struct {
    mc_link_hdr_t hdr;
    mc_payload_t  payload;
  } flit_s;

  rec_s         lat_pending                                            [$];
  rec_s         bulk_pending                                           [$];
  rec_s         chan_expect                                            [N] [$];
  int           bulk_sent                                              [N];
  int           bulk_ended                                             [N];
  int           bulk_granted                                           [N];
  mc_rec_pair_t feed_line                                              [$];
  int           lat_credit;
  int           bulk_credit;
  flit_s        flit_expect                                            [$];

  bit           part_valid;
  rec_s         part_rec;
  int           part_got;

  longint       cycle;
  bit           seen;
  bit           prev_free;
  bit           prev_hold;
  mc_payload_t  prev_data;
  bit           prev_init;

  // Statistics
  longint       records_done;
  longint       flits_parsed;
  longint       data_bytes;
  longint       nak_raised;
  longint       nak_out;
  longint       nak_lost;
  longint       flits_out;
  longint       pad_flits;
  longint       hdr_at_last;
  longint       pad_one_left;
  longint       release_done;
  longint       release_held;

  // ===========================================================================
  // Knobs
  // ===========================================================================

  int           grant_pct;
  int           lat_pct;
  int           size_mode;  // 0 mixed, 1 small, 2 full 34-byte records
  int           chan_span;
  int           ready_pct;
  int           hold_pct;
  int           nak_pct;
  int           release_pct;
  bit           probe_now;
  longint       probe_cycle;
  longint       probe_pay_cycle;
  longint       probe_flit_cycle;
  mc_payload_t  probe_payload;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int rec_size(logic [15:0] hdr);
    mc_rec_hdr_t h = hdr;
    if (h.sop && !h.eop && h.len_m1 != 5'd31) return RecHdrBytes;
    return int'(h.len_m1) + 1 + RecHdrBytes;
  endfunction

  function automatic bit is_release(logic [15:0] hdr);
    mc_rec_hdr_t h = hdr;
    return h.sop && !h.eop && h.len_m1 != 5'd31;
  endfunction

  // A release grant as the scheduler issues it, one bulk record
  function automatic mc_record_t make_release(int chan);
    mc_record_t r;
    r.hdr.chan   = mc_chan_t'(chan);
    r.hdr.cls    = 1'b0;
    r.hdr.sop    = 1'b1;
    r.hdr.eop    = 1'b0;
    r.hdr.len_m1 = 5'($urandom_range(0, 30));
    for (int w = 0; w < CellBytes / 4; w++) r.data[32*w+:32] = $urandom;
    return r;
  endfunction

  function automatic mc_record_t make_record(int chan, bit lat);
    mc_record_t r;
    int         pick;
    r.hdr.chan = mc_chan_t'(chan);
    r.hdr.cls  = lat;
    for (int w = 0; w < CellBytes / 4; w++) r.data[32*w+:32] = $urandom;
    pick = $urandom_range(0, 9);
    case (size_mode)
      1: begin
        r.hdr.sop    = 1'b1;
        r.hdr.eop    = pick < 5;
        r.hdr.len_m1 = r.hdr.eop ? 5'($urandom_range(0, 3)) : 5'($urandom_range(0, 30));
      end
      2: begin
        r.hdr.sop    = pick[0];
        r.hdr.eop    = pick < 4;
        r.hdr.len_m1 = 5'd31;
      end
      default: begin
        if (pick < 2) begin
          r.hdr.sop    = 1'b1;
          r.hdr.eop    = 1'b0;
          r.hdr.len_m1 = 5'($urandom_range(0, 30));
        end else if (pick < 6) begin
          r.hdr.sop    = 1'($urandom);
          r.hdr.eop    = 1'b0;
          r.hdr.len_m1 = 5'd31;
        end else begin
          r.hdr.sop    = 1'($urandom);
          r.hdr.eop    = 1'b1;
          r.hdr.len_m1 = 5'($urandom_range(0, 31));
        end
      end
    endcase
    return r;
  endfunction

  function automatic rec_s to_model(mc_record_t r, bit lat);
    rec_s m;
    m.hdr = r.hdr;
    m.size = rec_size(r.hdr);
    m.lat = lat;
    m.sent = cycle;
    m.bytes = '0;
    m.bytes[15:0] = r.hdr;
    for (int b = RecHdrBytes; b < m.size; b++) m.bytes[8*b+:8] = r.data[8*(b-RecHdrBytes)+:8];
    return m;
  endfunction

  // ===========================================================================
  // Payload parser
  // ===========================================================================

  task automatic finish_record();
    mc_rec_hdr_t h = part_rec.hdr;
    rec_s        want;
    if (chan_expect[h.chan].size() == 0) $fatal(1, "record of channel %0d not expected", h.chan);
    want = chan_expect[h.chan].pop_front();
    if (want.bytes != part_rec.bytes)
      $fatal(1, "channel %0d record mismatch at cycle %0d", h.chan, cycle);
    if (!want.lat) bulk_ended[h.chan]++;
    data_bytes += part_rec.size - RecHdrBytes;
    records_done++;
    part_valid = 0;
  endtask

  function automatic bit ready_front(ref rec_s queue[$], input longint limit);
    return queue.size() > 0 && queue[0].sent <= limit;
  endfunction

  task automatic parse_flit(mc_payload_t p);
    int pos = 0;
    int ends = 0;
    int releases = 0;
    int take;
    int rem;
    flits_parsed++;

    if (part_valid) begin
      rem = part_rec.size - part_got;
      if (rem > Pay) $fatal(1, "partial record longer than a payload");
      for (int i = 0; i < rem; i++) part_rec.bytes[8*(part_got+i)+:8] = p[8*i+:8];
      pos = rem;
      ends++;
      if (is_release(part_rec.hdr)) releases++;
      finish_record();
    end

    while (pos < Pay) begin
      logic [ 7:0] first = p[8*pos+:8];
      logic [15:0] hdr;
      rec_s        start;
      bit          lat;

      // Padding
      if (first == 8'h00) begin
        rec_s cand;
        bit   have = 0;
        bit   end_stop;
        bit   release_stop;
        for (int i = pos; i < Pay; i++)
        if (p[8*i+:8] != 8'h00) $fatal(1, "nonzero byte %0d in padding at cycle %0d", i, cycle);
        if (ready_front(lat_pending, cycle - 1)) begin
          cand = lat_pending[0];
          have = 1;
        end else if (ready_front(bulk_pending, cycle - 1)) begin
          cand = bulk_pending[0];
          have = 1;
        end
        end_stop     = have && ends >= 2 && pos + cand.size <= Pay;
        release_stop = have && releases != 0 && is_release(cand.hdr);
        if (release_stop && pos < Pay - 1) release_held++;
        if (have && pos < Pay - 1 && !end_stop && !release_stop)
          $fatal(1, "padding at byte %0d with a record ready, cycle %0d", pos, cycle);
        if (have && pos == Pay - 1) pad_one_left++;
        pad_flits++;
        break;
      end

      if (pos == Pay - 1) $fatal(1, "record header straddles the flit at cycle %0d", cycle);
      if (pos == Pay - RecHdrBytes) hdr_at_last++;
      hdr = {p[8*(pos+1)+:8], first};
      lat = hdr[2];

      // Queue order and latency first
      if (lat) begin
        if (lat_pending.size() == 0) $fatal(1, "unexpected latency record");
        start = lat_pending.pop_front();
      end else begin
        if (ready_front(lat_pending, cycle - 1))
          $fatal(1, "bulk record started while a latency record was ready, cycle %0d", cycle);
        if (bulk_pending.size() == 0) $fatal(1, "unexpected bulk record");
        start = bulk_pending.pop_front();
      end
      if (start.hdr != hdr) $fatal(1, "header %h, expected %h at cycle %0d", hdr, start.hdr, cycle);
      if (start.sent > cycle - 1) $fatal(1, "record packed before it arrived");

      part_rec       = start;
      part_rec.bytes = '0;
      part_valid     = 1;
      take           = (start.size < Pay - pos) ? start.size : Pay - pos;
      for (int i = 0; i < take; i++) part_rec.bytes[8*i+:8] = p[8*(pos+i)+:8];
      part_got = take;
      pos += take;
      if (take == start.size) begin
        ends++;
        if (is_release(start.hdr)) releases++;
        finish_record();
      end
    end

    if (ends > 2) $fatal(1, "%0d records end in one flit at cycle %0d", ends, cycle);
    if (releases > 1)
      $fatal(1, "%0d release records end in one payload at cycle %0d", releases, cycle);
    release_done += releases;
  endtask

  // ===========================================================================
  // Record feeder with the scheduler's credit and ordering rules
  // ===========================================================================

  function automatic mc_rec_pair_t grant_pair();
    mc_rec_pair_t pair = '0;
    int           chan;
    bit           lat;
    int           count;
    if ($urandom_range(0, 99) >= grant_pct) return pair;
    chan = $urandom_range(0, chan_span - 1);

    if ($urandom_range(0, 99) < release_pct) begin
      if (bulk_credit == 0) return pair;
      pair.valid[0] = 1'b1;
      pair.rec[0]   = make_release(chan);
      bulk_credit--;
      bulk_granted[chan]++;
      return pair;
    end

    lat   = $urandom_range(0, 99) < lat_pct;
    count = (grant_pct == 100) ? 2 : $urandom_range(1, 2);
    if (lat && bulk_granted[chan] != bulk_ended[chan]) lat = 0;
    if (lat) begin
      if (lat_credit < count) count = lat_credit;
    end else begin
      if (bulk_credit < count) count = bulk_credit;
    end
    if (count == 0) return pair;
    pair.lat = lat;
    for (int r = 0; r < count; r++) begin
      pair.valid[r] = 1'b1;
      pair.rec[r]   = make_record(chan, lat);
    end
    if (lat) lat_credit -= count;
    else begin
      bulk_credit -= count;
      bulk_granted[chan] += count;
    end
    return pair;
  endfunction

  task automatic present(mc_rec_pair_t pair);
    rec_in = pair;
    for (int r = 0; r < 2; r++) begin
      if (pair.valid[r]) begin
        rec_s m = to_model(pair.rec[r], pair.lat);
        chan_expect[pair.rec[r].hdr.chan].push_back(m);
        if (pair.lat) lat_pending.push_back(m);
        else begin
          bulk_pending.push_back(m);
          bulk_sent[pair.rec[r].hdr.chan]++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Initialization pulse
  // ===========================================================================

  task automatic model_init();
    lat_pending.delete();
    bulk_pending.delete();
    for (int c = 0; c < N; c++) begin
      chan_expect[c].delete();
      bulk_sent[c]    = 0;
      bulk_ended[c]   = 0;
      bulk_granted[c] = 0;
    end
    feed_line.delete();
    for (int i = 0; i < FeedDelay; i++) feed_line.push_back('0);
    lat_credit  = Depth;
    bulk_credit = Depth;
    part_valid  = 0;
    seen        = 0;
    flit_drop();
  endtask

  task automatic flit_drop();
    foreach (flit_expect[i]) if (flit_expect[i].hdr.ftype[FtNakBit]) nak_lost++;
    flit_expect.delete();
  endtask

  // ===========================================================================
  // One cycle, run at the falling edge
  // ===========================================================================

  bit     want_active = 1;
  bit     stall_idle = 0;
  bit     nak_served = 0;
  bit     stall_data = 0;
  bit     want_init = 0;
  longint last_nak_raise;

  task automatic step();
    bit new_flit;
    bit was_active = link.active;
    @(negedge clk);
    cycle++;

    // Payload side
    new_flit = pay_valid && !seen;
    if (prev_hold && !prev_init && !(pay_valid && pay_data == prev_data))
      $fatal(1, "payload not held while stalled at cycle %0d", cycle);
    if (new_flit) begin
      parse_flit(pay_data);
      seen = 1;
      if (probe_cycle >= 0 && probe_pay_cycle < 0) begin
        probe_pay_cycle = cycle;
        probe_payload   = pay_data;
      end
    end else if (prev_free && !prev_init && (part_valid || ready_front(
            lat_pending, cycle - 1
        ) || ready_front(
            bulk_pending, cycle - 1
        )))
      $fatal(1, "no payload although records were ready, cycle %0d", cycle);

    if (prev_init && (lat_pop != 0 || bulk_pop != 0)) $fatal(1, "pop reported after flush");
    lat_credit += lat_pop;
    bulk_credit += bulk_pop;
    if (lat_credit > Depth || bulk_credit > Depth) $fatal(1, "pop without a record");

    // Drive the next cycle
    link.init   = want_init;
    link.active = want_active;
    if (want_init) begin
      model_init();
      rec_in = '0;
    end else begin
      feed_line.push_back(grant_pair());
      if (probe_now) begin
        mc_rec_pair_t pair = '0;
        pair.lat    = 1'b1;
        pair.valid  = 2'b01;
        pair.rec[0] = make_record(5, 1'b1);
        void'(feed_line.pop_front());
        present(pair);
        lat_credit--;
        probe_cycle = cycle;
        probe_now   = 0;
      end else begin
        present(feed_line.pop_front());
      end
    end
    if (was_active && !want_active) flit_drop();
    stand_idle_lock = stall_idle && link.active && !link.init;
    if (!stall_data || !link.active || link.init) stand_hold = $urandom_range(0, 99) < hold_pct;
    flit_ready = $urandom_range(0, 99) < ready_pct;
    exp_seq    = mc_seq_t'($urandom);
    if (nak_served) nak_req = 1'b0;
    if (!nak_req && $urandom_range(0, 999) < nak_pct) begin
      nak_req = 1'b1;
      nak_raised++;
      last_nak_raise = cycle;
    end
    for (int i = 0; i < 2; i++) begin
      if ($urandom_range(0, 3) == 0) hdr_cred[i] = mc_cred_upd_t'($urandom);
    end
    #1;

    // Bulk occupancy
    for (int c = 0; c < N && !link.init; c++) begin
      if (bulk_busy[c] != (bulk_sent[c] > bulk_ended[c]))
        $fatal(
            1,
            "bulk_busy[%0d] is %0d, expected %0d at cycle %0d",
            c,
            bulk_busy[c],
            bulk_sent[c] > bulk_ended[c],
            cycle
        );
    end

    // Header commit
    if (txf_valid && txf_ready) begin
      flit_s e;
      e.hdr = '0;
      e.hdr.seq = txf.seq;
      e.hdr.ack = exp_seq;
      e.hdr.cred0 = hdr_cred[0];
      e.hdr.cred1 = hdr_cred[1];
      e.hdr.ftype = txf.data ? (nak_req ? FT_DATA_NAK : FT_DATA) : (nak_req ? FT_IDLE_NAK : FT_IDLE);
      e.payload = txf.payload;
      flit_expect.push_back(e);
      if (nak_sent != nak_req) $fatal(1, "nak_sent %0d with nak_req %0d", nak_sent, nak_req);
      if (!hdr_cred_take) $fatal(1, "credits not taken at a header commit");
    end else if (nak_sent || hdr_cred_take) begin
      $fatal(1, "nak_sent or hdr_cred_take without a commit at cycle %0d", cycle);
    end
    if (!link.active && (flit_valid || txf_ready)) $fatal(1, "framer busy while inactive");

    // Flit out
    if (flit_valid && flit_ready) begin
      flit_s       e;
      int unsigned crc;
      if (flit_expect.size() == 0) $fatal(1, "unexpected flit at cycle %0d", cycle);
      e = flit_expect.pop_front();
      if (flit[63:0] != e.hdr)
        $fatal(1, "header %h, expected %h at cycle %0d", flit[63:0], e.hdr, cycle);
      if (flit[CrcLo-1:64] != e.payload) $fatal(1, "payload mismatch at cycle %0d", cycle);
      crc = tb_crc32(flit[CrcLo-1:0]);
      if (flit[FlitW-1:CrcLo] != crc)
        $fatal(1, "CRC %h, zlib %h at cycle %0d", flit[FlitW-1:CrcLo], crc, cycle);
      if (!flit_evt || data_evt != e.hdr.ftype[FtDataBit] || nak_evt != e.hdr.ftype[FtNakBit])
        $fatal(1, "event pulses wrong at cycle %0d", cycle);
      if (e.hdr.ftype[FtNakBit]) nak_out++;
      flits_out++;
      if (probe_pay_cycle >= 0 && probe_flit_cycle < 0 && e.hdr.ftype[FtDataBit] && e.payload == probe_payload)
        probe_flit_cycle = cycle;
    end else if (flit_evt || data_evt || nak_evt) begin
      $fatal(1, "event pulse without a flit at cycle %0d", cycle);
    end

    // Handshake bookkeeping for the next edge
    nak_served = nak_sent;
    if (nak_req && cycle - last_nak_raise > 2000) $fatal(1, "NAK request never served");
    if (pay_valid && pay_ready) seen = 0;
    stall_idle = txf_valid && !txf_ready && !txf.data;
    stall_data = txf_valid && !txf_ready && txf.data;
    prev_free  = !pay_valid || pay_ready;
    prev_hold  = pay_valid && !pay_ready;
    prev_data  = pay_data;
    prev_init  = link.init;
    want_init  = 0;
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic knobs(int grant, int lat, int mode, int span, int ready, int hold, int nak);
    grant_pct   = grant;
    lat_pct     = lat;
    size_mode   = mode;
    chan_span   = span;
    ready_pct   = ready;
    hold_pct    = hold;
    nak_pct     = nak;
    release_pct = 0;
  endtask

  task automatic drain();
    int guard = 0;
    grant_pct = 0;
    ready_pct = 100;
    hold_pct = 0;
    want_active = 1;
    while (guard < 200 && (part_valid || lat_pending.size() != 0 || bulk_pending.size() != 0 ||
           pay_valid || flit_expect.size() != 0 || feed_line.size() != FeedDelay ||
           feed_line[0].valid != 0 || feed_line[1].valid != 0)) begin
      step();
      guard++;
    end
    repeat (4) step();
    if (part_valid || lat_pending.size() != 0 || bulk_pending.size() != 0)
      $fatal(1, "records left after drain");
    for (int c = 0; c < N; c++)
      if (chan_expect[c].size() != 0) $fatal(1, "channel %0d has undelivered records", c);
    if (lat_credit != Depth || bulk_credit != Depth) $fatal(1, "credits not returned");
  endtask

  task automatic random_phase(int cycles, int init_pct, int down_pct);
    for (int i = 0; i < cycles; i++) begin
      if ($urandom_range(0, 9999) < init_pct) want_init = 1;
      if (!want_active) want_active = $urandom_range(0, 9) < 3;
      else if ($urandom_range(0, 9999) < down_pct) want_active = 0;
      step();
    end
    drain();
  endtask

  task automatic full_stream_phase();
    longint start_cycle;
    longint start_bytes;
    longint start_flits;
    longint start_pads;
    real    ratio;
    knobs(100, 0, 2, 32, 100, 0, 0);
    repeat (50) step();
    start_cycle = cycle;
    start_bytes = data_bytes;
    start_flits = flits_parsed;
    start_pads  = pad_flits;
    repeat (2000) step();
    ratio = real'(data_bytes - start_bytes) / real'(Pay * (cycle - start_cycle));
    $display("full stream: %0d payloads in %0d cycles, %0d padded, data %.2f%% of payload",
             flits_parsed - start_flits, cycle - start_cycle, pad_flits - start_pads,
             100.0 * ratio);
    if (flits_parsed - start_flits != cycle - start_cycle) $fatal(1, "payloads not back to back");
    if (pad_flits != start_pads) $fatal(1, "padding in a full stream");
    if (ratio < 0.94) $fatal(1, "payload efficiency below 94%%");
    drain();
  endtask

  // Release grants back to back while the payload register stalls, so that
  // releases queue up behind each other, then releases among data records
  task automatic release_phase();
    longint start_done = release_done;
    longint start_held = release_held;
    knobs(100, 0, 0, 8, 60, 10, 0);
    release_pct = 100;
    repeat (400) step();
    drain();
    $display("release stream: %0d release records, %0d held for the next payload",
             release_done - start_done, release_held - start_held);
    if (release_held == start_held) $fatal(1, "no release record waited behind another");

    knobs(90, 30, 0, 16, 70, 10, 20);
    release_pct = 30;
    random_phase(4000, 0, 0);
  endtask

  task automatic latency_phase();
    knobs(0, 0, 0, 1, 100, 0, 0);
    repeat (10) step();
    probe_pay_cycle  = -1;
    probe_flit_cycle = -1;
    probe_now        = 1;
    repeat (10) step();
    $display("latency: rec_in to pay_valid %0d cycles, rec_in to flit_valid %0d cycles",
             probe_pay_cycle - probe_cycle, probe_flit_cycle - probe_cycle);
    if (probe_pay_cycle - probe_cycle != 1) $fatal(1, "packer latency is not 1 cycle");
    if (probe_flit_cycle - probe_pay_cycle != 2) $fatal(1, "framer latency is not 2 cycles");
    probe_cycle = -1;
    drain();
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    link             = '0;
    rec_in           = '0;
    flit_ready       = 1'b0;
    stand_hold       = 1'b0;
    stand_idle_lock  = 1'b0;
    exp_seq          = '0;
    nak_req          = 1'b0;
    hdr_cred         = '0;
    probe_now        = 0;
    probe_cycle      = -1;
    probe_pay_cycle  = -1;
    probe_flit_cycle = -1;
    model_init();
    knobs(0, 0, 0, 1, 100, 0, 0);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) step();

    latency_phase();
    full_stream_phase();
    release_phase();

    knobs(70, 30, 0, 16, 70, 10, 20);
    random_phase(10000, 0, 0);
    knobs(90, 50, 1, 8, 80, 5, 20);
    random_phase(6000, 0, 0);
    knobs(80, 40, 0, N, 60, 20, 50);
    random_phase(12000, 10, 10);
    knobs(100, 20, 2, 4, 90, 0, 10);
    random_phase(5000, 20, 0);
    nak_pct = 0;
    repeat (20) step();

    if (nak_raised != nak_out + nak_lost + (nak_req ? 1 : 0))
      $fatal(1, "NAKs raised %0d, sent %0d, lost %0d", nak_raised, nak_out, nak_lost);
    $display("headers in the last two bytes %0d, one byte padded with a record ready %0d",
             hdr_at_last, pad_one_left);
    if (hdr_at_last == 0 || pad_one_left == 0) $fatal(1, "payload end boundaries not reached");
    $display("release records %0d, %0d held for the next payload", release_done, release_held);
    $display("records %0d, payloads %0d, flits %0d, NAKs %0d sent %0d lost", records_done,
             flits_parsed, flits_out, nak_out, nak_lost);
    $display("TEST PASSED");
    $finish;
  end

endmodule
