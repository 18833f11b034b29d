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
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         s_tvalid,
    output logic                         s_tready,
    input  logic         [    BeatW-1:0] s_tdata,
    input  logic         [BeatBytes-1:0] s_tkeep,
    input  logic                         s_tlast,
    input  logic         [    ChanW-1:0] s_tdest,
    input  logic         [          0:0] s_tuser,
    output logic         [        N-1:0] tx_chan_ready,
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
    output rec_pair_t                    rec_out,
    input  tbl_req_t                     tbl_req,
    output logic         [         15:0] tbl_rdata,
    output logic                         tkeep_err
);

  // ===========================================================================
  // Sizes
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
  localparam logic [1:0] BypWaitMax = 2'd2;
  localparam int unsigned Resv = CFG.tx_resv_cells;
  localparam int unsigned WideW = CountW + 2;
  localparam int unsigned KeepIdxW = $clog2(BeatBytes);
  localparam int unsigned LastByte = BeatBytes - 1;
  localparam int unsigned CellLenW = $clog2(CellBytes);

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [WideW-1:0] wide_t;

  // Record header without its channel, as kept beside each cell
  typedef struct packed {
    logic [CellLenW-1:0] len_m1;
    logic                cls;
    logic                eop;
    logic                sop;
  } cell_hdr_t;

  localparam int unsigned CellHdrW = $bits(cell_hdr_t);

  typedef struct packed {
    count_t count;
    addr_t  head;
    addr_t  head2;
    addr_t  tail;
    addr_t  tail_prev;
    count_t bad;        // adjacent cell pairs sharing a bank
  } list_t;

  typedef struct packed {
    logic [BeatW-1:0]     data;
    logic [BeatBytes-1:0] keep;
    logic                 last;
    mc_chan_t             chan;
    logic                 user;
  } beat_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Each helper uses one field of the cell address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(addr_t addr);
    return addr[AddrW-1:IndexW];
  endfunction

  function automatic index_t index_of(addr_t addr);
    return addr[IndexW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ChanIdxW-1:0] chan_idx(mc_chan_t chan);
    return chan[ChanIdxW-1:0];
  endfunction

  // Shared cells charged to a channel holding the given count
  function automatic wide_t over_resv(wide_t cells);
    return (cells > WideW'(Resv)) ? cells - WideW'(Resv) : '0;
  endfunction

  // First set bit of the mask at or after start, wrapping
  function automatic logic [BankW:0] pick_bank(logic [Banks-1:0] mask, bank_t start);
    logic  [BankW:0] pick;
    bank_t           candidate;
    pick = '0;
    for (int i = Banks - 1; i >= 0; i--) begin
      candidate = start + bank_t'(i);
      if (mask[candidate]) pick = {1'b1, candidate};
    end
    return pick;
  endfunction

  // List after consuming cells at the head and appending cells at the tail.
  // after1 and after2 are the two cells that follow head2.
  function automatic list_t list_step(list_t cur, logic [1:0] consume, logic [1:0] append,
                                      addr_t new0, addr_t new1, addr_t after1, addr_t after2);
    list_t  nxt;
    count_t rem;
    nxt = cur;
    rem = cur.count - count_t'(consume);

    // head pair
    if (rem >= count_t'(1)) begin
      case (consume)
        2'd0:    nxt.head = cur.head;
        2'd1:    nxt.head = cur.head2;
        default: nxt.head = after1;
      endcase
    end else begin
      nxt.head = new0;
    end
    if (rem >= count_t'(2)) begin
      case (consume)
        2'd0:    nxt.head2 = cur.head2;
        2'd1:    nxt.head2 = after1;
        default: nxt.head2 = after2;
      endcase
    end else if (rem == count_t'(1)) begin
      nxt.head2 = new0;
    end else begin
      nxt.head2 = new1;
    end

    // tail pair
    if (append == 2'd2) begin
      nxt.tail      = new1;
      nxt.tail_prev = new0;
    end else if (append == 2'd1) begin
      nxt.tail      = new0;
      nxt.tail_prev = cur.tail;
    end
    nxt.count = rem + count_t'(append);

    // same-bank pairs
    if (consume != 2'd0 && cur.count >= count_t'(2) && bank_of(cur.head) == bank_of(cur.head2))
      nxt.bad = nxt.bad - 1'b1;
    if (consume == 2'd2 && cur.count >= count_t'(3) && bank_of(cur.head2) == bank_of(after1))
      nxt.bad = nxt.bad - 1'b1;
    if (append != 2'd0 && rem >= count_t'(1) && bank_of(cur.tail) == bank_of(new0))
      nxt.bad = nxt.bad + 1'b1;
    return nxt;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  list_t  chan_list   [    N];
  logic   open        [    N];
  logic   open_cls    [    N];
  addr_t  next1       [Cells];
  addr_t  next2       [Cells];
  logic   cell_cls    [Cells];
  count_t shared_used;
  count_t cells_used;
  bank_t  rotate;

  // ===========================================================================
  // Input stage with skid register
  // ===========================================================================

  beat_t  port_beat;
  beat_t  in_beat;
  beat_t  skid_beat;
  logic   in_valid;
  logic   in_half;
  logic   skid_valid;
  logic   ready_q;
  logic   accept;
  logic   in_take;
  logic   in_split;
  logic   skid_next;

  assign port_beat = '{
          data: s_tdata,
          keep: s_tkeep,
          last: s_tlast,
          chan: s_tdest,
          user: s_tuser[0]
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
  logic      [         1:0] cells_left;
  logic                     beat_sop;
  logic                     beat_cls;
  cell_hdr_t                hdr_lo;
  cell_hdr_t                hdr_hi;
  cell_hdr_t                first_hdr;
  logic      [   CellW-1:0] first_data;
  mc_chan_t                 ac;

  always_comb begin
    beat_len_m1 = KeepIdxW'(LastByte);
    if (in_beat.last) begin
      beat_len_m1 = '0;
      for (int i = 0; i < BeatBytes; i++) begin
        if (in_beat.keep[i]) beat_len_m1 = KeepIdxW'(i);
      end
    end
  end

  assign ac = in_beat.chan;
  assign two_cells = beat_len_m1 >= KeepIdxW'(CellBytes);
  assign cells_left = (two_cells && !in_half) ? 2'd2 : 2'd1;
  assign beat_sop = !open[chan_idx(ac)];
  assign beat_cls = beat_sop ? in_beat.user : open_cls[chan_idx(ac)];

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
  // Read side
  // ===========================================================================

  logic                 grant_release;
  mc_chan_t             gc;
  logic                 read_go;
  logic     [      1:0] consume;
  list_t                grant_list;
  addr_t                after1;
  addr_t                after2;
  bank_t                read_bank0;
  bank_t                read_bank1;
  logic     [Banks-1:0] read_mask;

  assign grant_release = grant.rel;

  assign gc            = grant.chan;
  assign read_go       = grant_valid && !grant_release;
  assign consume       = read_go ? (grant.two ? 2'd2 : 2'd1) : 2'd0;
  assign grant_list    = chan_list[chan_idx(gc)];
  assign after1        = next1[grant_list.head2];
  assign after2        = next2[grant_list.head2];
  assign read_bank0    = bank_of(grant_list.head);
  assign read_bank1    = bank_of(grant_list.head2);

  always_comb begin
    read_mask = '0;
    if (read_go) read_mask[read_bank0] = 1'b1;
    if (read_go && grant.two) read_mask[read_bank1] = 1'b1;
  end

  // ===========================================================================
  // Write allocation
  // ===========================================================================

  list_t              append_list;
  logic   [Banks-1:0] bank_nonempty;
  index_t             free_head     [Banks];
  logic   [FreeW-1:0] free_count    [Banks];
  logic   [Banks-1:0] avail;
  logic   [Banks-1:0] prefer;
  logic   [  BankW:0] pick0;
  logic   [  BankW:0] pick1;
  logic   [Banks-1:0] write_mask;
  logic               quota_ok;
  logic               place;
  logic   [      1:0] append;
  logic               bypass_take;
  logic               byp_hold;
  logic               grant_seen_q;
  logic   [      1:0] byp_wait_q;
  addr_t              new0;
  addr_t              new1;
  logic               same_chan;

  assign append_list = chan_list[chan_idx(ac)];
  assign avail       = bank_nonempty & ~read_mask;

  always_comb begin
    prefer = avail;
    if (append_list.count != '0) prefer[bank_of(append_list.tail)] = 1'b0;
    if (prefer == '0) prefer = avail;
  end

  assign pick0       = pick_bank(prefer, rotate);
  assign pick1       = pick_bank(avail & ~(Banks'(1) << pick0[BankW-1:0]), pick0[BankW-1:0] + 1'b1);
  assign new0        = {pick0[BankW-1:0], free_head[pick0[BankW-1:0]]};
  assign new1        = {pick1[BankW-1:0], free_head[pick1[BankW-1:0]]};

  // The write is gated by the bypass grant, which sched returns in the same
  // cycle. A refused bypass writes at once unless it is held as below.
  assign bypass_take = byp_valid && byp_gnt;
  assign place       = in_valid && quota_ok && pick0[BankW] && !bypass_take && !byp_hold;

  // A latency beat refused while a grant holds the rec_out slot stays in the
  // input register for up to two cycles, because sched frees the slot for it
  // in that time. Any other refusal writes it to the RAM at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_seen_q <= 1'b0;
      byp_wait_q   <= '0;
    end else begin
      grant_seen_q <= grant_valid && !link.init;
      byp_wait_q   <= byp_hold ? byp_wait_q + 2'd1 : '0;
    end
  end

  assign byp_hold = byp_valid && beat_cls && !byp_gnt && (grant_valid || grant_seen_q) &&
      byp_wait_q != BypWaitMax;
  assign append = !place ? 2'd0 : (cells_left == 2'd2 && pick1[BankW]) ? 2'd2 : 2'd1;
  assign in_split = place && cells_left == 2'd2 && !pick1[BankW];
  assign in_take = bypass_take || (place && !in_split);
  assign same_chan = read_go && place && (gc == ac);

  always_comb begin
    write_mask = '0;
    if (append != 2'd0) write_mask[pick0[BankW-1:0]] = 1'b1;
    if (append == 2'd2) write_mask[pick1[BankW-1:0]] = 1'b1;
  end

  // ===========================================================================
  // List updates
  // ===========================================================================

  list_t  grant_next;
  list_t  append_next;
  count_t append_rem;
  wide_t  shared_sum;

  assign grant_next = list_step(
      grant_list, consume, same_chan ? append : 2'd0, new0, new1, after1, after2
  );
  assign append_next = list_step(
      append_list, same_chan ? consume : 2'd0, append, new0, new1, after1, after2
  );
  assign append_rem = append_list.count - (same_chan ? count_t'(consume) : '0);

  always_comb begin
    shared_sum = WideW'(shared_used);
    if (read_go) begin
      shared_sum = shared_sum - over_resv(WideW'(grant_list.count)) +
          over_resv(WideW'(grant_next.count));
    end
    if (place && !same_chan) begin
      shared_sum = shared_sum - over_resv(WideW'(append_list.count)) +
          over_resv(WideW'(append_next.count));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) chan_list[c] <= '0;
      shared_used <= '0;
      cells_used  <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (read_go && chan_idx(gc) == ChanIdxW'(c)) chan_list[c] <= grant_next;
        if (place && chan_idx(ac) == ChanIdxW'(c)) chan_list[c] <= append_next;
      end
      shared_used <= count_t'(shared_sum);
      cells_used  <= cells_used + count_t'(append) - count_t'(consume);
    end
  end

  // Links of the appended cells. A link is written only while its cell stays
  // listed, because a consumed cell can be reallocated to another channel.
  always_ff @(posedge clk) begin
    for (int i = 0; i < Cells; i++) begin
      if (append != 2'd0 && append_rem >= count_t'(1) && append_list.tail == AddrW'(i))
        next1[i] <= new0;
      if (append == 2'd2 && new0 == AddrW'(i)) next1[i] <= new1;
      if (append != 2'd0 && append_rem >= count_t'(2) && append_list.tail_prev == AddrW'(i))
        next2[i] <= new0;
      if (append == 2'd2 && append_rem >= count_t'(1) && append_list.tail == AddrW'(i))
        next2[i] <= new1;
      if (append != 2'd0 && new0 == AddrW'(i)) cell_cls[i] <= first_hdr.cls;
      if (append == 2'd2 && new1 == AddrW'(i)) cell_cls[i] <= hdr_hi.cls;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rotate <= '0;
    else if (append == 2'd2) rotate <= pick1[BankW-1:0] + 1'b1;
    else if (append == 2'd1) rotate <= pick0[BankW-1:0] + 1'b1;
  end

  // ===========================================================================
  // Packet state per channel
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        open[c]     <= 1'b0;
        open_cls[c] <= 1'b0;
      end
    end else if (in_take) begin
      open[chan_idx(ac)]     <= !in_beat.last;
      open_cls[chan_idx(ac)] <= beat_cls;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic      [CellW-1:0] ram_rdata[Banks];
  cell_hdr_t             hdr_rdata[Banks];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic   push;
    index_t push_index;
    index_t addr;

    assign push = read_mask[b];
    assign push_index = index_of((read_bank0 == bank_t'(b)) ? grant_list.head : grant_list.head2);
    assign addr = read_mask[b] ? push_index : free_head[b];

    mc_txbuf_free #(
        .DEPTH(BankDepth)
    ) u_free (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (push),
        .push_index(push_index),
        .pop       (write_mask[b]),
        .head_index(free_head[b]),
        .count     (free_count[b]),
        .nonempty  (bank_nonempty[b])
    );

    mc_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(CellW)
    ) u_ram (
        .clk  (clk),
        .ce   (read_mask[b] || write_mask[b]),
        .we   (write_mask[b]),
        .addr (addr),
        .wdata(pick0[BankW-1:0] == bank_t'(b) ? first_data : in_beat.data[BeatW-1:CellW]),
        .rdata(ram_rdata[b])
    );

    mc_rf_1r1w #(
        .DEPTH(BankDepth),
        .WIDTH(CellHdrW)
    ) u_hdr (
        .clk  (clk),
        .we   (write_mask[b]),
        .waddr(free_head[b]),
        .wdata(pick0[BankW-1:0] == bank_t'(b) ? first_hdr : hdr_hi),
        .re   (read_mask[b]),
        .raddr(push_index),
        .rdata(hdr_rdata[b])
    );
  end

  // ===========================================================================
  // Stage events and head state
  // ===========================================================================

  logic                 lat_upd_valid;
  logic  [ChanIdxW-1:0] lat_upd_chan;
  addr_t                lat_upd_addr;
  logic                 lat_direct;

  // A cell appended to an empty list sets its class at once. The class of a
  // head reached through the links is looked up one cycle later.
  assign lat_direct = place && append_rem == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid   <= 1'b0;
      stage_chan    <= '0;
      stage_two     <= 1'b0;
      lat_upd_valid <= 1'b0;
      lat_upd_chan  <= '0;
      lat_upd_addr  <= '0;
      head_lat      <= '0;
    end else begin
      stage_valid   <= place;
      stage_chan    <= ac;
      stage_two     <= append == 2'd2;
      lat_upd_valid <= read_go && grant_list.count > count_t'(consume);
      lat_upd_chan  <= chan_idx(gc);
      lat_upd_addr  <= grant_next.head;
      if (lat_upd_valid && !(lat_direct && chan_idx(ac) == lat_upd_chan))
        head_lat[lat_upd_chan] <= cell_cls[lat_upd_addr];
      if (lat_direct) head_lat[chan_idx(ac)] <= first_hdr.cls;
    end
  end

  for (genvar c = 0; c < N; c++) begin : g_two_ok
    assign head_two_ok[c] = chan_list[c].bad == '0;
  end

  // ===========================================================================
  // Bypass request
  // ===========================================================================

  assign byp_valid = in_valid && append_list.count == '0 && !link.init;

  always_comb begin
    byp_req      = '0;
    byp_req.chan = ac;
    byp_req.two  = cells_left == 2'd2;
    byp_req.lat  = beat_cls;
  end

  // ===========================================================================
  // Read pipeline and record output
  // ===========================================================================

  logic                      rd_valid;
  logic                      rd_release;
  logic                      rd_two;
  logic                      rd_lat;
  mc_chan_t                  rd_chan;
  logic       [CellLenW-1:0] rd_rel_m1;
  bank_t                     rd_bank0;
  bank_t                     rd_bank1;
  logic                      out_lat;
  logic       [         1:0] out_valid;
  mc_record_t [         1:0] out_rec;
  cell_hdr_t                 rd_hdr0;
  cell_hdr_t                 rd_hdr1;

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
      rd_release <= grant_release;
      rd_two     <= grant.two;
      rd_lat     <= grant.lat;
      rd_chan    <= gc;
      rd_rel_m1  <= grant.rel_m1;
      rd_bank0   <= read_bank0;
      rd_bank1   <= read_bank1;
    end
  end

  assign rd_hdr0 = hdr_rdata[rd_bank0];
  assign rd_hdr1 = hdr_rdata[rd_bank1];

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

  always_ff @(posedge clk) begin
    if (rd_valid && rd_release) begin
      out_rec[0].hdr  <= '{chan: rd_chan, len_m1: rd_rel_m1, cls: 1'b0, eop: 1'b0, sop: 1'b1};
      out_rec[0].data <= '0;
    end else if (rd_valid) begin
      out_rec[0].hdr <= '{
          chan: rd_chan,
          len_m1: rd_hdr0.len_m1,
          cls: rd_hdr0.cls,
          eop: rd_hdr0.eop,
          sop: rd_hdr0.sop
      };
      out_rec[0].data <= ram_rdata[rd_bank0];
      out_rec[1].hdr <= '{
          chan: rd_chan,
          len_m1: rd_hdr1.len_m1,
          cls: rd_hdr1.cls,
          eop: rd_hdr1.eop,
          sop: rd_hdr1.sop
      };
      out_rec[1].data <= ram_rdata[rd_bank1];
    end else begin
      out_rec[0].hdr <= '{
          chan: ac,
          len_m1: first_hdr.len_m1,
          cls: first_hdr.cls,
          eop: first_hdr.eop,
          sop: first_hdr.sop
      };
      out_rec[0].data <= first_data;
      out_rec[1].hdr <= '{
          chan: ac,
          len_m1: hdr_hi.len_m1,
          cls: hdr_hi.cls,
          eop: hdr_hi.eop,
          sop: hdr_hi.sop
      };
      out_rec[1].data <= in_beat.data[BeatW-1:CellW];
    end
  end

  always_comb begin
    rec_out       = '0;
    rec_out.lat   = out_lat;
    rec_out.valid = out_valid;
    rec_out.rec   = out_rec;
  end

  // ===========================================================================
  // Quota table and channel ready
  // ===========================================================================

  localparam int unsigned Held = 3;

  logic     [Held-1:0]             held_valid;
  mc_chan_t [Held-1:0]             held_chan;
  logic     [Held-1:0][       1:0] held_cells;
  logic     [   N-1:0][CountW-1:0] counts;

  assign held_valid = {accept, skid_valid, in_valid};
  assign held_chan = {s_tdest, skid_beat.chan, ac};
  assign held_cells[0] = cells_left;
  assign held_cells[1] = (skid_beat.last && skid_beat.keep[BeatBytes-1:CellBytes] == '0) ? 2'd1 : 2'd2;
  assign held_cells[2] = (s_tlast && s_tkeep[BeatBytes-1:CellBytes] == '0) ? 2'd1 : 2'd2;

  for (genvar c = 0; c < N; c++) begin : g_count
    assign counts[c] = chan_list[c].count;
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
      .held_valid   (held_valid),
      .held_chan    (held_chan),
      .held_cells   (held_cells),
      .place_chan   (ac),
      .place_need   (cells_left),
      .place_ok     (quota_ok),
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

  a_grant_or_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid && byp_gnt));

  a_no_bypass_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |=> !byp_gnt);

  a_bypass_requested :
  assert property (@(posedge clk) disable iff (!rst_n) byp_gnt |-> byp_valid);

  a_grant_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_go |-> grant_list.count >= count_t'(consume));

  a_two_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_go && grant.two |-> read_bank0 != read_bank1);

  a_release_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && grant_release |-> grant.rel_m1 != '1);

  a_bank_port :
  assert property (@(posedge clk) disable iff (!rst_n) (read_mask & write_mask) == '0);

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_total + (CountW + BankW)'(cells_used) == (CountW + BankW)'(Cells));

  a_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> in_valid);

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid && !s_tready |=> s_tvalid);

  a_out_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_valid && bypass_take));

endmodule
