// =============================================================================
// mc_txbuf_bank.sv : one staging bank with its free cells and headers
// =============================================================================

module mc_txbuf_bank
  import mc_pkg::*;
#(
    parameter  int unsigned DEPTH        = 128,
    parameter  type         cell_hdr_t   = logic,
    parameter  type         cell_flags_t = logic,
    localparam int unsigned IndexW       = $clog2(DEPTH),
    localparam int unsigned FreeW        = $clog2(DEPTH + 1)
) (
    input  logic                     clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Read of one cell, which frees it
    input  logic                     read_en,
    input  logic        [IndexW-1:0] read_index,
    output logic        [ CellW-1:0] rdata,
    output cell_flags_t              flags_rdata,
    // Write of the first or the second cell of the beat
    input  logic                     write_en,
    input  logic                     write_first,
    input  cell_hdr_t                first_hdr,
    input  logic        [ CellW-1:0] first_data,
    input  cell_hdr_t                second_hdr,
    input  logic        [ CellW-1:0] second_data,
    // Free cells
    output logic        [IndexW-1:0] free_head,
    output logic        [ FreeW-1:0] free_count,
    output logic                     nonempty
);

  localparam int unsigned LenByteLo = CellW - 8;

  logic        [IndexW-1:0] addr;
  cell_hdr_t                w_hdr;
  cell_flags_t              w_flags;
  logic        [ CellW-1:0] w_data;

  assign addr = read_en ? read_index : free_head;

  mc_txbuf_free #(
      .DEPTH(DEPTH)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (read_en),
      .push_index(read_index),
      .pop       (write_en),
      .head_index(free_head),
      .count     (free_count),
      .nonempty  (nonempty)
  );

  // A cell shorter than CellBytes keeps its length in its last data byte,
  // which is beyond the record
  assign w_hdr   = write_first ? first_hdr : second_hdr;
  assign w_data  = write_first ? first_data : second_data;
  assign w_flags = '{full: w_hdr.len_m1 == '1, cls: w_hdr.cls, eop: w_hdr.eop, sop: w_hdr.sop};

  mc_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(CellW)
  ) u_ram (
      .clk  (clk),
      .ce   (read_en || write_en),
      .we   (write_en),
      .addr (addr),
      .wdata((w_hdr.len_m1 == '1) ? w_data : {8'(w_hdr.len_m1), w_data[LenByteLo-1:0]}),
      .rdata(rdata)
  );

  mc_rf_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     ($bits(cell_flags_t)),
      .HOLD_WRITE(1'b1),
      .MACRO     (1'b1)
  ) u_hdr (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (write_en),
      .waddr(free_head),
      .wdata(w_flags),
      .re   (read_en),
      .raddr(read_index),
      .rdata(flags_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_bank_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_en && write_en));

endmodule
