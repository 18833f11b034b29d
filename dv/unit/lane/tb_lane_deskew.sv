// =============================================================================
// tb_lane_deskew.sv : deskew FIFO against a flop FIFO model
// =============================================================================

module tb_lane_deskew #(
    parameter mc_pkg::mc_cfg_t CFG = mc_pkg::CFG_A
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned seed,
    output logic        done
);

  localparam int Depth = 2 * CFG.deskew_words;
  localparam int Segments = 24;
  localparam int SegmentCycles = 800;

  typedef logic [65:0] entry_t;

  logic   clear;
  logic   push;
  entry_t push_entry;
  logic   full;
  logic   pop;
  logic   nonempty;
  entry_t head;

  mc_lane_rx_deskew #(
      .CFG    (CFG),
      .entry_t(entry_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (push),
      .push_entry(push_entry),
      .full      (full),
      .pop       (pop),
      .nonempty  (nonempty),
      .head      (head)
  );

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  entry_t model           [$];
  int     errors;
  int     pushed_full;
  int     pushed_full_pop;
  int     pushed_empty;
  int     cleared_full;
  int     reached_full;

  function automatic void fail(string msg);
    $display("ERROR t=%0t deskew: %s", $time, msg);
    errors++;
    if (errors > 10) $fatal(1, "deskew: too many errors");
  endfunction

  function automatic entry_t random_entry();
    return {2'($urandom), $urandom, $urandom};
  endfunction

  initial begin
    int push_pct;
    int pop_pct;
    done       = 1'b0;
    clear      = 1'b0;
    push       = 1'b0;
    pop        = 1'b0;
    push_entry = '0;
    errors     = 0;
    wait (rst_n);
    void'($urandom(seed + 7));

    // Each segment has its own push and pop rates, so that the level walks
    // between empty and full, and clear comes at random levels
    for (int s = 0; s < Segments; s++) begin
      push_pct = $urandom_range(10, 95);
      pop_pct  = $urandom_range(10, 95);
      if (s % 4 == 1) pop_pct = 0;
      if (s % 4 == 2) push_pct = 100;
      for (int i = 0; i < SegmentCycles; i++) begin
        @(negedge clk);
        if (nonempty != (model.size() != 0))
          fail($sformatf("nonempty %0d with %0d words", nonempty, model.size()));
        if (nonempty && model.size() != 0 && head != model[0]) fail("head word out of order");
        if (full != (model.size() == Depth))
          fail($sformatf("full %0d with %0d words", full, model.size()));
        reached_full += int'(model.size() == Depth);

        clear      = ($urandom_range(0, 599) == 0);
        push       = ($urandom_range(0, 99) < push_pct);
        push_entry = random_entry();
        pop        = nonempty && ($urandom_range(0, 99) < pop_pct);

        @(posedge clk);
        if (clear) begin
          cleared_full += int'(model.size() == Depth);
          model.delete();
        end else begin
          bit was_full;
          was_full = model.size() == Depth;
          pushed_full += int'(push && was_full);
          pushed_full_pop += int'(push && was_full && pop);
          pushed_empty += int'(push && model.size() == 0);
          if (pop) void'(model.pop_front());
          if (push && !was_full) model.push_back(push_entry);
        end
      end
    end

    $display("deskew: %0d cycles full, %0d pushes refused when full, %0d of them with a pop",
             reached_full, pushed_full, pushed_full_pop);
    $display("deskew: %0d pushes into an empty FIFO, %0d clears when full", pushed_empty,
             cleared_full);
    if (pushed_full == 0 || pushed_full_pop == 0 || pushed_empty == 0)
      fail("a boundary case was not reached");
    if (errors != 0) $fatal(1, "deskew: %0d errors", errors);
    done = 1'b1;
  end

endmodule
