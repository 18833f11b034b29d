// =============================================================================
// tb_tests_overrun.svh : peer that sends records beyond its credit
// =============================================================================

// =============================================================================
// Channels and settings
// =============================================================================

localparam bit [7:0]    OverrunChan      = 8'd30;
localparam bit [7:0]    VictimChan       = 8'd31;
localparam bit [7:0]    HoleChan         = 8'd32;
localparam int unsigned HoleBacklog      = 4;
localparam int unsigned OverrunGrowCap   = 6;
localparam int unsigned VictimResv       = 256;
localparam int unsigned VictimMinLen     = 4;
localparam int unsigned VictimMaxLen     = 16;
localparam int unsigned VictimBacklog    = 24;
localparam int unsigned VictimWarmup     = 150;
localparam int unsigned LoadFirst        = 40;
localparam int unsigned LoadChans        = 8;
localparam int unsigned LoadCap          = 48;
localparam int unsigned LoadLevel        = 16;
localparam int unsigned ReturnFirst      = 64;
localparam int unsigned ReturnChans      = 16;
localparam int unsigned QuietFirst       = 60;
localparam int unsigned QuietChans       = 4;
localparam int unsigned DefaultResv      = 4;
localparam int unsigned OutputQueueCells = 8;
localparam int unsigned ShapeGap         = 24;
localparam int unsigned ShapeTimeout     = 30000;
localparam int unsigned ArrivalWait      = 400;
localparam bit [11:0]   ReleaseFloorAddr = 12'h038;
localparam bit [11:0]   ChanQuantumAddr  = 12'h08C;

// =============================================================================
// Forging plan and wire records
// =============================================================================

typedef enum int {
  ForgeSingle,
  ForgeGap,
  ForgeRun,
  ForgeRelease,
  ForgeHole
} forge_step_e;

// A run forges ends[i] records ending in each of flits consecutive flits. A
// release merges two adjacent victim records into a release record of count
// credits and one data record. Variant 0 ends that record in the release's
// flit, variant 1 in the next flit, and variant 2 adds a forged record that
// ends in the next flit.
typedef struct {
  forge_step_e kind;
  int unsigned count;
  int unsigned flits;
  int unsigned ends[3];
  int unsigned variant;
} forge_step_t;

// A victim record on the wire of A to B
typedef struct {
  int unsigned   ptr;
  bit [SeqW-1:0] seq;
  longint        flit;
  int unsigned   at;
  mc_rec_hdr_t   hdr;
  longint        end_flit;
  int            prior;
  bit            forged;
  tb_packet      packet;
} victim_rec_t;

// A new data flit of A to B and the victim records that end in it
typedef struct {
  int unsigned   ptr;
  longint        cycle;
  bit [SeqW-1:0] seq;
  longint        index;
  int unsigned   victim_ends;
  int            victim_end[2];
} wire_flit_t;

// A forged record and the outcome that the credit rules give it
typedef struct {
  int unsigned   group;
  bit            returns;
  int unsigned   count;
  longint        cycle;
  bit [SeqW-1:0] seq;
  int            credit;
  bit            stored;
  tb_packet      packet;
} forgery_t;

typedef struct {
  string       name;
  int unsigned credit;
  forge_step_t shape;
} overrun_group_t;

victim_rec_t   victim_records[$];

// Hole packets of HoleChan, a full first record and a short second one,
// both later given the faulty channel
victim_rec_t   hole_first;
victim_rec_t   hole_second;
bit            hole_pair;
tb_packet      hole_queue[$];
tb_packet      hole_packets[$];

tb_packet      victim_queue[$];
wire_flit_t    wire_recent[$];
forgery_t      forgeries[$];
forge_step_t   forge_plan[$];
bit [PayW-1:0] forged_payloads[int];
int unsigned   forge_left;
int unsigned   forge_group;
longint        wire_index;
int unsigned   parse_left;
int            parse_victim = -1;
longint        replays_edited;
longint        wire_released[256];
int            credit_bias;
bit            keep_load;
bit            limit_fault;

// Credit state of the faulty channel at B, as the credit rules give it
int            model_credit;
int            model_borrowed;
int            model_cap;
longint        model_growth;
longint        model_limit_step;
longint        released_total;

// =============================================================================
// Plan steps
// =============================================================================

function automatic forge_step_t single_step(int unsigned count);
  forge_step_t step;
  step.kind  = ForgeSingle;
  step.count = count;
  return step;
endfunction

function automatic forge_step_t gap_step(int unsigned flits);
  forge_step_t step;
  step.kind  = ForgeGap;
  step.count = flits;
  return step;
endfunction

function automatic forge_step_t run_step(int unsigned first, int unsigned second,
                                         int unsigned third);
  forge_step_t step;
  step.kind    = ForgeRun;
  step.ends[0] = first;
  step.ends[1] = second;
  step.ends[2] = third;
  step.flits   = third != 0 ? 3 : second != 0 ? 2 : 1;
  return step;
