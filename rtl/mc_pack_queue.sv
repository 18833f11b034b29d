// =============================================================================
// mc_pack_queue.sv : packer input queue with three-record head view
// =============================================================================

module mc_pack_queue
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG      = CFG_A,
    parameter  bit          BUSY     = 1'b1,
    localparam int unsigned N        = CFG.channels,
    localparam int unsigned Depth    = CFG.pack_queue_depth,
    localparam int unsigned CountW   = $clog2(Depth + 1),
    localparam int unsigned RecBytes = RecHdrBytes + CellBytes,
    localparam int unsigned RecW     = RecBytes * 8,
    localparam int unsigned SizeW    = 6,
    localparam int unsigned Heads    = 3,
    localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic                         clk,
    /* verilator lint_off SYNCASYNCNET */
    // Reset also disables the assertions
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         flush,
    input  logic [       1:0]            in_valid,
    input  logic [       1:0][ RecW-1:0] in_bytes,
    input  logic [       1:0][SizeW-1:0] in_size,
    input  logic [       1:0]            pop,
    output logic [ Heads-1:0]            head_valid,
    output logic [ Heads-1:0][ RecW-1:0] head_bytes,
    output logic [ Heads-1:0][SizeW-1:0] head_size,
    output logic [CountW-1:0]            count,
    output logic [     N-1:0]            chan_busy
);

  typedef logic [RecW-1:0] bytes_t;
  typedef logic [SizeW-1:0] size_t;

  typedef struct packed {
    size_t  size;
    bytes_t bytes;
  } entry_t;

  // Even and odd entries take separate write data
  if (Depth % 2 != 0) begin : g_depth_check
    $error("mc_pack_queue: pack_queue_depth must be even");
  end

  // ===========================================================================
  // Incoming records
  // ===========================================================================

  entry_t [1:0] in_entry;
  logic   [1:0] in_count;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      in_entry[r].bytes = in_bytes[r];
      in_entry[r].size  = in_size[r];
    end
  end

  assign in_count = {1'b0, in_valid[0]} + {1'b0, in_valid[1]};

  // ===========================================================================
  // Pointers and count
  // ===========================================================================

  // Entries stay where they were written. The head and tail pointers are
  // one-hot rings, so that head + h and tail + 1 are plain rotations.
  logic [ Depth-1:0] head;
  logic [ Depth-1:0] tail;
  logic [CountW-1:0] store_count;
  logic [CountW-1:0] next_count;

  function automatic logic [Depth-1:0] rotate(logic [Depth-1:0] ring, int unsigned step);
    rotate = ring;
    for (int unsigned i = 0; i < step; i++) rotate = {rotate[Depth-2:0], rotate[Depth-1]};
  endfunction

  assign next_count = store_count + CountW'(in_count) - CountW'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head        <= Depth'(1);
      tail        <= Depth'(1);
      store_count <= '0;
    end else if (flush) begin
      head        <= Depth'(1);
      tail        <= Depth'(1);
      store_count <= '0;
    end else begin
      case (pop)
        2'd1:    head <= rotate(head, 1);
        2'd2:    head <= rotate(head, 2);
        default: head <= head;
      endcase
      case (in_count)
        2'd1:    tail <= rotate(tail, 1);
        2'd2:    tail <= rotate(tail, 2);
        default: tail <= tail;
      endcase
      store_count <= next_count;
    end
  end

  assign count = store_count;

  // ===========================================================================
  // Entry writes
  // ===========================================================================

  // rec_in[0] goes to the tail and rec_in[1] to the entry after it, so one
  // record lands in an even entry and the other in an odd one. A record that
  // is popped in the cycle it arrives is still written, behind the new head.
  logic               tail_odd;
  entry_t             even_entry;
  entry_t             odd_entry;
  logic   [Depth-1:0] store_we;
  entry_t [Depth-1:0] store;

  always_comb begin
    tail_odd = 1'b0;
    for (int e = 1; e < int'(Depth); e += 2) tail_odd |= tail[e];
  end

  assign even_entry = tail_odd ? in_entry[1] : in_entry[0];
  assign odd_entry  = tail_odd ? in_entry[0] : in_entry[1];
  assign store_we   = ({Depth{in_valid[0]}} & tail) | ({Depth{in_valid[1]}} & rotate(tail, 1));

  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(Depth); e += 2) begin
      if (store_we[e]) store[e] <= even_entry;
      if (store_we[e+1]) store[e+1] <= odd_entry;
    end
  end

  // ===========================================================================
  // Entry valid bits
  // ===========================================================================

  logic [Depth-1:0] store_valid;
  logic [Depth-1:0] pop_hit;

  assign pop_hit = ({Depth{pop != 2'd0}} & head) | ({Depth{pop == 2'd2}} & rotate(head, 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_valid <= '0;
    else if (flush) store_valid <= '0;
    else store_valid <= (store_valid | store_we) & ~pop_hit;
  end

  // ===========================================================================
  // Head view
  // ===========================================================================

  // Each head is an AND-OR over the stored entries and the two arriving
  // records, with one-hot selects taken from registers only. The entry at
  // head + h is valid exactly when h is below the stored count.
  logic [Heads-1:0][Depth-1:0] store_pick;
  logic [Heads-1:0]            first_pick;
  logic [Heads-1:0]            second_pick;

  always_comb begin
    for (int h = 0; h < int'(Heads); h++) begin
      store_pick[h]  = rotate(head, h) & store_valid;
      first_pick[h]  = (int'(store_count) == h);
      second_pick[h] = (int'(store_count) + 1 == h);
    end
  end

  always_comb begin
    for (int h = 0; h < int'(Heads); h++) begin
      entry_t view;
      view = '0;
      for (int e = 0; e < int'(Depth); e++) view |= {$bits(entry_t) {store_pick[h][e]}} & store[e];
      view |= {$bits(entry_t) {first_pick[h]}} & in_entry[0];
      view |= {$bits(entry_t) {second_pick[h]}} & in_entry[1];
      head_valid[h] = (h < int'(store_count) + int'(in_count));
      head_bytes[h] = view.bytes;
      head_size[h]  = view.size;
    end
  end

  // ===========================================================================
  // Channels present
  // ===========================================================================

  if (BUSY) begin : g_busy

    mc_rec_hdr_t [Depth-1:0] store_hdr;
    mc_rec_hdr_t [      1:0] in_hdr;

    always_comb begin
      chan_busy = '0;
      for (int e = 0; e < int'(Depth); e++) begin
        store_hdr[e] = store[e].bytes[RecHdrBytes*8-1:0];
        if (store_valid[e]) chan_busy[store_hdr[e].chan[ChanIdxW-1:0]] = 1'b1;
      end
      for (int r = 0; r < 2; r++) begin
        in_hdr[r] = in_bytes[r][RecHdrBytes*8-1:0];
        if (in_valid[r]) chan_busy[in_hdr[r].chan[ChanIdxW-1:0]] = 1'b1;
      end
    end

  end else begin : g_no_busy

    assign chan_busy = '0;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Arriving records need free entries even when the head is popped in the
  // same cycle, because they are written before the pop frees anything.
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush |-> (CountW + 1)'(store_count) + (CountW + 1)'(in_count) <= (CountW + 1)'(Depth));

  a_pop_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush |-> (CountW + 1)'(pop) <= (CountW + 1)'(store_count) + (CountW + 1)'(in_count));

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid != 2'b10);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      store_valid
  ) == int'(store_count));

  a_rings_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(head) && $onehot(tail));

  a_tail_offset :
  assert property (@(posedge clk) disable iff (!rst_n) rotate(
      head, int'(store_count) % Depth
  ) == tail);

endmodule
