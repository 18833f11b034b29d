// =============================================================================
// mc_txbuf_ingress.sv : staging input registers and held channel state
// =============================================================================

module mc_txbuf_ingress
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type held_t = logic,
    parameter type held_upd_t = logic,
    parameter type cell_hdr_t = logic,
    localparam int unsigned N = CFG.channels,
    localparam int unsigned BankW = $clog2(CFG.tx_banks),
    localparam int unsigned AddrW = BankW + $clog2(CFG.tx_cells / CFG.tx_banks),
    localparam int unsigned CountW = $clog2(CFG.tx_cells + 1),
    localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic                      clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      s_tvalid,
    output logic                      s_tready,
    input  logic      [    BeatW-1:0] s_tdata,
    input  logic      [BeatBytes-1:0] s_tkeep,
    input  logic                      s_tlast,
    input  mc_chan_t                  s_tdest,
    input  logic                      s_tuser,
    output logic                      tkeep_err,
    // Channel tables, read once for the beat at the port
    input  logic      [   CountW-1:0] chan_count[N],
    input  logic      [   CountW-1:0] chan_bad  [N],
    input  logic      [         15:0] port_quota,
    // Table writes of this cycle and the channels they name
    input  held_upd_t                 upd,
    input  logic                      read_go,
    input  logic      [ ChanIdxW-1:0] grant_chan,
    input  logic                      place,
    input  logic                      fill_valid,
    input  logic      [ ChanIdxW-1:0] fill_chan,
    input  logic                      tbl_write,
    input  logic      [ ChanIdxW-1:0] tbl_chan,
    input  logic                      in_take,
    input  logic                      in_split,
    // Beats held in the skid and input registers
    output logic                      accept,
    output logic                      in_valid,
    output mc_chan_t                  in_chan,
    output logic                      in_last,
    output logic      [    CellW-1:0] data_hi,
    output held_t                     in_st,
    output logic                      skid_valid,
    output mc_chan_t                  skid_chan,
    output held_t                     skid_st,
    output logic      [          1:0] skid_cells,
    output logic      [          1:0] port_cells,
    // Decode of the beat in the input register
    output logic      [          1:0] cells_left,
    output logic                      beat_cls,
    output cell_hdr_t                 first_hdr,
    output logic      [    CellW-1:0] first_data,
    output cell_hdr_t                 hdr_hi
);

  localparam int unsigned KeepIdxW = $clog2(BeatBytes);
  localparam int unsigned LastByte = BeatBytes - 1;
  localparam int unsigned CellLenW = $clog2(CellBytes);

  typedef struct packed {
    logic [BeatW-1:0]     data;
    logic [BeatBytes-1:0] keep;
    logic                 last;
    mc_chan_t             chan;
    logic                 user;
  } beat_t;

  typedef logic [ChanIdxW-1:0] idx_t;
  typedef logic [AddrW-1:0] addr_t;

  // Channel state that only the port reads, kept in a register file
  typedef struct packed {
    addr_t tail;
    addr_t prev;
    logic  open_cls;
  } chan_word_t;

  // The carried state of a channel after this cycle's writes, which name the
  // channel as the hit bits tell: grant (g), append (a), link fill (f), table
  // write (w) and beat taken (t)
  function automatic held_t held_step(held_t cur, held_upd_t change, logic g, logic a, logic f,
                                      logic w, logic t);
    held_t nxt;
    nxt = cur;
    if (g) nxt.count = change.g_count;
    else if (a) nxt.count = change.a_count;
    if (a && !change.same) nxt.bad = change.a_bad;
    else if (f) nxt.bad = change.f_bad;
    if (a) begin
      nxt.tail = change.tail;
      nxt.prev = change.prev;
    end
    if (w) nxt.quota = change.quota;
    if (t) begin
      nxt.open     = change.open;
      nxt.open_cls = change.open_cls;
    end
    return nxt;
  endfunction

  // ===========================================================================
  // Input stage with skid register
  // ===========================================================================

  beat_t port_beat;
  beat_t in_beat;
  beat_t skid_beat;
  logic  in_half;
  logic  ready_q;
  logic  skid_next;

  assign port_beat = '{
          data: s_tdata,
          keep: s_tkeep,
          last: s_tlast,
          chan: s_tdest,
          user: s_tuser
      };

  assign s_tready = ready_q;
  assign accept = s_tvalid && ready_q;
  assign skid_next = in_valid && !in_take && (skid_valid || accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid   <= 1'b0;
      in_half    <= 1'b0;
      skid_valid <= 1'b0;
      ready_q    <= 1'b0;
    end else begin
      if (!in_valid || in_take) begin
        in_valid <= skid_valid || accept;
        in_half  <= 1'b0;
      end else if (in_split) begin
        in_half <= 1'b1;
      end
      skid_valid <= skid_next;
      ready_q    <= !skid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!in_valid || in_take) in_beat <= skid_valid ? skid_beat : port_beat;
    if (accept && in_valid && !in_take) skid_beat <= port_beat;
  end

  assign in_chan = in_beat.chan;
  assign in_last = in_beat.last;
  assign data_hi = in_beat.data[BeatW-1:CellW];
  assign skid_chan = skid_beat.chan;
  assign skid_cells = (skid_beat.last && skid_beat.keep[BeatBytes-1:CellBytes] == '0) ? 2'd1 : 2'd2;
  assign port_cells = (s_tlast && s_tkeep[BeatBytes-1:CellBytes] == '0) ? 2'd1 : 2'd2;

  // ===========================================================================
  // TKEEP check
  // ===========================================================================

  logic keep_contiguous;
  logic keep_bad;

  assign keep_contiguous = ((s_tkeep >> 1) & ~s_tkeep) == '0;
  assign keep_bad = s_tlast ? (!keep_contiguous || s_tkeep == '0) : (s_tkeep != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tkeep_err <= 1'b0;
    else tkeep_err <= accept && keep_bad;
  end

  // ===========================================================================
  // Beat decode
  // ===========================================================================

  logic      [KeepIdxW-1:0] beat_len_m1;
  logic                     two_cells;
  logic                     beat_sop;
  cell_hdr_t                hdr_lo;

  always_comb begin
    beat_len_m1 = KeepIdxW'(LastByte);
    if (in_beat.last) begin
      beat_len_m1 = '0;
      for (int i = 0; i < BeatBytes; i++) begin
        if (in_beat.keep[i]) beat_len_m1 = KeepIdxW'(i);
      end
    end
  end

  assign two_cells = beat_len_m1 >= KeepIdxW'(CellBytes);
  assign cells_left = (two_cells && !in_half) ? 2'd2 : 2'd1;
  assign beat_sop = !in_st.open;
  assign beat_cls = beat_sop ? in_beat.user : in_st.open_cls;

  assign hdr_lo = '{
          len_m1: two_cells ? CellLenW'(CellBytes - 1) : beat_len_m1[CellLenW-1:0],
          cls: beat_cls,
          eop: in_beat.last && !two_cells,
          sop: beat_sop
      };

  assign hdr_hi = '{
          len_m1: beat_len_m1[CellLenW-1:0],
          cls: beat_cls,
          eop: in_beat.last,
          sop: 1'b0
      };

  assign first_hdr = in_half ? hdr_hi : hdr_lo;
  assign first_data = in_half ? in_beat.data[BeatW-1:CellW] : in_beat.data[CellW-1:0];

  // ===========================================================================
  // Channel state of the held beats
  // ===========================================================================

  // The channel state of a beat is read from the tables once, at the port,
  // and then carried with the beat through the skid and input registers,
  // taking every write to the tables that names its channel. Only these
  // registers take the read, so it is timed against them alone.

  idx_t          pi;
  idx_t          si;
  idx_t          ai;
  idx_t          gi;
  idx_t          wi;
  logic  [N-1:0] open;
  held_t         in_q;
  held_t         skid_q;
  held_t         port_st;
  held_t         port_next;
  held_t         skid_next_st;
  held_t         in_next_st;

  assign pi = idx_t'(s_tdest);
  assign si = idx_t'(skid_beat.chan);
  assign ai = idx_t'(in_beat.chan);
  assign gi = grant_chan;
  assign wi = tbl_chan;

  // Tail, prev and class table
  logic       word_we;
  chan_word_t word_wdata;
  chan_word_t word_rdata;
  logic       word_fwd;
  logic       word_late_q;
  logic       in_late;
  logic       skid_late;

  assign word_we = place || in_take;
  assign word_wdata = '{
          tail: in_next_st.tail,
          prev: in_next_st.prev,
          open_cls: in_next_st.open_cls
      };

  mc_rf_1r1w #(
      .DEPTH     (N),
      .WIDTH     ($bits(chan_word_t)),
      .HOLD_WRITE(1'b1),
      .MACRO     (1'b1)
  ) u_chan_word (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (word_we),
      .waddr(ai),
      .wdata(word_wdata),
      .re   (accept),
      .raddr(pi),
      .rdata(word_rdata)
  );

  // The file returns the word a cycle after the port reads it, without the
  // write of the read cycle. A beat whose channel is written in that cycle
  // takes the write data, and any other beat takes the read data in the next
  // cycle, in whichever register it then sits.
  assign word_fwd = word_we && ai == pi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_late_q <= 1'b0;
    else word_late_q <= accept && !word_fwd;
  end

  assign in_late   = word_late_q && !skid_valid;
  assign skid_late = word_late_q && skid_valid;

  always_comb begin
    in_st   = in_q;
    skid_st = skid_q;
    if (in_late) begin
      in_st.tail     = word_rdata.tail;
      in_st.prev     = word_rdata.prev;
      in_st.open_cls = word_rdata.open_cls;
    end
    if (skid_late) begin
      skid_st.tail     = word_rdata.tail;
      skid_st.prev     = word_rdata.prev;
      skid_st.open_cls = word_rdata.open_cls;
    end
  end

  assign port_st = '{
          count: chan_count[pi],
          tail: word_wdata.tail,
          prev: word_wdata.prev,
          bad: chan_bad[pi],
          quota: port_quota,
          open: open[pi],
          open_cls: word_wdata.open_cls
      };

  assign port_next = held_step(
      port_st,
      upd,
      read_go && gi == pi,
      place && ai == pi,
      fill_valid && fill_chan == pi,
      tbl_write && wi == pi,
      in_take && ai == pi
  );
  assign skid_next_st = held_step(
      skid_st,
      upd,
      read_go && gi == si,
      place && ai == si,
      fill_valid && fill_chan == si,
      tbl_write && wi == si,
      in_take && ai == si
  );
  assign in_next_st = held_step(
      in_st,
      upd,
      read_go && gi == ai,
      place,
      fill_valid && fill_chan == ai,
      tbl_write && wi == ai,
      in_take
  );

  always_ff @(posedge clk) begin
    if (!in_valid || in_take) in_q <= skid_valid ? skid_next_st : port_next;
    else in_q <= in_next_st;
    if (accept && in_valid && !in_take) skid_q <= port_next;
    else skid_q <= skid_next_st;
  end

  // ===========================================================================
  // Packet state per channel
  // ===========================================================================

  logic [N-1:0] take_hot;

  mc_onehot #(
      .W      (ChanIdxW),
      .Outputs(N)
  ) u_take_hot (
      .valid(in_take),
      .index(ai),
      .hit  (take_hot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (take_hot[c]) open[c] <= !in_beat.last;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> in_valid);

  a_half_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_half |-> in_valid);

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid && !s_tready |=> s_tvalid);

endmodule