endfunction

function automatic forge_step_t release_step(int unsigned count, int unsigned variant);
  forge_step_t step;
  step.kind    = ForgeRelease;
  step.count   = count;
  step.variant = variant;
  return step;
endfunction

function automatic forge_step_t hole_step();
  forge_step_t step;
  step.kind = ForgeHole;
  return step;
endfunction

function automatic string step_name(forge_step_t step);
  case (step.kind)
    ForgeHole:   return "hole packet";
    ForgeSingle: return $sformatf("%0d single records", step.count);
    ForgeGap:    return $sformatf("gap of %0d flits", step.count);
    ForgeRun:    return $sformatf("run %0d %0d %0d", step.ends[0], step.ends[1], step.ends[2]);
    default:     return $sformatf("release of %0d, variant %0d", step.count, step.variant);
  endcase
endfunction

function automatic void next_step();
  void'(forge_plan.pop_front());
  if (forge_plan.size() > 0) forge_left = forge_plan[0].count;
endfunction

// =============================================================================
// Scoreboard edits
// =============================================================================

// A rewritten victim packet never reaches B as sent
function automatic void withdraw(tb_packet p);
  foreach (env.model.expected[0][p.chan][i])
    if (env.model.expected[0][p.chan][i] == p) begin
      env.model.expected[0][p.chan].delete(i);
      return;
    end
  tb_fail($sformatf("victim packet %s is not expected at B", p.describe()));
endfunction

// A forged packet within credit must be delivered, one beyond it must not be
function automatic tb_packet expect_forged(bit cls, ref byte unsigned data[$], input bit stored);
  tb_packet p = new();
  p.dir      = 0;
  p.chan     = OverrunChan;
  p.cls      = cls;
  p.len      = data.size();
  p.data     = new[p.len];
  foreach (p.data[k]) p.data[k] = data[k];
  p.complete = 1;
  p.optional = !stored;
  p.serial   = env.model.serial[0][OverrunChan]++;
  env.model.expected[0][OverrunChan].push_back(p);
  return p;
endfunction

// =============================================================================
// Credit rules of the faulty channel
// =============================================================================

// A data record is stored only with unused credit. While B is below the cap,
// a stored record grows the window and L with it.
function automatic bit credit_take();
  if (model_credit < 1) return 0;
  model_credit--;
  if (model_borrowed < model_cap) begin
    model_borrowed++;
    model_credit++;
    model_growth++;
  end
  return 1;
endfunction

// A release of N gives back d borrowed cells, the smaller of N and B, and
// advertises the rest again
function automatic void credit_release(int unsigned count);
  int unsigned returned = count < model_borrowed ? count : model_borrowed;
  model_borrowed   -= returned;
  model_credit     -= returned;
  model_limit_step += count - returned;
  released_total   += count;
endfunction

function automatic void add_forgery(bit returns, int unsigned count, wire_flit_t at_flit,
                                    tb_packet packet, int credit, bit stored);
  forgery_t f;
  f.group   = forge_group;
  f.returns = returns;
  f.count   = count;
  f.cycle   = at_flit.cycle;
  f.seq     = at_flit.seq;
  f.credit  = credit;
  f.stored  = stored;
  f.packet  = packet;
  forgeries.push_back(f);
  $display("[%0d] forged %s of chan %0d in flit %0d, credit %0d before it, %s", tb_cycle,
           returns ? $sformatf("release of %0d", count) : "record", OverrunChan, at_flit.seq,
           credit, returns ? "returned" : stored ? "within credit" : "beyond credit");
endfunction

// =============================================================================
// Flit edits
// =============================================================================

function automatic wire_flit_t flit_by_index(longint index);
  foreach (wire_recent[i]) if (wire_recent[i].index == index) return wire_recent[i];
  tb_fail($sformatf("data flit %0d is no longer held", index));
  return wire_recent[0];
endfunction

