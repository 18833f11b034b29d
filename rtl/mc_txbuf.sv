// =============================================================================
// mc_txbuf.sv : transmit staging buffer with bypass
// =============================================================================

module mc_txbuf
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type grant_t = mc_grant_t,
    parameter type rec_pair_t = mc_rec_pair_t,
    parameter type bypass_req_t = mc_bypass_req_t,
    parameter type tbl_req_t = mc_tbl_req_t,
    localparam int unsigned N = CFG.channels
) (
    input  logic                         clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the initialization pulse is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mc_link_ctl_t                 link,
    // Only the staging share shift is used here
    input  mc_ctrl_t                     ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         s_tvalid,
    output logic                         s_tready,
    input  logic         [    BeatW-1:0] s_tdata,
    input  logic         [BeatBytes-1:0] s_tkeep,
    input  logic                         s_tlast,
    input  logic         [    ChanW-1:0] s_tdest,
    input  logic         [          0:0] s_tuser,
    output logic         [        N-1:0] tx_chan_ready,
    input  logic         [        N-1:0] credit_two,
    output logic                         stage_valid,
    output mc_chan_t                     stage_chan,
    output logic                         stage_two,
    output logic         [        N-1:0] head_lat,
    output logic         [        N-1:0] head_two_ok,
    output logic                         byp_valid,
    output bypass_req_t                  byp_req,
    input  logic                         byp_gnt,
    input  logic                         grant_valid,
    input  grant_t                       grant,
    input  logic         [        N-1:0] grant_onehot,
    output rec_pair_t                    rec_out,
    input  tbl_req_t                     tbl_req,
    output logic         [         15:0] tbl_rdata,
    output logic                         tkeep_err
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned Cells = CFG.tx_cells;
  localparam int unsigned Banks = CFG.tx_banks;
  localparam int unsigned BankDepth = Cells / Banks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned IndexW = $clog2(BankDepth);
  localparam int unsigned AddrW = BankW + IndexW;
  localparam int unsigned CountW = $clog2(Cells + 1);
  localparam int unsigned FreeW = $clog2(BankDepth + 1);
  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned CellLenW = $clog2(CellBytes);
  localparam int unsigned Held = 3;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [CountW-1:0] count_t;

  // Record header without its channel, as kept beside each cell
  typedef struct packed {
    logic [CellLenW-1:0] len_m1;
    logic                cls;
    logic                eop;
    logic                sop;
  } cell_hdr_t;

  // Header bits kept per cell beside the bank. A cell shorter than
  // CellBytes keeps its length in its last data byte, which is beyond the
  // record.
  typedef struct packed {
    logic full;
    logic cls;
    logic eop;
    logic sop;
  } cell_flags_t;

  // A channel's list tail, pair count, quota and packet state, as carried
  // beside a beat in the skid and input registers
  typedef struct packed {
    count_t      count;
    addr_t       tail;
    addr_t       prev;
    count_t      bad;
    logic [15:0] quota;
    logic        open;
    logic        open_cls;
  } held_t;

  // This cycle's writes to the channel state, by kind
  typedef struct packed {
    count_t      g_count;   // grant, with the append of its own channel
    count_t      a_count;   // append
    count_t      a_bad;     // append to a channel not granted
    logic        same;      // grant and append name one channel
    count_t      f_bad;     // link fill
    addr_t       tail;      // append
    addr_t       prev;
    logic [15:0] quota;     // table write
    logic        open;      // beat taken
    logic        open_cls;
  } held_upd_t;

  // ===========================================================================
  // Input stage and held channel state
  // ===========================================================================

  logic                     accept;
  logic                     in_valid;
  mc_chan_t                 ac;
  logic                     in_last;
  logic      [   CellW-1:0] data_hi;
  held_t                    in_st;
  logic                     skid_valid;
  mc_chan_t                 skid_chan;
  // Only the count and quota of the skid beat's state are read here
  /* verilator lint_off UNUSEDSIGNAL */
  held_t                    skid_st;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [         1:0] skid_cells;
  logic      [         1:0] port_cells;
  logic      [         1:0] cells_left;
  logic                     beat_cls;
  cell_hdr_t                first_hdr;
  logic      [   CellW-1:0] first_data;
  cell_hdr_t                hdr_hi;
  held_upd_t                upd;
  logic                     tbl_write;
  logic      [        15:0] port_quota;
  count_t                   chan_count     [    N];
  count_t                   chan_bad       [    N];

  logic                     read_go;
  logic      [         1:0] consume;
  addr_t                    g_head;
  addr_t                    g_head2;
  bank_t                    read_bank0;
  bank_t                    read_bank1;
  logic      [   Banks-1:0] read_mask;
  count_t                   g_rem;
  logic      [       N-1:0] grant_hot;
  logic      [       N-1:0] append_hot;
  addr_t                    link_next1;
  logic                     link_next1_cls;
  addr_t                    link_next2;
  logic                     link_self_cls;
  logic                     tail_kept;
  logic                     prev_kept;
  logic                     link_tail;
  logic                     link_prev;
  count_t                   g_new_count;
  count_t                   a_new_count;
  count_t                   a_new_bad;
  logic                     same_grant;
  logic                     same_chan;
  logic                     fill_valid;
  logic      [ChanIdxW-1:0] fill_chan;
  count_t                   fill_bad;
  count_t                   shared_used;
  count_t                   cells_used;
  logic                     byp_valid_q;
  logic                     quota_ok;
  logic                     place;
  logic      [         1:0] append;
  logic                     in_split;
  logic                     in_take;
  logic                     bypass_take;
  logic      [   Banks-1:0] pick0_hot;
  logic      [   Banks-1:0] new0_hot;
  logic      [   Banks-1:0] new1_hot;
  logic      [   Banks-1:0] write_mask;
  addr_t                    new0;
  addr_t                    new1;
  logic      [   Banks-1:0] bank_nonempty;
  index_t                   free_head      [Banks];
  logic      [   FreeW-1:0] free_count     [Banks];

  assign tbl_write = tbl_req.wr && tbl_req.tbl == TBL_QUOTA;

  mc_txbuf_ingress #(
      .CFG       (CFG),
      .held_t    (held_t),
      .held_upd_t(held_upd_t),
      .cell_hdr_t(cell_hdr_t)
  ) u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_tvalid  (s_tvalid),
      .s_tready  (s_tready),
      .s_tdata   (s_tdata),
      .s_tkeep   (s_tkeep),
      .s_tlast   (s_tlast),
      .s_tdest   (s_tdest),
      .s_tuser   (s_tuser[0]),
      .tkeep_err (tkeep_err),
      .chan_count(chan_count),
      .chan_bad  (chan_bad),
      .port_quota(port_quota),
      .upd       (upd),
      .read_go   (read_go),
      .grant_chan(grant.chan[ChanIdxW-1:0]),
      .place     (place),
      .fill_valid(fill_valid),
      .fill_chan (fill_chan),
      .tbl_write (tbl_write),
      .tbl_chan  (tbl_req.chan[ChanIdxW-1:0]),
      .in_take   (in_take),
      .in_split  (in_split),
      .accept    (accept),
      .in_valid  (in_valid),
      .in_chan   (ac),
      .in_last   (in_last),
      .data_hi   (data_hi),
      .in_st     (in_st),
      .skid_valid(skid_valid),
      .skid_chan (skid_chan),
      .skid_st   (skid_st),
      .skid_cells(skid_cells),
      .port_cells(port_cells),
      .cells_left(cells_left),
      .beat_cls  (beat_cls),
      .first_hdr (first_hdr),
      .first_data(first_data),
      .hdr_hi    (hdr_hi)
  );

  // ===========================================================================
  // Channel lists and grant read
  // ===========================================================================


  mc_txbuf_list #(
      .CFG    (CFG),
      .grant_t(grant_t),
      .held_t (held_t)
  ) u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .grant_valid   (grant_valid),
      .grant         (grant),
      .grant_onehot  (grant_onehot),
      .read_go       (read_go),
      .consume       (consume),
      .g_head        (g_head),
      .g_head2       (g_head2),
      .read_bank0    (read_bank0),
      .read_bank1    (read_bank1),
      .read_mask     (read_mask),
      .g_rem         (g_rem),
      .grant_hot     (grant_hot),
      .link_next1    (link_next1),
      .link_next1_cls(link_next1_cls),
      .link_next2    (link_next2),
      .link_self_cls (link_self_cls),
      .ac            (ac),
      .in_st         (in_st),
      .first_cls     (first_hdr.cls),
      .place         (place),
      .append        (append),
      .new0          (new0),
      .new1          (new1),
      .new0_hot      (new0_hot),
      .tail_kept     (tail_kept),
      .prev_kept     (prev_kept),
      .append_hot    (append_hot),
      .g_new_count   (g_new_count),
      .a_new_count   (a_new_count),
      .a_new_bad     (a_new_bad),
      .same_grant    (same_grant),
      .same_chan     (same_chan),
      .fill_valid    (fill_valid),
      .fill_chan     (fill_chan),
      .fill_bad      (fill_bad),
      .chan_count    (chan_count),
      .chan_bad      (chan_bad),
      .shared_used   (shared_used),
      .cells_used    (cells_used),
      .stage_valid   (stage_valid),
      .stage_chan    (stage_chan),
      .stage_two     (stage_two),
      .head_lat      (head_lat),
      .head_two_ok   (head_two_ok)
  );

  assign upd = '{
          g_count: g_new_count,
          a_count: a_new_count,
          a_bad: a_new_bad,
          same: same_chan,
          f_bad: fill_bad,
          tail: (append == 2'd2) ? new1 : new0,
          prev: (append == 2'd2) ? new0 : in_st.tail,
          quota: tbl_req.wdata,
          open: !in_last,
          open_cls: beat_cls
      };

  // ===========================================================================
  // Write allocation
  // ===========================================================================


  mc_txbuf_alloc #(
      .CFG   (CFG),
      .held_t(held_t)
  ) u_alloc (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (link),
      .in_valid   (in_valid),
      .cells_left (cells_left),
      .beat_cls   (beat_cls),
      .in_st      (in_st),
      .quota_ok   (quota_ok),
      .nonempty   (bank_nonempty),
      .free_head  (free_head),
      .read_mask  (read_mask),
      .byp_valid  (byp_valid_q),
      .byp_gnt    (byp_gnt),
      .grant_valid(grant_valid),
      .place      (place),
      .append     (append),
      .in_split   (in_split),
      .in_take    (in_take),
      .bypass_take(bypass_take),
      .pick0_hot  (pick0_hot),
      .new0_hot   (new0_hot),
      .new1_hot   (new1_hot),
      .write_mask (write_mask),
      .new0       (new0),
      .new1       (new1)
  );

  // Links of the appended cells. A link is written only while its cell stays
  // listed, because a consumed cell can be reallocated to another channel.
  // The append is taken here straight from the allocator, to keep the link
  // writes off the wide fanout of the append inside the list module.
  assign link_tail = append != 2'd0 && tail_kept;
  assign link_prev = append != 2'd0 && prev_kept;

  mc_txbuf_link #(
      .CELLS(Cells),
      .BANKS(Banks)
  ) u_link (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (read_go),
      .rd_addr   (g_head2),
      .next1     (link_next1),
      .next1_cls (link_next1_cls),
      .next2     (link_next2),
      .self_cls  (link_self_cls),
      .append    (append),
      .new0      (new0),
      .new1      (new1),
      .new0_hot  (new0_hot),
      .new1_hot  (new1_hot),
      .free_index(free_head),
      .cls       (beat_cls),
      .link_tail (link_tail),
      .tail      (in_st.tail),
      .link_prev (link_prev),
      .tail_prev (in_st.prev)
  );

  // ===========================================================================
  // Banks and record output
  // ===========================================================================

  logic        [CellW-1:0] ram_rdata  [Banks];
  cell_flags_t             flags_rdata[Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    mc_txbuf_bank #(
        .DEPTH       (BankDepth),
        .cell_hdr_t  (cell_hdr_t),
        .cell_flags_t(cell_flags_t)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .read_en    (read_mask[b]),
        .read_index (index_t'((read_bank0 == bank_t'(b)) ? g_head : g_head2)),
        .rdata      (ram_rdata[b]),
        .flags_rdata(flags_rdata[b]),
        .write_en   (write_mask[b]),
        .write_first(pick0_hot[b]),
        .first_hdr  (first_hdr),
        .first_data (first_data),
        .second_hdr (hdr_hi),
        .second_data(data_hi),
        .free_head  (free_head[b]),
        .free_count (free_count[b]),
        .nonempty   (bank_nonempty[b])
    );
  end

  mc_txbuf_out #(
      .Banks       (Banks),
      .grant_t     (grant_t),
      .rec_pair_t  (rec_pair_t),
      .cell_hdr_t  (cell_hdr_t),
      .cell_flags_t(cell_flags_t)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (link),
      .grant_valid(grant_valid),
      .grant      (grant),
      .read_bank0 (read_bank0),
      .read_bank1 (read_bank1),
      .ram_rdata  (ram_rdata),
      .flags_rdata(flags_rdata),
      .bypass_take(bypass_take),
      .ac         (ac),
      .cells_left (cells_left),
      .beat_cls   (beat_cls),
      .first_hdr  (first_hdr),
      .first_data (first_data),
      .hdr_hi     (hdr_hi),
      .data_hi    (data_hi),
      .rec_out    (rec_out)
  );

  // ===========================================================================
  // Bypass request
  // ===========================================================================

  assign byp_valid = byp_valid_q;

  always_comb begin
    byp_req      = '0;
    byp_req.chan = ac;
    byp_req.two  = cells_left == 2'd2;
    byp_req.lat  = beat_cls;
  end

  // ===========================================================================
  // Quota table and channel ready
  // ===========================================================================

  logic     [Held-1:0]             held_valid;
  mc_chan_t [Held-1:0]             held_chan;
  logic     [Held-1:0][       1:0] held_cells;
  logic     [Held-2:0][CountW-1:0] held_count;
  logic     [Held-2:0][      15:0] held_quota;
  logic     [   N-1:0][CountW-1:0] counts;

  assign held_valid = {accept, skid_valid, in_valid};
  assign held_chan  = {s_tdest, skid_chan, ac};
  assign held_cells = {port_cells, skid_cells, cells_left};
  assign held_count = {skid_st.count, in_st.count};
  assign held_quota = {skid_st.quota, in_st.quota};

  for (genvar c = 0; c < N; c++) begin : g_counts
    assign counts[c] = chan_count[c];
  end

  mc_txbuf_quota #(
      .CFG      (CFG),
      .tbl_req_t(tbl_req_t)
  ) u_quota (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_req      (tbl_req),
      .tbl_rdata    (tbl_rdata),
      .count        (counts),
      .shared_used  (shared_used),
      .share_shift  (ctrl.tx_share_shift),
      .held_valid   (held_valid),
      .held_chan    (held_chan),
      .held_cells   (held_cells),
      .held_count   (held_count),
      .held_quota   (held_quota),
      .port_quota   (port_quota),
      .place_need   (cells_left),
      .place_ok     (quota_ok),
      .grant_ev     (read_go),
      .grant_chan   (grant.chan[ChanIdxW-1:0]),
      .grant_count  (g_rem),
      .append_ev    (place),
      .append_base  (in_st.count),
      .append_sub   (same_grant ? consume : 2'd0),
      .append_add   (append),
      .grant_hot    (grant_hot),
      .append_hot   (append_hot),
      .credit_two   (credit_two),
      .tx_chan_ready(tx_chan_ready)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [CountW+BankW-1:0] free_total;

  always_comb begin
    free_total = '0;
    for (int b = 0; b < Banks; b++) free_total = free_total + (CountW + BankW)'(free_count[b]);
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> grant_onehot == (N'(1) << grant.chan[ChanIdxW-1:0]));

  a_grant_or_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid && byp_gnt));

  a_no_bypass_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |=> !byp_gnt);

  a_bypass_requested :
  assert property (@(posedge clk) disable iff (!rst_n) byp_gnt |-> byp_valid);

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_total + (CountW + BankW)'(cells_used) == (CountW + BankW)'(Cells));

endmodule
