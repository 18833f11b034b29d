// =============================================================================
// mc_pack_queue.sv : packer input queue with three-record head view
// =============================================================================

module mc_pack_queue
  import mc_pkg::*;
#(
    parameter  mc_cfg_t     CFG      = CFG_A,
    parameter  type         rec_t    = mc_record_t,
    localparam int unsigned N        = CFG.channels,
    localparam int unsigned Depth    = CFG.pack_queue_depth,
    localparam int unsigned CountW   = $clog2(Depth + 1),
    localparam int unsigned RecBytes = RecHdrBytes + CellBytes,
    localparam int unsigned RecW     = RecBytes * 8,
    localparam int unsigned SizeW    = 6,
    localparam int unsigned Heads    = 3
) (
    input  logic                         clk,
    /* verilator lint_off SYNCASYNCNET */
    // Reset also disables the assertions
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         flush,
    input  logic [       1:0]            in_valid,
    input  rec_t [       1:0]            in_rec,
    input  logic [       1:0]            pop,
    output logic [ Heads-1:0]            head_valid,
    output logic [ Heads-1:0][ RecW-1:0] head_bytes,
    output logic [ Heads-1:0][SizeW-1:0] head_size,
    output logic [CountW-1:0]            count,
    output logic [     N-1:0]            chan_busy
);

  typedef logic [RecW-1:0] bytes_t;
  typedef logic [SizeW-1:0] size_t;

  // ===========================================================================
  // Incoming records, trimmed to their length
  // ===========================================================================

  bytes_t [1:0] in_bytes;
  size_t  [1:0] in_size;
  logic   [1:0] in_count;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      if (rec_is_release(in_rec[r].hdr)) in_size[r] = size_t'(RecHdrBytes);
      else in_size[r] = size_t'(in_rec[r].hdr.len_m1) + size_t'(RecHdrBytes + 1);
      for (int b = 0; b < int'(RecBytes); b++) begin
        if (b < int'(RecHdrBytes)) in_bytes[r][8*b+:8] = in_rec[r].hdr[8*b+:8];
        else if (b < int'(in_size[r])) in_bytes[r][8*b+:8] = in_rec[r].data[8*(b-RecHdrBytes)+:8];
        else in_bytes[r][8*b+:8] = 8'h00;
      end
    end
  end

  assign in_count = {1'b0, in_valid[0]} + {1'b0, in_valid[1]};

  // ===========================================================================
  // Stored records, entry 0 at the head
  // ===========================================================================

  bytes_t [ Depth-1:0] store_bytes;
  size_t  [ Depth-1:0] store_size;
  logic   [ Depth-1:0] store_valid;
  logic   [CountW-1:0] store_count;

  // Stored entries followed by the incoming records
  function automatic bytes_t pick_bytes(int unsigned index);
    if (index < int'(store_count)) pick_bytes = store_bytes[index];
    else if (index == int'(store_count)) pick_bytes = in_bytes[0];
    else pick_bytes = in_bytes[1];
  endfunction

  function automatic size_t pick_size(int unsigned index);
    if (index < int'(store_count)) pick_size = store_size[index];
    else if (index == int'(store_count)) pick_size = in_size[0];
    else pick_size = in_size[1];
  endfunction

  // ===========================================================================
  // Head view
  // ===========================================================================

  always_comb begin
    for (int h = 0; h < int'(Heads); h++) begin
      head_valid[h] = (h < int'(store_count) + int'(in_count));
      head_bytes[h] = (h < Depth) ? pick_bytes(h) : '0;
      head_size[h]  = (h < Depth) ? pick_size(h) : '0;
    end
  end

  assign count = store_count;

  // ===========================================================================
  // Shift and append
  // ===========================================================================

  logic [CountW:0] next_count;

  assign next_count = (CountW + 1)'(store_count) + (CountW + 1)'(in_count) - (CountW + 1)'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_count <= '0;
      store_valid <= '0;
    end else if (flush) begin
      store_count <= '0;
      store_valid <= '0;
    end else begin
      store_count <= CountW'(next_count);
      for (int e = 0; e < int'(Depth); e++) store_valid[e] <= (e < int'(next_count));
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(Depth); e++) begin
      store_bytes[e] <= pick_bytes(e + int'(pop));
      store_size[e]  <= pick_size(e + int'(pop));
    end
  end

  // ===========================================================================
  // Channels present
  // ===========================================================================

  mc_rec_hdr_t [Depth-1:0] store_hdr;

  always_comb begin
    chan_busy = '0;
    for (int e = 0; e < int'(Depth); e++) begin
      store_hdr[e] = store_bytes[e][RecHdrBytes*8-1:0];
      if (store_valid[e]) chan_busy[store_hdr[e].chan] = 1'b1;
    end
    for (int r = 0; r < 2; r++) begin
      if (in_valid[r]) chan_busy[in_rec[r].hdr.chan] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |-> next_count <= (CountW + 1)'(Depth));

  a_pop_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush |-> (CountW + 1)'(pop) <= (CountW + 1)'(store_count) + (CountW + 1)'(in_count));

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid != 2'b10);

endmodule
