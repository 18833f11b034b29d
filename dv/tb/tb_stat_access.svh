// =============================================================================
// tb_stat_access.svh : link counter and channel statistics access
// =============================================================================

// =============================================================================
// Link counters
// =============================================================================

// A link counter as one value: the low word, then COUNT_HI, which the low
// word's read loaded
task automatic stat_read_link(int unsigned inst, int unsigned index, output longint unsigned value);
  bit [31:0] low, high;
  apb_read(inst, count_addr(index), low);
  apb_read(inst, RegCountHi, high);
  if (!count_is_traffic(index) && high != 0)
    tb_fail($sformatf("inst %0d COUNT_HI reads %h after 32-bit counter %0d", inst, high, index));
  if (high[31:16] != 0) tb_fail($sformatf("inst %0d COUNT_HI %h beyond bit 15", inst, high));
  value = {high[15:0], low};
endtask

typedef struct {
  longint unsigned low;
  longint unsigned high;
  string           reason;
} stat_bound_t;

function automatic stat_bound_t stat_exact(longint unsigned value);
  stat_bound_t b;
  b.low  = value;
  b.high = value;
  return b;
endfunction

function automatic stat_bound_t stat_range(longint unsigned low, longint unsigned high,
                                           string reason);
  stat_bound_t b;
  b.low    = low;
  b.high   = high;
  b.reason = reason;
  return b;
endfunction

task automatic stat_check_link(int unsigned inst, int unsigned index, stat_bound_t bound);
  longint unsigned value;
  stat_read_link(inst, index, value);
  $display("inst %0d COUNT[%0d] %0d, expected %0d to %0d%s", inst, index, value, bound.low,
           bound.high, bound.reason == "" ? "" : {" (", bound.reason, ")"});
  if (value < bound.low || value > bound.high)
    tb_fail($sformatf("inst %0d COUNT[%0d] %0d outside %0d to %0d", inst, index, value, bound.low,
                      bound.high));
endtask

// =============================================================================
// Channel statistics
// =============================================================================

// One channel counter through STAT_SEL, STAT_LO and STAT_HI. The cycle in
// which STAT_LO completed is returned with it.
task automatic stat_read_channel(int unsigned inst, int unsigned chan, int unsigned counter,
                                 bit clear_on_read, output longint unsigned value,
                                 output longint done_cycle);
  tb_apb_req sel, low, high;
  sel  = env.apb[inst].post(1, RegStatSel, stat_sel_value(chan, counter, clear_on_read));
  low  = env.apb[inst].post(0, RegStatLo);
  high = env.apb[inst].post(0, RegStatHi);
  apb_wait(high);
  if (sel.err || low.err || high.err)
    tb_fail($sformatf("inst %0d chan %0d counter %0d: PSLVERR %0d %0d %0d", inst, chan, counter,
                      sel.err, low.err, high.err));
  if (low.end_cycle - low.start_cycle < 5 || low.end_cycle - low.start_cycle > 6)
    tb_fail($sformatf("inst %0d STAT_LO read took %0d cycles, three or four wait states expected",
                      inst, low.end_cycle - low.start_cycle));
  value      = {high.rdata, low.rdata};
  done_cycle = low.end_cycle;
endtask

// A read compared with the beats of cycle P-6 and earlier, P being the cycle
// STAT_LO completed in
task automatic stat_check_channel(int unsigned inst, int unsigned chan, int unsigned counter,
                                  bit clear_on_read);
  longint unsigned value, expected;
  longint done_cycle;
  stat_read_channel(inst, chan, counter, clear_on_read, value, done_cycle);
  expected = stat_model.expected(inst, counter, chan, done_cycle - 6);
  if (value != expected)
    tb_fail($sformatf("inst %0d chan %0d counter %0d read in cycle %0d: %0d, model %0d", inst,
                      chan, counter, done_cycle, value, expected));
  if (clear_on_read) stat_model.clear(inst, counter, chan, done_cycle - 6);
endtask

// STAT_CLEAR of one channel or of all, effective for beats of cycle A-2 and
// earlier, A being the access cycle
task automatic stat_clear(int unsigned inst, int chan);
  tb_apb_req r;
  r = env.apb[inst].post(1, RegStatClear, chan < 0 ? StatClearAll : 32'(chan));
  apb_wait(r);
  if (r.err) tb_fail($sformatf("inst %0d STAT_CLEAR answered PSLVERR", inst));
  if (chan < 0) for (int c = 0; c < 256; c++) stat_model.clear_channel(inst, c, r.end_cycle - 2);
  else stat_model.clear_channel(inst, chan, r.end_cycle - 2);
endtask

// A COUNTER of 5 to 7, or one that the top lacks, answers PSLVERR and zero
// without wait states
task automatic stat_check_bad_counter(int unsigned inst, int unsigned counter);
  tb_apb_req sel, low;
  sel = env.apb[inst].post(1, RegStatSel, stat_sel_value(1, counter, 0));
  low = env.apb[inst].post(0, RegStatLo);
  apb_wait(low);
  if (sel.err || !low.err || low.rdata != 0 || low.end_cycle - low.start_cycle != 2)
    tb_fail($sformatf("inst %0d STAT_LO of COUNTER %0d: err %0d data %h in %0d cycles", inst,
                      counter, low.err, low.rdata, low.end_cycle - low.start_cycle));
endtask

// =============================================================================
// Readers
// =============================================================================

// Random reads, clear-on-read reads and clears while traffic runs, on the
// counters that each instance has
bit              stat_reader_stop;
bit              stat_reader_done;
longint unsigned stat_reads_checked;

task automatic stat_reader(int unsigned first_chan, int unsigned chans);
  int unsigned round = 0;
  stat_reader_done = 0;
  while (!stat_reader_stop) begin
    int unsigned inst = $urandom % 2;
    int unsigned chan = first_chan + $urandom % chans;
    int unsigned counter;
    round++;
    if (round % 40 == 0) stat_clear(inst, round % 400 == 0 ? -1 : int'(chan));
    else begin
      do counter = $urandom % StatCounterN; while (!stat_has_channel_counter(inst, counter));
      stat_check_channel(inst, chan, counter, ($urandom % 4) == 0);
      stat_reads_checked++;
    end
    cycles($urandom % 40);
  end
  stat_reader_done = 1;
endtask

// Every counter of every channel that the instance has, with no beat in flight
task automatic stat_check_instance(int unsigned inst);
  for (int c = 0; c < 256; c++)
    for (int k = 0; k < StatCounterN; k++)
      if (stat_has_channel_counter(inst, k)) begin
        stat_check_channel(inst, c, k, 0);
        stat_reads_checked++;
      end
endtask