function automatic void write_header(int unsigned ptr, bit [SeqW-1:0] seq, int unsigned at,
                                     mc_rec_hdr_t hdr);
  bit [FlitW-1:0] flit = line_flit(0, ptr);
  int unsigned byte_at = HdrBytes + at;
  {flit[8*(byte_at+1)+:8], flit[8*byte_at+:8]} = 16'(hdr);
  line_replace(0, ptr, flit);
  forged_payloads[int'(seq)] = line_flit(0, ptr) >> (HdrBytes * 8);
endfunction

// The victim record becomes a record of the faulty channel
function automatic void forge_record(int index);
  victim_rec_t   r = victim_records[index];
  mc_rec_hdr_t   hdr = r.hdr;
  byte unsigned  data[$];
  int            credit = model_credit;
  bit            stored;
  tb_packet      p;
  hdr.chan = OverrunChan;
  write_header(r.ptr, r.seq, r.at, hdr);
  victim_records[index].forged = 1;
  withdraw(r.packet);
  foreach (r.packet.data[k]) data.push_back(r.packet.data[k]);
  stored = credit_take();
  p = expect_forged(hdr.cls, data, stored);
  add_forgery(0, 0, flit_by_index(r.end_flit), p, credit, stored);
endfunction

// Two adjacent victim records become a release record and one data record
// over the same bytes, so the record ends of each flit stay as they were
function automatic void forge_release(int first, int second, int unsigned count);
  victim_rec_t  a = victim_records[first];
  victim_rec_t  b = victim_records[second];
  mc_rec_hdr_t  release_hdr = '0;
  mc_rec_hdr_t  merged = a.hdr;
  byte unsigned stream[$];
  byte unsigned data[$];
  int           credit = model_credit;
  bit           stored;
  tb_packet     p;

  release_hdr.chan   = OverrunChan;
  release_hdr.len_m1 = 5'(count - 1);
  release_hdr.sop    = 1'b1;
  merged.chan    = OverrunChan;
  merged.len_m1  = 5'(a.packet.len + b.packet.len - 1);
  merged.sop     = 1'b1;
  merged.eop     = 1'b1;
  write_header(a.ptr, a.seq, a.at, release_hdr);
  write_header(a.ptr, a.seq, a.at + RecHdrBytes, merged);
  victim_records[first].forged  = 1;
  victim_records[second].forged = 1;
  withdraw(a.packet);
  withdraw(b.packet);

  // Data of the merged record, from the bytes that followed its header
  stream.push_back(a.hdr[7:0]);
  stream.push_back(a.hdr[15:8]);
  foreach (a.packet.data[k]) stream.push_back(a.packet.data[k]);
  stream.push_back(b.hdr[7:0]);
  stream.push_back(b.hdr[15:8]);
  foreach (b.packet.data[k]) stream.push_back(b.packet.data[k]);
  for (int k = 0; k < a.packet.len + b.packet.len; k++) data.push_back(stream[2*RecHdrBytes+k]);

  credit_release(count);
  add_forgery(1, count, flit_by_index(a.flit), null, credit, 1);
  credit = model_credit;
  stored = credit_take();
  p = expect_forged(merged.cls, data, stored);
  add_forgery(0, 0, flit_by_index(b.end_flit), p, credit, stored);
endfunction

// Both records of a hole packet become records of the faulty channel. The
// first is a stored SOP when credit is left, and the second then meets the
// open packet with no credit. Its packet must end aborted at B, and the
// dropped record's forgery carries a packet that is never delivered.
function automatic void forge_hole();
  mc_rec_hdr_t  hdr;
  byte unsigned data[$];
  int           credit;
  bit           stored;
  tb_packet     p;
  tb_packet     lost_tail = new();
  wire_flit_t   at_flit = wire_recent[$];
  hdr = hole_first.hdr;
  hdr.chan = OverrunChan;
  write_header(hole_first.ptr, hole_first.seq, hole_first.at, hdr);
  hdr = hole_second.hdr;
  hdr.chan = OverrunChan;
  write_header(hole_second.ptr, hole_second.seq, hole_second.at, hdr);
  withdraw(hole_first.packet);
  hole_pair = 0;
  foreach (hole_first.packet.data[k]) data.push_back(hole_first.packet.data[k]);

  credit = model_credit;
  stored = credit_take();
  p = expect_forged(hole_first.hdr.cls, data, stored);
  p.optional = 1;
  hole_packets.push_back(p);
  add_forgery(0, 0, at_flit, p, credit, stored);
  credit = model_credit;
  stored = credit_take();
  add_forgery(0, 0, at_flit, lost_tail, credit, stored);
  $display("[%0d] hole packet of %0d bytes forged on chan %0d", tb_cycle, p.len, OverrunChan);
endfunction

// A record of a hole packet, which is its first or its second
function automatic void hole_record(int unsigned ptr, bit [SeqW-1:0] seq, int unsigned at,
                                    mc_rec_hdr_t hdr);
  victim_rec_t r;
  r.ptr = ptr;
  r.seq = seq;
  r.at  = at;
  r.hdr = hdr;
  if (hdr.sop) begin
    if (hole_queue.size() == 0) tb_fail($sformatf("hole record in data flit %0d without a packet", seq));
    r.packet = hole_queue.pop_front();
    if (hdr.eop || hdr.len_m1 != 5'(CellBytes - 1))
      tb_fail($sformatf("first hole record sop %0d eop %0d length %0d, packet %s", hdr.sop, hdr.eop,
                        hdr.len_m1 + 1, r.packet.describe()));
    hole_first = r;
    hole_pair  = 0;
  end else begin
    r.packet = hole_first.packet;
    if (!hdr.eop || hdr.len_m1 + 1 + CellBytes != r.packet.len)
      tb_fail($sformatf("second hole record eop %0d length %0d, packet %s", hdr.eop,
                        hdr.len_m1 + 1, r.packet.describe()));
    hole_second = r;
    hole_pair   = 1;
  end
endfunction

// =============================================================================
// Record parser of A to B
// =============================================================================

function automatic void victim_end(ref wire_flit_t entry, input int index);
  if (entry.victim_ends >= 2)
    tb_fail($sformatf("three victim records end in data flit %0d", entry.seq));
  entry.victim_end[entry.victim_ends] = index;
  entry.victim_ends++;
  victim_records[index].end_flit = entry.index;
endfunction

function automatic void parse_wire_flit(int unsigned ptr, longint cycle, bit [SeqW-1:0] seq);
  bit [FlitW-1:0] flit = line_flit(0, ptr);
  wire_flit_t     entry;
  int unsigned    pos = 0;
  int             previous = -1;
  entry.ptr         = ptr;
  entry.cycle       = cycle;
  entry.seq         = seq;
  entry.index       = wire_index++;
  entry.victim_ends = 0;
  entry.victim_end  = '{-1, -1};
  hole_pair         = 0;

  // Record continued from the previous flit
  if (parse_left > 0) begin
    pos = parse_left < PayBytes ? parse_left : PayBytes;
    parse_left -= pos;
    if (parse_left == 0) begin
      if (parse_victim >= 0) victim_end(entry, parse_victim);
      parse_victim = -1;
    end
  end

  // Records that start here
  while (pos + 1 < PayBytes) begin
    int unsigned at = HdrBytes + pos;
    int unsigned len, take;
    int          index = -1;
    mc_rec_hdr_t hdr;
    if (flit[8*at+:8] == 8'h00) break;
    hdr = mc_rec_hdr_t'({flit[8*(at+1)+:8], flit[8*at+:8]});
    if (rec_is_release(hdr)) begin
      wire_released[hdr.chan] += hdr.len_m1 + 1;
      pos += RecHdrBytes;
      previous = -1;
      continue;
    end
    len = hdr.len_m1 + 1;
    if (hdr.chan == HoleChan) hole_record(ptr, seq, pos, hdr);
    if (hdr.chan == VictimChan) begin
      victim_rec_t r;
      if (victim_queue.size() == 0)
        tb_fail($sformatf("victim record in data flit %0d without a packet", seq));
      r.packet = victim_queue.pop_front();
      if (r.packet.len != len || !hdr.sop || !hdr.eop)
        tb_fail($sformatf("victim record of %0d bytes sop %0d eop %0d, packet %s", len, hdr.sop,
                          hdr.eop, r.packet.describe()));
      r.ptr      = ptr;
      r.seq      = seq;
      r.flit     = entry.index;
      r.at       = pos;
      r.hdr      = hdr;
      r.end_flit = -1;
      r.prior   = previous;
      r.forged   = 0;
      victim_records.push_back(r);
      index = victim_records.size() - 1;
    end
    pos += RecHdrBytes;
    take = len < PayBytes - pos ? len : PayBytes - pos;
    pos += take;
    if (take == len) begin
      if (index >= 0) victim_end(entry, index);
      previous = index;
    end else begin
      parse_left   = len - take;
      parse_victim = index;
      previous     = -1;
    end
  end
  wire_recent.push_back(entry);
  if (wire_recent.size() > 4) void'(wire_recent.pop_front());
endfunction

// =============================================================================
// Shape matching
// =============================================================================

function automatic bit flits_in_row(int unsigned count);
  int unsigned n = wire_recent.size();
  if (n < count) return 0;
  for (int i = n - count + 1; i < n; i++)
    if (wire_recent[i].cycle != wire_recent[i-1].cycle + 1 ||
        wire_recent[i].index != wire_recent[i-1].index + 1)
      return 0;
  return 1;
endfunction

// Victim record ending in the flit whose header directly follows another
// victim record held whole in the same flit as its own header
function automatic int merge_pair(wire_flit_t entry, longint header_flit);
  for (int k = 0; k < entry.victim_ends; k++) begin
    int index = entry.victim_end[k];
    int first = victim_records[index].prior;
    if (victim_records[index].flit != header_flit || first < 0) continue;
    if (victim_records[index].forged || victim_records[first].forged) continue;
    return index;
  end
  return -1;
endfunction

function automatic int first_unforged(wire_flit_t entry);
  for (int k = 0; k < entry.victim_ends; k++)
    if (!victim_records[entry.victim_end[k]].forged) return entry.victim_end[k];
  return -1;
endfunction

function automatic void forge_step();
  wire_flit_t  last = wire_recent[$];
  forge_step_t step;
  if (forge_plan.size() == 0) return;
  step = forge_plan[0];
  case (step.kind)
    ForgeSingle: begin
      for (int k = 0; k < last.victim_ends && forge_left > 0; k++) begin
        forge_record(last.victim_end[k]);
        forge_left--;
      end
      if (forge_left == 0) next_step();
    end
    ForgeGap: begin
      forge_left--;
      if (forge_left == 0) next_step();
    end
    ForgeHole: begin
      if (!hole_pair) return;
      forge_hole();
      next_step();
    end
    ForgeRun: begin
      int unsigned n = wire_recent.size();
      if (!flits_in_row(step.flits)) return;
      for (int i = 0; i < step.flits; i++)
        if (wire_recent[n-step.flits+i].victim_ends < step.ends[i]) return;
      for (int i = 0; i < step.flits; i++)
        for (int k = 0; k < step.ends[i]; k++) forge_record(wire_recent[n-step.flits+i].victim_end[k]);
      next_step();
    end
    ForgeRelease: begin
      int unsigned n = wire_recent.size();
      int second, extra = -1;
      wire_flit_t previous;
      if (step.variant == 0) begin
        second = merge_pair(last, last.index);
      end else begin
        if (!flits_in_row(2)) return;
        previous = wire_recent[n-2];
        if (step.variant == 1) begin
          second = merge_pair(last, previous.index);
        end else begin
          second = merge_pair(previous, previous.index);
          extra  = first_unforged(last);
          if (extra < 0) return;
        end
      end
      if (second < 0) return;
      forge_release(victim_records[second].prior, second, step.count);
      if (extra >= 0) forge_record(extra);
      next_step();
    end
  endcase
endfunction

// =============================================================================
// Background work of every cycle
// =============================================================================

// Victim packets go ahead of the load at the source, in bursts, so that they
// gather in A's staging buffer during the turns of the load channels and
// leave two to a flit in the victim's turn
function automatic void push_victim();
  tb_packet p = tb_packet::make(VictimChan, 1'b0,
                                VictimMinLen + $urandom % (VictimMaxLen - VictimMinLen + 1));
  env.source[0].push_urgent(p);
  victim_queue.push_back(p);
endfunction

// Hole packets hold one full record and 1 to 16 bytes more
function automatic void push_hole();
  tb_packet p = tb_packet::make(HoleChan, 1'b0, CellBytes + 1 + $urandom % 16);
  env.source[0].push_urgent(p);
  hole_queue.push_back(p);
endfunction

function automatic void feed_traffic();
  tb_axis_source a = env.source[0];
  if (keep_load) begin
    while (a.pending_count - a.urgent.size() < LoadLevel)
      send_random(0, 1, LoadFirst, LoadChans, 1, 600, 10);
    top_up(1, LoadLevel, ReturnFirst, ReturnChans, 1, 600, 10);
  end
  if (forge_plan.size() > 0 && victim_queue.size() < 4)
    for (int k = 0; k < VictimBacklog; k++) push_victim();
  if (forge_plan.size() > 0 && forge_plan[0].kind == ForgeHole && hole_queue.size() == 0)
    for (int k = 0; k < HoleBacklog; k++) push_hole();
endfunction

function automatic bit watched(int unsigned chan);
  return (chan >= LoadFirst && chan < LoadFirst + LoadChans) ||
         (chan >= QuietFirst && chan < QuietFirst + QuietChans);
endfunction

function automatic longint unsigned load_cap(int unsigned chan);
  return chan < QuietFirst ? LoadCap : 512;
endfunction

// Limits of B for A to B may not run ahead of the events that raise them, and
// the credit they leave open never exceeds the buffer
function automatic void watch_limits();
  tb_wire_monitor mon = env.monitor[0];
  longint open_credit = 0;
  if (limit_fault || mon.epoch != 1) return;
  for (int c = 0; c < 256; c++) begin
    longint freed = longint'(env.sink[1].cells_freed[c]) + wire_released[c];
    if (c == OverrunChan) freed += released_total;
    open_credit += mon.limit_abs[c] - freed;
    if (watched(c) && wire_released[c] != 0) begin
      defer_fail($sformatf("chan %0d: A released %0d credits", c, wire_released[c]));
      limit_fault = 1;
    end
    if (watched(c)) begin
      longint sent = mon.consumed_abs[c];
      longint grown = sent < load_cap(c) ? sent : load_cap(c);
      if (mon.limit_abs[c] > DefaultResv + grown + longint'(env.sink[1].cells_freed[c]) + OutputQueueCells) begin
        defer_fail($sformatf("chan %0d: limit %0d ahead of %0d records sent and %0d cells delivered",
                             c, mon.limit_abs[c], sent, env.sink[1].cells_freed[c]));
        limit_fault = 1;
      end
    end
  end
  if (open_credit > CFG_A.rx_cells + OutputQueueCells) begin
    defer_fail($sformatf("B leaves %0d cells of credit open, the buffer holds %0d", open_credit,
                         CFG_A.rx_cells));
    limit_fault = 1;
  end
endfunction

task automatic forge_loop();
  tb_wire_monitor mon = env.monitor[0];
  longint data_seen = mon.data_flits;
  longint replays_seen = mon.replayed_flits;
  forever begin
    tb_line_flit_t entry;
    cycles(1);
    if (take_line_flit(0, entry) && entry.hdr.ftype[FtDataBit]) begin
      if (mon.data_flits != data_seen) begin
        require_x8(0);
        forged_payloads.delete(int'(entry.hdr.seq));
        parse_wire_flit(entry.ptr, entry.cycle, entry.hdr.seq);
        forge_step();
      end else if (mon.replayed_flits != replays_seen &&
                   forged_payloads.exists(int'(entry.hdr.seq))) begin
        bit [FlitW-1:0] flit = line_flit(0, entry.ptr);
        flit[CrcLo-1:HdrBytes*8] = forged_payloads[int'(entry.hdr.seq)];
        line_replace(0, entry.ptr, flit);
        replays_edited++;
      end
    end
    data_seen = mon.data_flits;
    replays_seen = mon.replayed_flits;
    watch_limits();
    feed_traffic();
  end
endtask

// =============================================================================
// Groups
// =============================================================================

task automatic set_cap(bit [7:0] chan, int unsigned cap);
  apb_write(1, RegChanSel, chan);
  apb_write(1, RegChanCap, cap);
endtask

function automatic longint overrun_limit();
  return env.monitor[0].limit_abs[OverrunChan];
endfunction

function automatic longint overrun_cells();
  return longint'(env.sink[1].cells_freed[OverrunChan]);
endfunction

task automatic wait_overrun_limit(string name, longint expected);
  longint start = tb_cycle;
  while (overrun_limit() != expected && tb_cycle - start < 3000) cycles(8);
  if (overrun_limit() != expected)
    defer_fail($sformatf("%s: chan %0d limit %0d after the drain, expected %0d", name, OverrunChan,
                         overrun_limit(), expected));
endtask

// Drop count, error log and interrupt of B after the records of a group
task automatic check_group_log(string name, int unsigned expected);
  bit [31:0] count, err_log, info, status;
  longint unsigned logged;
  read_count(1, EvRecDrop, count);
  apb_read(1, RegErrLog, err_log);
  apb_read(1, RegErrInfo, info);
  apb_read(1, RegIntStatus, status);
  logged_errors(1, logged);
  $display("[%0d] %s: B rec_drop %0d, expected %0d, ERR_LOG %h ERR_INFO %h INT_STATUS %h irq %0d",
           tb_cycle, name, count, expected, err_log, info, status, irq[1]);
  if (count != expected)
    defer_fail($sformatf("%s: B rec_drop rose by %0d, expected %0d", name, count, expected));
  if (expected == 0) begin
    if (err_log != 0 || status[IntRecDrop] || irq[1])
      defer_fail($sformatf("%s: no drop expected, ERR_LOG %h INT_STATUS %h irq %0d", name, err_log,
                           status, irq[1]));
    return;
  end
  if (!err_log[31] || err_log[26:24] != 3'(IntRecDrop) || longint'(err_log[15:0]) != logged - 1)
    defer_fail($sformatf("%s: ERR_LOG %h with %0d logged errors, expected REC_DROP first", name,
                         err_log, logged));
  if (!info[8] || info[7:0] != OverrunChan)
    defer_fail($sformatf("%s: ERR_INFO %h, expected channel %0d", name, info, OverrunChan));
  if (!status[IntRecDrop] || !irq[1])
    defer_fail($sformatf("%s: INT_STATUS %h irq %0d after a drop", name, status, irq[1]));
endtask

task automatic run_overrun_group(int unsigned group, overrun_group_t g, bit grow);
  longint limit_start = overrun_limit();
  longint cells_start = overrun_cells();
  longint packets_start = env.model.rx_packets[0][OverrunChan];
  longint unused = limit_start - cells_start - released_total;
  longint start;
  int unsigned first = forgeries.size();
  int unsigned expected_drops = 0, expected_stored = 0, delivered;

  $display("[%0d] group %0d, %s: limit %0d, unused credit %0d, window %0d", tb_cycle, group,
           g.name, limit_start, unused, DefaultResv + model_borrowed);
  if (unused != DefaultResv + model_borrowed)
    defer_fail($sformatf("%s: chan %0d has %0d unused credit, the window is %0d", g.name,
                         OverrunChan, unused, DefaultResv + model_borrowed));
  if (unused < g.credit)
    tb_fail($sformatf("%s: %0d unused credit, the shape needs %0d", g.name, unused, g.credit));
  clear_error_state(1);
  cycles(4);

  // Credit is used up to the shape's start, which then waits for settled
  // credit bits
  model_credit     = int'(unused) + credit_bias;
  model_growth     = 0;
  model_limit_step = 0;
  forge_group      = group;
  if (unused > g.credit) begin
    forge_plan.push_back(single_step(unused - g.credit));
    forge_plan.push_back(gap_step(ShapeGap));
  end
  forge_plan.push_back(g.shape);
  forge_left = forge_plan[0].count;
  start = tb_cycle;
  while (forge_plan.size() > 0) begin
    if (tb_cycle - start > ShapeTimeout)
      tb_fail($sformatf("%s: step %s not found on the wire in %0d cycles", g.name,
                        step_name(forge_plan[0]), ShapeTimeout));
    cycles(8);
  end
  cycles(ArrivalWait);

  for (int i = first; i < forgeries.size(); i++) begin
    if (forgeries[i].returns) continue;
    if (forgeries[i].stored) expected_stored++;
    else expected_drops++;
  end
  check_group_log(g.name, expected_drops);
  if (grow) begin
    set_cap(OverrunChan, 0);
    model_cap = 0;
  end

  // Drain the faulty channel, then hold it again
  env.sink[1].set_mode(OverrunChan, CR_READY);
  start = tb_cycle;
  while (env.model.rx_packets[0][OverrunChan] - packets_start < expected_stored &&
         tb_cycle - start < 4000)
    cycles(8);
  cycles(300);
  env.sink[1].set_mode(OverrunChan, CR_STALLED);
  cycles(8);
  delivered = env.model.rx_packets[0][OverrunChan] - packets_start;
  $display("[%0d] %s: chan %0d delivered %0d packets, %0d within credit", tb_cycle, g.name,
           OverrunChan, delivered, expected_stored);
  for (int i = first; i < forgeries.size(); i++) begin
    forgery_t f = forgeries[i];
    if (f.returns) continue;
    if (!f.stored && f.packet.deliver_cycle >= 0)
      defer_fail($sformatf("%s: record of chan %0d beyond credit stored. It left A in cycle %0d in data flit %0d with %0d credit before it, and B delivered it in cycle %0d",
                           g.name, OverrunChan, f.cycle, f.seq, f.credit, f.packet.deliver_cycle));
    if (f.stored && f.packet.deliver_cycle < 0)
      defer_fail($sformatf("%s: record of chan %0d within credit not delivered. It left A in cycle %0d in data flit %0d with %0d credit before it",
                           g.name, OverrunChan, f.cycle, f.seq, f.credit));
  end

  // Every freed cell and every returned release credit raises the limit
  wait_overrun_limit(g.name, limit_start + model_growth + (overrun_cells() - cells_start) +
                     model_limit_step);
  $display("GROUP %-28s credit %0d drops %0d stored %0d delivered %0d", g.name, g.credit,
           expected_drops, expected_stored, delivered);
endtask

// =============================================================================
// Test
// =============================================================================

// The faulty peer is the lane model of A to B. It rewrites records of the
// victim channel into records of the faulty channel, whose consumer at B is
// stalled and to which A sends nothing.
task automatic test_overrun_peer();
  overrun_group_t groups[$];
  overrun_group_t g;
  bit [31:0] value;
  longint start;

  // A bias makes the model grant credit that B never advertised, which the
  // drop and delivery checks must then report
  if (!$value$plusargs("overrun_credit_bias=%d", credit_bias)) credit_bias = 0;
  for (int d = 0; d < 2; d++) env.lane[d].randomize_skew(8);
  reset_both();
  cycles(2);
  apb_write(1, RegChanSel, VictimChan);
  apb_write(1, RegChanResv, VictimResv);
  wait_link_up(200000);
  require_x8(0);

  // A keeps its idle credit and gives the victim long turns
  apb_write(0, ReleaseIdleAddr, 32'hFFFF);
  apb_write(0, ReleaseFloorAddr, 32'hFFF);
  apb_write(0, RegChanSel, VictimChan);
  apb_write(0, ChanQuantumAddr, 32'd1024);
  apb_write(1, RegChanSel, VictimChan);
  apb_read(1, RegChanResv, value);
  if (value != VictimResv) tb_fail($sformatf("B CHAN_RESV of chan %0d reads %0d", VictimChan, value));

  // Caps at B keep every window below the share
  set_cap(VictimChan, 0);
  for (int c = LoadFirst; c < LoadFirst + LoadChans; c++) set_cap(8'(c), LoadCap);
  set_cap(OverrunChan, OverrunGrowCap);
  apb_write(1, RegIntEnable, 32'h1 << IntRecDrop);
  env.sink[1].set_mode(OverrunChan, CR_STALLED);
  cycles(600);
  model_progress();

  fork
    forge_loop();
  join_none
  keep_load = 1;
  for (int k = 0; k < VictimWarmup; k++) push_victim();
  start = tb_cycle;
  while (victim_queue.size() > 0 && tb_cycle - start < 40000) cycles(50);
  if (victim_queue.size() > 0) tb_fail("victim packets did not reach the wire");

  // Shapes of the overrun, each from the credit left when it starts
  model_cap = OverrunGrowCap;
  g.name = "growth";                 g.credit = DefaultResv; g.shape = single_step(OverrunGrowCap);
  groups.push_back(g);
  g.name = "two in a flit, one left"; g.credit = 1; g.shape = run_step(2, 0, 0); groups.push_back(g);
  g.name = "two in a flit, none left"; g.credit = 0; g.shape = run_step(2, 0, 0); groups.push_back(g);
  g.name = "1 1 in a row, one left";  g.credit = 1; g.shape = run_step(1, 1, 0); groups.push_back(g);
  g.name = "1 1 1 in a row, two left"; g.credit = 2; g.shape = run_step(1, 1, 1); groups.push_back(g);
  g.name = "2 1 in a row, two left";  g.credit = 2; g.shape = run_step(2, 1, 0); groups.push_back(g);
  g.name = "2 2 in a row, two left";  g.credit = 2; g.shape = run_step(2, 2, 0); groups.push_back(g);
  g.name = "1 2 in a row, two left";  g.credit = 2; g.shape = run_step(1, 2, 0); groups.push_back(g);
  g.name = "release 2 of 3, same flit"; g.credit = 3; g.shape = release_step(2, 0); groups.push_back(g);
  g.name = "release 2 of 2, same flit"; g.credit = 2; g.shape = release_step(2, 0); groups.push_back(g);
  g.name = "release 1 of 1, next flit"; g.credit = 1; g.shape = release_step(1, 1); groups.push_back(g);
  g.name = "release 1 of 1, both";    g.credit = 1; g.shape = release_step(1, 2); groups.push_back(g);
  g.name = "hole, one left";          g.credit = 1; g.shape = hole_step();        groups.push_back(g);
  foreach (groups[i]) run_overrun_group(i, groups[i], i == 0);
  check_holes();

  // Other traffic drains and every limit settles
  keep_load = 0;
  env.sink[1].all_ready();
  drain(400000);
  cycles(1000);
  check_final_limits();
  $display("%0d records forged, %0d replayed flits edited again", forgeries.size(), replays_edited);

  // The drops are checked, and finish_test requires a zero count
  apb_write(1, count_addr(EvRecDrop), 0);
  finish_test();
endtask

// A packet that lost a record inside it must end with TUSER[1], and no other
// packet of the faulty channel may. Deliveries with TUSER[1] low are matched
// whole by the scoreboard.
function automatic void check_holes();
  longint aborts = env.model.rx_aborts[0][OverrunChan];
  if (hole_packets.size() == 0) begin
    defer_fail("no hole packet was forged");
    return;
  end
  foreach (hole_packets[i])
    if (hole_packets[i].deliver_cycle < 0)
      defer_fail($sformatf("chan %0d: hole packet %s lost its second record and was not delivered aborted",
                           OverrunChan, hole_packets[i].describe()));
  $display("chan %0d: %0d aborted deliveries, %0d hole packets", OverrunChan, aborts,
           hole_packets.size());
  if (aborts != hole_packets.size())
    defer_fail($sformatf("chan %0d: %0d aborted deliveries for %0d hole packets", OverrunChan,
                         aborts, hole_packets.size()));
endfunction

// With every cell delivered, L is the reservation plus the grown cells plus
// every freed cell, since no window here reaches the share
task automatic check_final_limits();
  tb_wire_monitor mon = env.monitor[0];
  for (int c = 0; c < 256; c++) begin
    longint sent = mon.consumed_abs[c];
    longint grown = sent < load_cap(c) ? sent : load_cap(c);
    longint expected = DefaultResv + grown + sent;
    if (!watched(c)) continue;
    $display("chan %0d: %0d records, limit %0d, expected %0d", c, sent, mon.limit_abs[c], expected);
    if (env.sink[1].cells_freed[c] != sent)
      defer_fail($sformatf("chan %0d: %0d cells delivered of %0d records sent", c,
                           env.sink[1].cells_freed[c], sent));
    if (mon.limit_abs[c] != expected)
      defer_fail($sformatf("chan %0d: final limit %0d, expected %0d", c, mon.limit_abs[c],
                           expected));
  end
  // A may hand back idle credit of the victim before it keeps it
  if (mon.limit_abs[VictimChan] !=
      VictimResv + env.sink[1].cells_freed[VictimChan] + wire_released[VictimChan])
    defer_fail($sformatf("chan %0d: final limit %0d with %0d cells delivered and %0d released",
                         VictimChan, mon.limit_abs[VictimChan], env.sink[1].cells_freed[VictimChan],
                         wire_released[VictimChan]));
endtask
