// =============================================================================
// tb_train_wire.sv : one-way lane model for the bring-up test
// =============================================================================

module tb_train_wire
  import mc_pkg::*;
#(
    parameter int unsigned DIR     = 0,
    parameter int unsigned SKEW    = 16,
    parameter bit          REVERSE = 0
) (
    input logic        clk,
    input int unsigned seed,

    input  logic [Lanes*LaneW-1:0] tx_data,
    input  logic                   tx_valid,
    output logic                   tx_ready,

    output logic [Lanes*LaneW-1:0] rx_data,
    output logic [      Lanes-1:0] rx_valid,
    output logic [      Lanes-1:0] rx_lock,

    input  int unsigned             extra_delay,  // cycles added to every lane
    input  logic        [Lanes-1:0] dead,         // transmit lanes without lock
    input  logic                    drop_exch,    // discard exchange words
    input  logic                    seen_exch,    // set seen in exchange words
    input  logic                    bad_marker,   // damage markers on transmit lane 0
    output int unsigned             exch_seen,    // exchange columns sent
    output int unsigned             exch_dropped
);

  localparam int unsigned BaseDelay = 20;

  typedef logic [Lanes-1:0][LaneW-1:0] column_t;

  typedef struct {
    logic [63:0] word;
    longint      due;
  } item_t;

  item_t       lane_q[Lanes] [$];
  int unsigned perm  [Lanes];
  int unsigned delay [Lanes];
  longint      cycle;

  // Exchange word: training pattern with message kind 1 in bits 29:28
  function automatic bit is_exch(logic [63:0] word);
    return word[3:0] == 4'hF && word[15:4] == 12'hA5C && word[29:28] == 2'd1;
  endfunction

  initial begin
    int unsigned order[Lanes];
    cycle        = 0;
    exch_seen    = 0;
    exch_dropped = 0;
    #1;
    void'($urandom(seed * 13 + DIR));
    for (int p = 0; p < Lanes; p++) order[p] = REVERSE ? Lanes - 1 - p : p;
    if (!REVERSE) begin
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
      perm[p]  = order[p];
      delay[p] = BaseDelay + $urandom % (SKEW + 1);
    end
    delay[$urandom%Lanes] = BaseDelay + SKEW;
    $display("wire %0d: lane map %p delays %p", DIR, perm, delay);
  end

  always @(posedge clk) begin
    column_t             words;
    column_t             out_words;
    logic    [Lanes-1:0] out_valid;
    cycle <= cycle + 1;
    words = tx_data;

    if (tx_valid && tx_ready) begin
      bit exch;
      exch = 0;
      for (int p = 0; p < Lanes; p++) exch |= is_exch(words[p]);
      if (exch) exch_seen++;
      if (exch && drop_exch) exch_dropped++;
      for (int p = 0; p < Lanes; p++) begin
        // A dropped word still occupies its slot, as a word with a bad check
        logic [63:0] word;
        word = words[p];
        if (seen_exch && is_exch(word)) begin
          word[tb_lane_fmt::TbSeenBit] = 1'b1;
          word = tb_lane_fmt::tb_seal(word[55:0]);
        end
        if (exch && drop_exch) word[60] = ~word[60];
        if (bad_marker && p == 0 && word == tb_lane_fmt::tb_marker(0)) word[40] = ~word[40];
        lane_q[perm[p]].push_back('{word: word, due: cycle + longint'(delay[p] + extra_delay)});
      end
    end

    out_valid = '0;
    out_words = '0;
    for (int r = 0; r < Lanes; r++) begin
      if ($urandom % 100 >= 3 && lane_q[r].size() != 0 && lane_q[r][0].due <= cycle) begin
        item_t item;
        item         = lane_q[r].pop_front();
        out_valid[r] = 1'b1;
        out_words[r] = item.word;
      end else begin
        out_words[r] = {$urandom, $urandom};
      end
    end
    rx_valid <= out_valid;
    rx_data  <= out_words;
    for (int p = 0; p < Lanes; p++) rx_lock[perm[p]] <= !dead[p];
    tx_ready <= ($urandom % 100 >= 5);
  end

endmodule
