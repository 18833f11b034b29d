// =============================================================================
// mc_txbuf_link.sv : cell links of the staging buffer, one register file set
//                    per data bank
// =============================================================================

// Each cell X of a channel list has two links, next1(X) to the cell after it
// and next2(X) to the cell after that, and a class bit. They are held beside
// the data bank of X in three register files, so that every file takes at
// most one write per bank in a cycle:
//
//   cls   the class of X, written when X is allocated
//   near  next1(X) and its class, written when a cell is appended behind X
//         (X is the tail), or at allocation when X is the first of two cells
//         written together
//   far   next2(X), written when X is the cell before the tail and cells are
//         appended, or when X is the tail and two cells are appended
//
// In one cycle the cls writes go to the banks of the two new cells, which
// differ. The near writes go to the tail's bank and to the first new cell's
// bank, which also differ, because the allocator keeps the first cell of a
// two-cell append out of the tail's bank. The far writes go to the banks of
// the tail and of the cell before it, which differ, because a two-cell
// append behind two cells of one bank is split into two appends. Both rules
// are checked below.
//
// The read names one cell. Its links and class are on the outputs in the
// next cycle, and a read of a link written in the same cycle returns the old
// word. The staging buffer reads only links written in earlier cycles.

module mc_txbuf_link #(
    parameter  int unsigned CELLS  = 1024,
    parameter  int unsigned BANKS  = 8,
    localparam int unsigned Depth  = CELLS / BANKS,
    localparam int unsigned BankW  = $clog2(BANKS),
    localparam int unsigned IndexW = $clog2(Depth),
    localparam int unsigned AddrW  = BankW + IndexW
) (
    input  logic              clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Read of the links of one cell
    input  logic              rd_en,
    input  logic [ AddrW-1:0] rd_addr,
    output logic [ AddrW-1:0] next1,
    output logic              next1_cls,
    output logic [ AddrW-1:0] next2,
    output logic              self_cls,
    // Append of one or two cells behind the tail
    input  logic [       1:0] append,
    input  logic [ AddrW-1:0] new0,
    input  logic [ AddrW-1:0] new1,
    // Banks of the new cells, and the cell each bank hands out next
    input  logic [ BANKS-1:0] new0_hot,
    input  logic [ BANKS-1:0] new1_hot,
    input  logic [IndexW-1:0] free_index[BANKS],
    input  logic              cls,
    input  logic              link_tail,
    input  logic [ AddrW-1:0] tail,
    input  logic              link_prev,
    input  logic [ AddrW-1:0] tail_prev
);

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    addr_t next1;
    logic  next1_cls;
  } near_t;

  localparam int unsigned NearW = $bits(near_t);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(addr_t addr);
    return addr[AddrW-1:IndexW];
  endfunction

  function automatic index_t index_of(addr_t addr);
    return addr[IndexW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bank_t encode(logic [BANKS-1:0] hot);
    bank_t idx;
    idx = '0;
    for (int b = 0; b < BANKS; b++) if (hot[b]) idx = idx | bank_t'(b);
    return idx;
  endfunction

  // ===========================================================================
  // Register files per bank
  // ===========================================================================

  logic  [BANKS-1:0] rd_cls;
  near_t             rd_near   [BANKS];
  addr_t             rd_far    [BANKS];
  bank_t             rd_bank_q;
  logic              pair;

  assign pair = append == 2'd2;

  always_ff @(posedge clk) begin
    if (rd_en) rd_bank_q <= bank_of(rd_addr);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic   at_new0;
    logic   at_new1;
    logic   at_tail;
    logic   at_prev;
    logic   cls_we;
    index_t cls_waddr;
    logic   near_we;
    index_t near_waddr;
    near_t  near_wdata;
    logic   far_we;
    index_t far_waddr;
    addr_t  far_wdata;

    assign at_new0    = new0_hot[b];
    assign at_new1    = new1_hot[b];
    assign at_tail    = link_tail && bank_of(tail) == bank_t'(b);
    assign at_prev    = link_prev && bank_of(tail_prev) == bank_t'(b);

    assign cls_we     = at_new0 || at_new1;
    assign cls_waddr  = free_index[b];

    assign near_we    = at_tail || (pair && at_new0);
    assign near_waddr = at_tail ? index_of(tail) : free_index[b];
    assign near_wdata = '{next1: at_tail ? new0 : new1, next1_cls: cls};

    assign far_we     = at_prev || (pair && at_tail);
    assign far_waddr  = at_prev ? index_of(tail_prev) : index_of(tail);
    assign far_wdata  = at_prev ? new0 : new1;

    mc_rf_1r1w #(
        .DEPTH     (Depth),
        .WIDTH     (1),
        .HOLD_WRITE(1'b1),
        .MACRO     (1'b1)
    ) u_cls (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (cls_we),
        .waddr(cls_waddr),
        .wdata(cls),
        .re   (rd_en),
        .raddr(index_of(rd_addr)),
        .rdata(rd_cls[b])
    );

    mc_rf_1r1w #(
        .DEPTH     (Depth),
        .WIDTH     (NearW),
        .HOLD_WRITE(1'b1),
        .MACRO     (1'b1)
    ) u_near (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (near_we),
        .waddr(near_waddr),
        .wdata(near_wdata),
        .re   (rd_en),
        .raddr(index_of(rd_addr)),
        .rdata(rd_near[b])
    );

    mc_rf_1r1w #(
        .DEPTH     (Depth),
        .WIDTH     (AddrW),
        .HOLD_WRITE(1'b1),
        .MACRO     (1'b1)
    ) u_far (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (far_we),
        .waddr(far_waddr),
        .wdata(far_wdata),
        .re   (rd_en),
        .raddr(index_of(rd_addr)),
        .rdata(rd_far[b])
    );
  end

  // ===========================================================================
  // Read data of the bank named by the last read
  // ===========================================================================

  near_t near_q;

  assign near_q    = rd_near[rd_bank_q];
  assign next1     = near_q.next1;
  assign next1_cls = near_q.next1_cls;
  assign next2     = rd_far[rd_bank_q];
  assign self_cls  = rd_cls[rd_bank_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_near_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) link_tail && pair |-> bank_of(
      tail
  ) != bank_of(
      new0
  ));

  a_far_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) link_tail && link_prev && pair |-> bank_of(
      tail
  ) != bank_of(
      tail_prev
  ));

  a_cls_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) pair |-> bank_of(new0) != bank_of(new1));

  a_new_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    (new0_hot != '0) == (append != 2'd0) && (new1_hot != '0) == pair &&
        (append == 2'd0 || new0 == {bank_t'(encode(
      new0_hot
  )), free_index[bank_of(
      new0
  )]}) && (!pair || new1 == {bank_t'(encode(
      new1_hot
  )), free_index[bank_of(
      new1
  )]}));

  a_link_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_tail && link_prev |-> tail != tail_prev);

endmodule
