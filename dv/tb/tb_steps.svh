// =============================================================================
// tb_steps.svh : cycle, APB and counter steps of both testbenches
// =============================================================================

task automatic cycles(int unsigned n);
  repeat (n) @(negedge clk);
endtask

function automatic void model_progress();
  env.model.last_progress = tb_cycle;
endfunction

// Waits until every packet is delivered
task automatic drain(int unsigned timeout);
  longint start = tb_cycle;
  model_progress();
  while (env.busy()) begin
    if (tb_cycle - start > timeout) begin
      env.model.report();
      report_wires();
      tb_fail($sformatf("traffic not drained after %0d cycles", timeout));
    end
    cycles(64);
  end
endtask

// =============================================================================
// Register access
// =============================================================================

task automatic apb_wait(tb_apb_req r);
  while (!r.done) @(negedge clk);
endtask

task automatic apb_read(int unsigned inst, bit [11:0] addr, output bit [31:0] data);
  tb_apb_req r = env.apb[inst].post(0, addr);
  apb_wait(r);
  if (r.err) tb_fail($sformatf("inst %0d APB read of %h answered PSLVERR", inst, addr));
  data = r.rdata;
endtask

task automatic apb_write(int unsigned inst, bit [11:0] addr, bit [31:0] data);
  tb_apb_req r = env.apb[inst].post(1, addr, data);
  apb_wait(r);
  if (r.err) tb_fail($sformatf("inst %0d APB write of %h to %h answered PSLVERR", inst, data, addr));
endtask

// STATE and the widths of both directions
task automatic read_status(int unsigned inst, output int unsigned state,
                           output int unsigned tx_width, output int unsigned rx_width);
  bit [31:0] status;
  apb_read(inst, RegStatus, status);
  state    = status[2:0];
  tx_width = status[5:4];
  rx_width = status[7:6];
endtask

// Both cores released from reset with two reads queued on each, so that the
// first has its setup phase in the first cycle after rst_n rises
task automatic release_and_read(bit [11:0] first_addr[2], bit [31:0] first_value[2],
                                bit [11:0] second_addr[2], bit [31:0] second_value[2]);
  tb_apb_req first[2], second[2];
  for (int i = 0; i < 2; i++) begin
    env.rst_n[i] = 1;
    first[i]  = env.apb[i].post(0, first_addr[i]);
    second[i] = env.apb[i].post(0, second_addr[i]);
  end
  cycles(1);
  for (int i = 0; i < 2; i++)
    if (!env.apb[i].psel || env.apb[i].penable || !rst_n[i])
      tb_fail($sformatf("inst %0d: read not in its setup phase in the first cycle after reset", i));
  for (int i = 0; i < 2; i++) begin
    apb_wait(second[i]);
    $display("inst %0d: read of %h after reset returned %h in %0d cycles", i, first_addr[i],
             first[i].rdata, first[i].end_cycle - first[i].start_cycle);
    if (first[i].err || first[i].rdata != first_value[i])
      tb_fail($sformatf("inst %0d: first read of %h after reset returned %h err %0d, expected %h", i,
                        first_addr[i], first[i].rdata, first[i].err, first_value[i]));
    if (second[i].err || second[i].rdata != second_value[i])
      tb_fail($sformatf("inst %0d: read of %h after reset returned %h err %0d, expected %h", i,
                        second_addr[i], second[i].rdata, second[i].err, second_value[i]));
  end
endtask

// =============================================================================
// Link counters
// =============================================================================

task automatic read_count(int unsigned inst, int unsigned event_index, output bit [31:0] data);
  apb_read(inst, count_addr(event_index), data);
endtask

task automatic check_count(int unsigned inst, int unsigned event_index, bit [31:0] expected,
                           string what);
  bit [31:0] value;
  read_count(inst, event_index, value);
  if (value != expected)
    tb_fail($sformatf("inst %0d %s count %0d, expected %0d", inst, what, value, expected));
endtask

task automatic check_count_min(int unsigned inst, int unsigned event_index, bit [31:0] minimum,
                               string what);
  bit [31:0] value;
  read_count(inst, event_index, value);
  if (value < minimum)
    tb_fail($sformatf("inst %0d %s count %0d, expected at least %0d", inst, what, value, minimum));
endtask

// =============================================================================
// Measured figures
// =============================================================================

function automatic void measure(string name, real value, string unit, real target, bit at_most);
  $display("MEASURE %s %0.1f %s target %0.1f", name, value, unit, target);
  if (at_most ? value > target : value < target)
    tb_fail($sformatf("%s %0.1f %s misses the target %0.1f", name, value, unit, target));
endfunction
