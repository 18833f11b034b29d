// =============================================================================
// mc_lane_rx_deskew.sv : deskew FIFO of one receive lane
// =============================================================================

module mc_lane_rx_deskew
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type entry_t = logic
) (
    input logic clk,
    // The assertions' disable iff reads as a synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic   clear,
    input  logic   push,
    input  entry_t push_entry,
    output logic   full,
    input  logic   pop,
    output logic   nonempty,
    output entry_t head
);

  localparam int unsigned Depth = 2 * CFG.deskew_words;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned CountW = AddrW + 1;
  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned HeadDepth = 2;
  localparam int unsigned HeadW = $clog2(HeadDepth + 1);

  // Two flop entries in front of the file keep its registered read off the
  // column path. While the file holds words the head and the read in flight
  // hold two, so the head is never empty while the FIFO is not.

  logic   [CountW-1:0] count;
  logic                take;

  entry_t              slot       [HeadDepth];
  logic                slot_first;
  logic   [ HeadW-1:0] slot_count;
  logic   [ HeadW-1:0] level;
  logic                direct;

  logic   [CountW-1:0] file_count;
  logic   [ AddrW-1:0] file_waddr;
  logic   [ AddrW-1:0] file_raddr;
  logic                file_we;
  logic                file_re;
  logic                pending;
  logic   [EntryW-1:0] file_rdata;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  assign full     = count == CountW'(Depth);
  assign take     = push && !full && !clear;
  assign nonempty = slot_count != '0;
  assign head     = slot[slot_first];

  // Head entries after this cycle's pop and the landing of a pending read
  assign level    = slot_count - HeadW'(pop) + HeadW'(pending);

  assign direct   = take && (file_count == '0) && (level < HeadW'(HeadDepth));
  assign file_we  = take && !direct;
  assign file_re  = (file_count != '0) && (level < HeadW'(HeadDepth)) && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count      <= '0;
      slot_first <= 1'b0;
      slot_count <= '0;
      file_count <= '0;
      file_waddr <= '0;
      file_raddr <= '0;
      pending    <= 1'b0;
    end else if (clear) begin
      count      <= '0;
      slot_first <= 1'b0;
      slot_count <= '0;
      file_count <= '0;
      file_waddr <= '0;
      file_raddr <= '0;
      pending    <= 1'b0;
    end else begin
      count      <= count + CountW'(take) - CountW'(pop);
      slot_first <= slot_first ^ pop;
      slot_count <= level + HeadW'(direct);
      file_count <= file_count + CountW'(file_we) - CountW'(file_re);
      file_waddr <= file_waddr + AddrW'(file_we);
      file_raddr <= file_raddr + AddrW'(file_re);
      pending    <= file_re;
    end
  end

  // ===========================================================================
  // Head entries
  // ===========================================================================

  // A landing read goes behind the entries held, and a direct word behind
  // that. Both can arrive in one cycle when the file has just drained.
  logic land_slot;
  logic direct_slot;

  assign land_slot   = slot_first ^ slot_count[0];
  assign direct_slot = land_slot ^ pending;

  always_ff @(posedge clk) begin
    for (int i = 0; i < HeadDepth; i++) begin
      if (pending && land_slot == 1'(i)) slot[i] <= entry_t'(file_rdata);
      else if (direct && direct_slot == 1'(i)) slot[i] <= push_entry;
    end
  end

  // ===========================================================================
  // Register file
  // ===========================================================================

  // The file takes the held write, so a word written in one cycle can be read
  // in the next, and it is counted in file_count from then on.
  mc_rf_1r1w #(
      .DEPTH     (Depth),
      .WIDTH     (EntryW),
      .HOLD_WRITE(1'b1),
      .MACRO     (1'b1)
  ) u_file (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (file_we),
      .waddr(file_waddr),
      .wdata(push_entry),
      .re   (file_re),
      .raddr(file_raddr),
      .rdata(file_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> nonempty);

  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (count != '0) |-> nonempty);

  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) == 32'(slot_count) + 32'(pending) + 32'(file_count));

  a_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slot_count) + 32'(pending) <= HeadDepth);

  a_file_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(file_count) < Depth);

endmodule
