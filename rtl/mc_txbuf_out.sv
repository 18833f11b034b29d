// =============================================================================
// mc_txbuf_out.sv : staged record read and record output register
// =============================================================================

module mc_txbuf_out
  import mc_pkg::*;
#(
    parameter  int unsigned Banks        = 8,
    parameter  type         grant_t      = mc_grant_t,
    parameter  type         rec_pair_t   = mc_rec_pair_t,
    parameter  type         cell_hdr_t   = logic,
    parameter  type         cell_flags_t = logic,
    localparam int unsigned BankW        = $clog2(Banks)
) (
    input  logic                     clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the initialization pulse is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mc_link_ctl_t             link,
    /* verilator lint_on UNUSEDSIGNAL */
    // Grant of this cycle and the banks it reads
    input  logic                     grant_valid,
    input  grant_t                   grant,
    input  logic         [BankW-1:0] read_bank0,
    input  logic         [BankW-1:0] read_bank1,
    input  logic         [CellW-1:0] ram_rdata  [Banks],
    input  cell_flags_t              flags_rdata[Banks],
    // Bypass of the beat in the input register
    input  logic                     bypass_take,
    input  mc_chan_t                 ac,
    input  logic         [      1:0] cells_left,
    input  logic                     beat_cls,
    input  cell_hdr_t                first_hdr,
    input  logic         [CellW-1:0] first_data,
    input  cell_hdr_t                hdr_hi,
    input  logic         [CellW-1:0] data_hi,
    output rec_pair_t                rec_out
);

  localparam int unsigned CellLenW = $clog2(CellBytes);
  localparam int unsigned LenByteLo = CellW - 8;

  typedef logic [BankW-1:0] bank_t;

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  logic                       rd_valid;
  logic                       rd_release;
  logic                       rd_two;
  logic                       rd_lat;
  mc_chan_t                   rd_chan;
  logic        [CellLenW-1:0] rd_rel_m1;
  bank_t                      rd_bank0;
  bank_t                      rd_bank1;
  logic                       out_lat;
  logic        [         1:0] out_valid;
  mc_record_t  [         1:0] out_rec;
  cell_hdr_t                  rd_hdr0;
  cell_hdr_t                  rd_hdr1;
  cell_flags_t                rd_flags0;
  cell_flags_t                rd_flags1;
  logic        [CellLenW-1:0] rd_len0;
  logic        [CellLenW-1:0] rd_len1;
  logic        [   Banks-1:0] data0_sel;
  logic        [   Banks-1:0] data1_sel;
  logic                       data_bypass;
  logic                       data1_hold;
  logic                       rd_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid   <= 1'b0;
      rd_release <= 1'b0;
      rd_two     <= 1'b0;
      rd_lat     <= 1'b0;
      rd_chan    <= '0;
      rd_rel_m1  <= '0;
      rd_bank0   <= '0;
      rd_bank1   <= '0;
    end else begin
      rd_valid   <= grant_valid && !link.init;
      rd_release <= grant.rel;
      rd_two     <= grant.two;
      rd_lat     <= grant.lat;
      rd_chan    <= grant.chan;
      rd_rel_m1  <= grant.rel_m1;
      rd_bank0   <= read_bank0;
      rd_bank1   <= read_bank1;
    end
  end

  // Data selects of the output register, one per bank and one for the bypass
  assign rd_take = grant_valid && !link.init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data0_sel   <= '0;
      data1_sel   <= '0;
      data_bypass <= 1'b1;
      data1_hold  <= 1'b0;
    end else begin
      for (int b = 0; b < int'(Banks); b++) begin
        data0_sel[b] <= rd_take && !grant.rel && read_bank0 == bank_t'(b);
        data1_sel[b] <= rd_take && !grant.rel && read_bank1 == bank_t'(b);
      end
      data_bypass <= !rd_take;
      data1_hold  <= rd_take && grant.rel;
    end
  end

  assign rd_flags0 = flags_rdata[rd_bank0];
  assign rd_flags1 = flags_rdata[rd_bank1];
  assign rd_len0 = ram_rdata[rd_bank0][LenByteLo+:CellLenW];
  assign rd_len1 = ram_rdata[rd_bank1][LenByteLo+:CellLenW];
  assign rd_hdr0 = '{
          len_m1: rd_flags0.full ? '1 : rd_len0,
          cls: rd_flags0.cls,
          eop: rd_flags0.eop,
          sop: rd_flags0.sop
      };
  assign rd_hdr1 = '{
          len_m1: rd_flags1.full ? '1 : rd_len1,
          cls: rd_flags1.cls,
          eop: rd_flags1.eop,
          sop: rd_flags1.sop
      };

  // ===========================================================================
  // Record output
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
      out_lat   <= 1'b0;
    end else if (rd_valid && !link.init) begin
      out_valid <= (rd_two && !rd_release) ? 2'b11 : 2'b01;
      out_lat   <= rd_lat;
    end else if (bypass_take) begin
      out_valid <= (cells_left == 2'd2) ? 2'b11 : 2'b01;
      out_lat   <= beat_cls;
    end else begin
      out_valid <= '0;
    end
  end

  // The data is an AND-OR over the registered selects, so no bank number is
  // decoded behind the RAM read. A release selects nothing for the first
  // record and holds the second.
  logic [CellW-1:0] data0_next;
  logic [CellW-1:0] data1_next;

  always_comb begin
    data0_next = first_data & {CellW{data_bypass}};
    data1_next = (data_hi & {CellW{data_bypass}}) | (out_rec[1].data & {CellW{data1_hold}});
    for (int b = 0; b < int'(Banks); b++) begin
      data0_next = data0_next | (ram_rdata[b] & {CellW{data0_sel[b]}});
      data1_next = data1_next | (ram_rdata[b] & {CellW{data1_sel[b]}});
    end
  end

  always_ff @(posedge clk) begin
    out_rec[0].data <= data0_next;
    out_rec[1].data <= data1_next;
    if (rd_valid && rd_release) begin
      out_rec[0].hdr <= '{chan: rd_chan, len_m1: rd_rel_m1, cls: 1'b0, eop: 1'b0, sop: 1'b1};
    end else if (rd_valid) begin
      out_rec[0].hdr <= '{
          chan: rd_chan,
          len_m1: rd_hdr0.len_m1,
          cls: rd_hdr0.cls,
          eop: rd_hdr0.eop,
          sop: rd_hdr0.sop
      };
      out_rec[1].hdr <= '{
          chan: rd_chan,
          len_m1: rd_hdr1.len_m1,
          cls: rd_hdr1.cls,
          eop: rd_hdr1.eop,
          sop: rd_hdr1.sop
      };
    end else begin
      out_rec[0].hdr <= '{
          chan: ac,
          len_m1: first_hdr.len_m1,
          cls: first_hdr.cls,
          eop: first_hdr.eop,
          sop: first_hdr.sop
      };
      out_rec[1].hdr <= '{
          chan: ac,
          len_m1: hdr_hi.len_m1,
          cls: hdr_hi.cls,
          eop: hdr_hi.eop,
          sop: hdr_hi.sop
      };
    end
  end

  always_comb begin
    rec_out       = '0;
    rec_out.lat   = out_lat;
    rec_out.valid = out_valid;
    rec_out.rec   = out_rec;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_out_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_valid && bypass_take));

  a_data_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    data0_sel == ((rd_valid && !rd_release) ? Banks'(1) << rd_bank0 : '0) &&
        data1_sel == ((rd_valid && !rd_release) ? Banks'(1) << rd_bank1 : '0) &&
        data_bypass == !rd_valid && data1_hold == (rd_valid && rd_release));

endmodule
