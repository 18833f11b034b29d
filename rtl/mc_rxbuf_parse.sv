// =============================================================================
// mc_rxbuf_parse.sv : record parser for accepted flit payloads
// =============================================================================

module mc_rxbuf_parse
  import mc_pkg::*;
#(
    parameter type record_t = mc_record_t,
    parameter int unsigned Copies = 1
) (
    input  logic                          clk,
    // Assertions use the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          flush,
    input  logic                          acc_valid,
    input  mc_payload_t                   acc_payload,
    output logic        [       1:0]      rec_valid,
    output record_t     [       1:0]      rec,
    output mc_chan_t    [Copies-1:0][1:0] rec_chan,
    output logic                          overrun
);

  // ===========================================================================
  // Widths and helpers
  // ===========================================================================

  localparam int unsigned PosW = $clog2(PayBytes + 1);
  localparam int unsigned OffW = $clog2(PayBytes + RecHdrBytes + 1);
  localparam int unsigned EndPos = PayBytes;
  localparam int unsigned Slots = 3;
  localparam int unsigned TailLo = PayBytes + 1 - CellBytes;
  localparam int unsigned TailBytes = PayBytes - TailLo;
  localparam int unsigned TailW = 8 * TailBytes;
  localparam int unsigned SkipW = $clog2(CellBytes);
  localparam int unsigned JoinW = CellW + TailW;

  typedef logic [PayBytes:0] pos_oh_t;
  typedef logic [CellBytes:0] len_oh_t;

  function automatic mc_cell_t keep_mask(logic [4:0] len_m1, logic is_release);
    mc_cell_t mask;
    for (int k = 0; k < int'(CellBytes); k++) begin
      mask[8*k+:8] = (!is_release && (k <= int'(len_m1))) ? 8'hFF : 8'h00;
    end
    return mask;
  endfunction

  function automatic logic [5:0] data_len(mc_rec_hdr_t hdr);
    return rec_is_release(hdr) ? 6'd0 : 6'(hdr.len_m1) + 6'd1;
  endfunction

  // Bit l is set when the record carries l data bytes
  function automatic len_oh_t data_len_oh(mc_rec_hdr_t hdr);
    len_oh_t len_oh;
    len_oh[0] = rec_is_release(hdr);
    for (int l = 1; l <= int'(CellBytes); l++) begin
      len_oh[l] = !rec_is_release(hdr) && hdr.len_m1 == 5'(l - 1);
    end
    return len_oh;
  endfunction

  // Cell from payload byte offset onward, one shift stage per offset bit
  function automatic mc_cell_t pay_window(mc_payload_t payload, logic [OffW-1:0] offset);
    mc_payload_t stage;
    stage = payload;
    for (int b = 0; b < int'(OffW); b++) begin
      if (offset[b]) stage = stage >> (8 << b);
    end
    return stage[CellW-1:0];
  endfunction

  function automatic mc_cell_t join_window(logic [JoinW-1:0] joined, logic [SkipW-1:0] offset);
    logic [JoinW-1:0] stage;
    stage = joined;
    for (int b = 0; b < int'(SkipW); b++) begin
      if (offset[b]) stage = stage >> (8 << b);
    end
    return stage[CellW-1:0];
  endfunction

  // ===========================================================================
  // Partial record carried from the previous flit
  // ===========================================================================

  // The partial keeps the last payload bytes at fixed positions and its data
  // offset among them, so its cell is assembled in the next flit from
  // registers. A record that does not fit starts its data at byte TailLo or
  // later, because its data is at most one cell long.
  logic                    part_valid_q;
  mc_rec_hdr_t             part_hdr_q;
  logic        [SkipW-1:0] part_skip_q;
  logic        [TailW-1:0] part_tail_q;

  logic        [      5:0] part_rem;
  mc_cell_t                part_cell;
  mc_cell_t                part_done;

  assign part_rem  = data_len(part_hdr_q) + 6'(part_skip_q) - 6'(TailBytes);
  assign part_cell = join_window({acc_payload[CellW-1:0], part_tail_q}, part_skip_q);
  assign part_done = part_cell & keep_mask(part_hdr_q.len_m1, 1'b0);

  // ===========================================================================
  // Per-position decode
  // ===========================================================================

  // next_at[p] marks where the record at p ends, or the end of the payload
  // for padding and for a record that runs past it
  mc_rec_hdr_t [PayBytes-1:0] hdr_at;
  logic        [PayBytes-1:0] pad_at;
  logic        [PayBytes-1:0] fits_at;
  pos_oh_t     [PayBytes-1:0] next_at;

  always_comb begin
    for (int p = 0; p < int'(PayBytes); p++) begin
      len_oh_t len_oh;
      hdr_at[p][7:0] = acc_payload[8*p+:8];
      hdr_at[p][15:8] = (p + 1 < int'(PayBytes)) ? acc_payload[8*(p+1)+:8] : 8'h00;

      // A lone last byte cannot hold a header, so it is always padding
      pad_at[p] = rec_is_pad(acc_payload[8*p+:8]) || (p + 1 == int'(PayBytes));

      len_oh = data_len_oh(hdr_at[p]);
      fits_at[p] = 1'b1;
      next_at[p] = '0;
      for (int l = 0; l <= int'(CellBytes); l++) begin
        if (p + int'(RecHdrBytes) + l <= int'(PayBytes)) begin
          next_at[p][p+int'(RecHdrBytes)+l] = len_oh[l];
        end else begin
          fits_at[p] = fits_at[p] && !len_oh[l];
        end
      end
      if (pad_at[p] || !fits_at[p]) begin
        next_at[p] = '0;
        next_at[p][EndPos] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Header chain
  // ===========================================================================

  logic        [ PosW-1:0]           first_pos;
  pos_oh_t     [Slots-1:0]           slot_oh;
  logic        [Slots-1:0]           slot_rec;
  logic        [Slots-1:0]           slot_fits;
  mc_rec_hdr_t [Slots-1:0]           slot_hdr;
  logic        [Slots-1:0][PosW-1:0] slot_pos;

  assign first_pos = part_valid_q ? PosW'(part_rem) : '0;

  always_comb begin
    slot_oh[0] = '0;
    slot_oh[0][first_pos] = 1'b1;

    for (int k = 0; k < int'(Slots); k++) begin
      logic pad;
      slot_hdr[k]  = '0;
      slot_fits[k] = 1'b0;
      slot_pos[k]  = '0;
      pad          = 1'b0;
      if (k > 0) begin
        slot_oh[k] = '0;
        for (int p = 0; p < int'(PayBytes); p++) begin
          slot_oh[k] = slot_oh[k] | (slot_oh[k-1][p] ? next_at[p] : '0);
        end
        slot_oh[k][EndPos] = slot_oh[k][EndPos] | slot_oh[k-1][EndPos];
      end
      for (int p = 0; p < int'(PayBytes); p++) begin
        if (slot_oh[k][p]) begin
          slot_hdr[k]  = slot_hdr[k] | hdr_at[p];
          slot_fits[k] = slot_fits[k] | fits_at[p];
          slot_pos[k]  = slot_pos[k] | PosW'(p);
          pad          = pad | pad_at[p];
        end
      end
      slot_rec[k] = !slot_oh[k][EndPos] && !pad;
    end
  end

  // ===========================================================================
  // Record data
  // ===========================================================================

  // Only the first two slots can complete in this flit, and the first slot
  // starts at an offset known from registers
  logic     [OffW-1:0] first_start;
  logic     [OffW-1:0] second_start;
  mc_cell_t            first_data;
  mc_cell_t            second_data;

  always_comb begin
    first_start = OffW'(first_pos) + OffW'(RecHdrBytes);
    second_start = OffW'(slot_pos[1]) + OffW'(RecHdrBytes);
    first_data = pay_window(acc_payload, first_start) &
        keep_mask(slot_hdr[0].len_m1, rec_is_release(slot_hdr[0]));
    second_data = pay_window(acc_payload, second_start) &
        keep_mask(slot_hdr[1].len_m1, rec_is_release(slot_hdr[1]));
  end

  // ===========================================================================
  // Complete records and the new partial
  // ===========================================================================

  logic    [1:0] out_valid;
  record_t [1:0] out_rec;
  logic          new_part;
  logic    [1:0] part_slot;
  logic          too_many;

  always_comb begin
    out_valid = '0;
    out_rec   = '0;
    new_part  = 1'b0;
    part_slot = '0;
    too_many  = 1'b0;

    if (part_valid_q) begin
      out_valid[0]    = 1'b1;
      out_rec[0].hdr  = part_hdr_q;
      out_rec[0].data = part_done;
      out_valid[1]    = slot_rec[0] && slot_fits[0];
      out_rec[1].hdr  = slot_hdr[0];
      out_rec[1].data = first_data;
      too_many        = slot_rec[0] && slot_fits[0] && slot_rec[1] && slot_fits[1];
      new_part        = slot_rec[0] ? !slot_fits[0] : 1'b0;
      if (slot_rec[0] && slot_fits[0] && slot_rec[1] && !slot_fits[1]) begin
        new_part  = 1'b1;
        part_slot = 2'd1;
      end
    end else begin
      out_valid[0]    = slot_rec[0] && slot_fits[0];
      out_rec[0].hdr  = slot_hdr[0];
      out_rec[0].data = first_data;
      out_valid[1]    = out_valid[0] && slot_rec[1] && slot_fits[1];
      out_rec[1].hdr  = slot_hdr[1];
      out_rec[1].data = second_data;
      too_many        = out_valid[1] && slot_rec[2] && slot_fits[2];
      if (slot_rec[0] && !slot_fits[0]) begin
        new_part = 1'b1;
      end else if (out_valid[0] && slot_rec[1] && !slot_fits[1]) begin
        new_part  = 1'b1;
        part_slot = 2'd1;
      end else if (out_valid[1] && slot_rec[2] && !slot_fits[2]) begin
        new_part  = 1'b1;
        part_slot = 2'd2;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid    <= '0;
      part_valid_q <= 1'b0;
      overrun      <= 1'b0;
    end else if (flush) begin
      rec_valid    <= '0;
      part_valid_q <= 1'b0;
      overrun      <= 1'b0;
    end else begin
      rec_valid <= acc_valid ? out_valid : 2'b00;
      overrun   <= acc_valid && too_many;
      if (acc_valid) part_valid_q <= new_part;
    end
  end

  // The channel copies split the load of the channel table reads in
  // mc_rxbuf. The block is kept, or synthesis would merge the copies back
  // into the record register.
  (* keep *)
  always_ff @(posedge clk) begin
    if (acc_valid) begin
      rec <= out_rec;
      for (int k = 0; k < int'(Copies); k++) begin
        rec_chan[k] <= {out_rec[1].hdr.chan, out_rec[0].hdr.chan};
      end
      if (new_part) begin
        part_hdr_q  <= slot_hdr[part_slot];
        part_skip_q <= SkipW'(slot_pos[part_slot] + PosW'(RecHdrBytes) - PosW'(TailLo));
        part_tail_q <= acc_payload[8*TailLo+:TailW];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A header never straddles, so a partial always completes in the next flit
  a_part_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid && part_valid_q |-> part_rem <= 6'(PayBytes));

  a_part_in_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid && new_part |-> slot_pos[part_slot] + PosW'(RecHdrBytes) >= PosW'(TailLo));

  a_two_ends :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> !too_many);

endmodule
