// =============================================================================
// mc_rxbuf_link.sv : receive beat descriptor links and tail pointers
// =============================================================================

module mc_rxbuf_link
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned Cells = CFG.rx_cells,
    localparam int unsigned PtrW = $clog2(Cells),
    localparam int unsigned BeatDescW = 2 * PtrW + 10,
    localparam int unsigned BeatSrcs = 5,
    localparam int unsigned BeatSrcW = $clog2(BeatSrcs)
) (
    input  logic                                    clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     [          1:0]                beat_done,
    input  mc_chan_t [          1:0]                beat_chan,
    input  logic     [          1:0][BeatDescW-1:0] beat_new,
    input  mc_chan_t [ BeatSrcs-1:0]                src_chan,
    input  logic     [          1:0][ BeatSrcW-1:0] beat_src,
    input  logic     [          1:0]                head_direct,
    output logic     [          1:0][     PtrW-1:0] link_waddr,
    input  logic                                    link_re,
    input  logic     [     PtrW-1:0]                link_raddr,
    output logic     [BeatDescW-1:0]                link_rdata,
    output logic     [     PtrW-1:0]                close_tail
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [PtrW-1:0] ptr_t;

  // Same layout as the descriptor built in mc_rxbuf_place
  typedef struct packed {
    ptr_t       cell_a;
    ptr_t       cell_b;
    logic       two;
    logic [4:0] len_m1;
    logic       last;
    logic       aborted;
    logic       marker;
    logic       cls;
  } beat_t;

  beat_t [1:0] written;

  assign written[0] = beat_t'(beat_new[0]);
  assign written[1] = beat_t'(beat_new[1]);

  // ===========================================================================
  // Tail pointers
  // ===========================================================================

  // First cell of each channel's last beat, one decoded enable per slot
  ptr_t              tail_q  [N];
  logic [1:0][N-1:0] tail_en;

  mc_onehot #(
      .W      (ChanW),
      .Outputs(N),
      .Sources(2)
  ) u_tail_dec (
      .valid(beat_done),
      .index(beat_chan),
      .hit  (tail_en)
  );

  // The second slot is applied after the first
  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(N); c++) begin
      for (int s = 0; s < 2; s++) begin
        if (tail_en[s][c]) tail_q[c] <= written[s].cell_a;
      end
    end
  end

  // Tails of every channel that can close a beat, read by registered channel
  // numbers ahead of the late placement choice
  ptr_t [BeatSrcs-1:0] src_tail;

  always_comb begin
    for (int j = 0; j < int'(BeatSrcs); j++) src_tail[j] = tail_q[src_chan[j][ChanIdxW-1:0]];
  end

  // The last source is the channel of an abort close
  assign close_tail = src_tail[BeatSrcs-1];

  // ===========================================================================
  // Link files
  // ===========================================================================

  // A beat's descriptor is stored at the first cell of the beat before it.
  // Into an empty channel with no read in flight it goes to the head register.
  // Two beats can close in one cycle, so the links are kept in two register
  // files and a flag per cell tells which one holds the newer word.
  beat_t [1:0] link_word;
  logic  [1:0] link_we;

  always_comb begin
    for (int i = 0; i < 2; i++) link_we[i] = beat_done[i] && !head_direct[i];
    link_waddr[0] = src_tail[beat_src[0]];
    link_waddr[1] = (beat_done[0] && beat_chan[0] == beat_chan[1]) ? written[0].cell_a :
                    src_tail[beat_src[1]];
  end

  for (genvar i = 0; i < 2; i++) begin : g_link
    mc_rf_1r1w #(
        .DEPTH(Cells),
        .WIDTH($bits(beat_t))
    ) u_link (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (link_we[i]),
        .waddr(link_waddr[i]),
        .wdata(beat_new[i]),
        .re   (link_re),
        .raddr(link_raddr),
        .rdata(link_word[i])
    );
  end

  // ===========================================================================
  // Link selector
  // ===========================================================================

  // The selector bit of a read is looked up in the read cycle, in the value
  // the selector takes at the next edge, and registered, so the link data of
  // the next cycle passes only a 2:1 choice. A link written in the read cycle
  // itself is forwarded by the reader, so the selector bit it changes is never
  // used for that read.
  //
  // Each write reaches the selector one cycle late, to keep the 2,048-way
  // decoder off the placement path. A write of cycle t is in the next value
  // from t+1, in time for the lookup of a read in t+1.
  logic [      1:0][Cells-1:0] link_hit;
  logic [Cells-1:0]            link_sel_q;
  logic [Cells-1:0]            link_sel_next;
  logic [      1:0]            sel_we_q;
  ptr_t [      1:0]            sel_waddr_q;
  logic                        read_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sel_we_q <= '0;
    else sel_we_q <= link_we;
  end

  always_ff @(posedge clk) sel_waddr_q <= link_waddr;

  mc_onehot #(
      .W      (PtrW),
      .Outputs(Cells),
      .Sources(2)
  ) u_sel_dec (
      .valid(sel_we_q),
      .index(sel_waddr_q),
      .hit  (link_hit)
  );

  assign link_sel_next = (link_sel_q & ~link_hit[0]) | link_hit[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_sel_q <= '0;
      read_sel_q <= 1'b0;
    end else begin
      link_sel_q <= link_sel_next;
      if (link_re) read_sel_q <= link_sel_next[link_raddr];
    end
  end

  assign link_rdata = link_word[read_sel_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Both slots never write one link
  a_link_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) &link_we |-> link_waddr[0] != link_waddr[1]);

endmodule
