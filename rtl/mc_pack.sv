// =============================================================================
// mc_pack.sv : record packer into flit payloads
// =============================================================================

module mc_pack
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type rec_pair_t = mc_rec_pair_t,
    parameter type rec_t = mc_record_t,
    parameter type payload_t = mc_payload_t,
    localparam int unsigned N = CFG.channels
) (
    input  logic                 clk,
    /* verilator lint_off SYNCASYNCNET */
    // Reset also disables the assertions
    input  logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the initialization pulse matters here
    input  mc_link_ctl_t         link,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rec_pair_t            rec_in,
    output logic         [  1:0] lat_pop,
    output logic         [  1:0] bulk_pop,
    output logic         [N-1:0] bulk_busy,
    output logic                 pay_valid,
    input  logic                 pay_ready,
    output payload_t             pay_data
);

  localparam int unsigned RecBytes = RecHdrBytes + CellBytes;
  localparam int unsigned RecW = RecBytes * 8;
  localparam int unsigned SizeW = 6;
  localparam int unsigned PosW = 7;
  localparam int unsigned Heads = 3;
  localparam int unsigned Slots = 3;
  localparam int unsigned CountW = $clog2(CFG.pack_queue_depth + 1);
  localparam int unsigned ShiftW = 6;
  localparam int unsigned ChanIdxW = (N > 1) ? $clog2(N) : 1;

  typedef logic [RecW-1:0] bytes_t;
  typedef logic [SizeW-1:0] size_t;
  typedef logic [PosW-1:0] pos_t;
  typedef logic [1:0] index_t;
  typedef logic [ShiftW-1:0] shift_t;

  localparam pos_t PayEnd = pos_t'(PayBytes);
  localparam pos_t HdrRoom = pos_t'(PayBytes - RecHdrBytes);
  localparam pos_t ThirdFirst = pos_t'(PayBytes - RecBytes + 1);
  localparam int unsigned ThirdBytes = PayBytes - int'(ThirdFirst);
  localparam int unsigned ThirdShiftW = $clog2(int'(HdrRoom) - int'(ThirdFirst) + 1);

  // ===========================================================================
  // Input queues
  // ===========================================================================

  logic [1:0] lat_in_valid;
  logic [1:0] bulk_in_valid;
  logic [1:0] lat_pop_d;
  logic [1:0] bulk_pop_d;

  logic [Heads-1:0] lat_head_valid;
  bytes_t [Heads-1:0] lat_head_bytes;
  size_t [Heads-1:0] lat_head_size;
  logic [CountW-1:0] lat_count;
  logic [Heads-1:0] bulk_head_valid;
  bytes_t [Heads-1:0] bulk_head_bytes;
  size_t [Heads-1:0] bulk_head_size;
  logic [CountW-1:0] bulk_count;

  bytes_t [1:0] in_bytes;
  size_t [1:0] in_size;

  assign lat_in_valid  = (link.init || !rec_in.lat) ? 2'b00 : rec_in.valid;
  assign bulk_in_valid = (link.init || rec_in.lat) ? 2'b00 : rec_in.valid;

  // Records trimmed to their length, shared by both queues
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      if (rec_is_release(rec_in.rec[r].hdr)) in_size[r] = size_t'(RecHdrBytes);
      else in_size[r] = size_t'(rec_in.rec[r].hdr.len_m1) + size_t'(RecHdrBytes + 1);
      for (int b = 0; b < int'(RecBytes); b++) begin
        if (b < int'(RecHdrBytes)) in_bytes[r][8*b+:8] = rec_in.rec[r].hdr[8*b+:8];
        else if (b < int'(in_size[r]))
          in_bytes[r][8*b+:8] = rec_in.rec[r].data[8*(b-RecHdrBytes)+:8];
        else in_bytes[r][8*b+:8] = 8'h00;
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Channel occupancy of the latency queue is not needed by the scheduler
  mc_pack_queue #(
      .CFG (CFG),
      .BUSY(1'b0)
  ) u_lat_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (link.init),
      .in_valid  (lat_in_valid),
      .in_bytes  (in_bytes),
      .in_size   (in_size),
      .pop       (lat_pop_d),
      .head_valid(lat_head_valid),
      .head_bytes(lat_head_bytes),
      .head_size (lat_head_size),
      .count     (lat_count),
      .chan_busy ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  mc_pack_queue #(
      .CFG(CFG)
  ) u_bulk_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (link.init),
      .in_valid  (bulk_in_valid),
      .in_bytes  (in_bytes),
      .in_size   (in_size),
      .pop       (bulk_pop_d),
      .head_valid(bulk_head_valid),
      .head_bytes(bulk_head_bytes),
      .head_size (bulk_head_size),
      .count     (bulk_count),
      .chan_busy (bulk_busy)
  );

  // ===========================================================================
  // Partly emitted record
  // ===========================================================================

  // A record that crossed the last flit boundary stays at the head of its
  // queue. part_sent counts its bytes already emitted, header included.
  logic               part_valid;
  logic               part_lat;
  size_t              part_sent;

  // ===========================================================================
  // Slot order: partial record, then latency records, then bulk records
  // ===========================================================================

  logic   [Slots-1:0] slot_valid;
  logic   [Slots-1:0] slot_lat;
  index_t [Slots-1:0] slot_index;
  bytes_t [Slots-1:0] slot_bytes;
  pos_t   [Slots-1:0] slot_size;

  logic   [      1:0] lat_avail;
  logic   [      1:0] bulk_avail;
  logic               lat_skip;
  logic               bulk_skip;

  always_comb begin
    lat_avail  = 2'(lat_head_valid[0]) + 2'(lat_head_valid[1]) + 2'(lat_head_valid[2]);
    bulk_avail = 2'(bulk_head_valid[0]) + 2'(bulk_head_valid[1]) + 2'(bulk_head_valid[2]);
    lat_skip   = part_valid && part_lat;
    bulk_skip  = part_valid && !part_lat;

    for (int s = 0; s < int'(Slots); s++) begin
      int rank;
      int lat_left;
      int bulk_left;
      rank          = s - int'(part_valid);
      lat_left      = int'(lat_avail) - int'(lat_skip);
      bulk_left     = int'(bulk_avail) - int'(bulk_skip);
      slot_valid[s] = 1'b0;
      slot_lat[s]   = 1'b0;
      slot_index[s] = '0;
      if (part_valid && s == 0) begin
        slot_valid[s] = 1'b1;
        slot_lat[s]   = part_lat;
      end else if (rank < lat_left) begin
        slot_valid[s] = 1'b1;
        slot_lat[s]   = 1'b1;
        slot_index[s] = index_t'(rank + int'(lat_skip));
      end else if (rank < lat_left + bulk_left) begin
        slot_valid[s] = 1'b1;
        slot_index[s] = index_t'(rank - lat_left + int'(bulk_skip));
      end
    end
  end

  // Slot s takes latency head s - 1 or s, or a bulk head up to s, so the
  // selects are built from those heads alone
  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      slot_bytes[s] = '0;
      slot_size[s]  = '0;
      for (int h = 0; h < int'(Heads); h++) begin
        if (h >= s - 1 && h <= s && slot_lat[s] && slot_index[s] == index_t'(h)) begin
          slot_bytes[s] |= lat_head_bytes[h];
          slot_size[s] |= pos_t'(lat_head_size[h]);
        end
        if (h <= s && !slot_lat[s] && slot_index[s] == index_t'(h)) begin
          slot_bytes[s] |= bulk_head_bytes[h];
          slot_size[s] |= pos_t'(bulk_head_size[h]);
        end
      end
    end
  end

  // ===========================================================================
  // Placement
  // ===========================================================================

  // Slot 0 always ends in this flit and slot 1 always has room for its
  // header, because no record is longer than 34 bytes. Slot 2 is the third
  // record of the flit, so it may only start when it runs past the end.
  pos_t first_shift;
  pos_t second_pos;
  pos_t third_pos;
  logic [ThirdShiftW-1:0] third_offset;
  logic release_pair;
  logic second_take;
  logic second_ends;
  logic place_third;
  logic pack_go;

  // Only a release record is two bytes long, so the sizes find it without a
  // header decode. A release in slot 1 waits for the next payload when slot 0
  // holds one. Slot 2 would then start at byte 4 and cannot run past the end,
  // so it stays out as well.
  always_comb begin
    release_pair = slot_valid[1] && slot_size[0] == pos_t'(RecHdrBytes) &&
        slot_size[1] == pos_t'(RecHdrBytes);
    second_take = slot_valid[1] && !release_pair;
    first_shift = part_valid ? pos_t'(part_sent) : '0;
    second_pos = slot_size[0] - first_shift;
    third_pos = second_pos + slot_size[1];
    third_offset = ThirdShiftW'(second_pos + (slot_size[1] - ThirdFirst));
    second_ends = third_pos <= PayEnd;
    place_third = slot_valid[2] && second_ends && (third_pos <= HdrRoom) &&
        (third_pos + slot_size[2] > PayEnd);
    pack_go = slot_valid[0] && !link.init && (!pay_valid || pay_ready);
  end

  // ===========================================================================
  // Queue pops
  // ===========================================================================

  logic first_lat_end;
  logic first_bulk_end;
  logic second_lat_end;
  logic second_bulk_end;

  always_comb begin
    first_lat_end   = pack_go && slot_lat[0];
    first_bulk_end  = pack_go && !slot_lat[0];
    second_lat_end  = pack_go && second_take && second_ends && slot_lat[1];
    second_bulk_end = pack_go && second_take && second_ends && !slot_lat[1];
    lat_pop_d       = 2'(first_lat_end) + 2'(second_lat_end);
    bulk_pop_d      = 2'(first_bulk_end) + 2'(second_bulk_end);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_pop  <= '0;
      bulk_pop <= '0;
    end else begin
      lat_pop  <= lat_pop_d;
      bulk_pop <= bulk_pop_d;
    end
  end

  // ===========================================================================
  // Partial record update
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
      part_lat   <= 1'b0;
      part_sent  <= '0;
    end else if (link.init) begin
      part_valid <= 1'b0;
      part_lat   <= 1'b0;
      part_sent  <= '0;
    end else if (pack_go) begin
      if (place_third) begin
        part_valid <= 1'b1;
        part_lat   <= slot_lat[2];
        part_sent  <= size_t'(PayEnd - third_pos);
      end else if (second_take && !second_ends) begin
        part_valid <= 1'b1;
        part_lat   <= slot_lat[1];
        part_sent  <= size_t'(PayEnd - second_pos);
      end else begin
        part_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Byte shifters
  // ===========================================================================

  payload_t first_word;
  payload_t second_word;
  payload_t third_word;
  logic [ThirdBytes*8-1:0] third_seen;

  // Shift counts are cut to six bits, which is enough because the first
  // record is at most 34 bytes. A third record must run past the end, so it
  // starts between bytes 19 and 50 and its shifter covers only that range.
  assign third_seen = slot_bytes[2][ThirdBytes*8-1:0];

  always_comb begin
    first_word = payload_t'(slot_bytes[0]) >> {shift_t'(first_shift), 3'b000};
    second_word = second_take ? payload_t'(slot_bytes[1]) << {shift_t'(second_pos), 3'b000} : '0;
    third_word = place_third ?
        {third_seen, (int'(ThirdFirst) * 8)'(0)} << {third_offset, 3'b000} : '0;
  end

  // ===========================================================================
  // Payload register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pay_valid <= 1'b0;
    else if (link.init) pay_valid <= 1'b0;
    else if (pack_go) pay_valid <= 1'b1;
    else if (pay_ready) pay_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (pack_go) pay_data <= first_word | second_word | third_word;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_pay_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pay_valid && !pay_ready && !link.init |=> pay_valid && $stable(
      pay_data
  ));

  a_two_ends :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(lat_pop) + 3'(bulk_pop) <= 3'd2);

  a_part_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_valid |-> (part_lat ? lat_count : bulk_count) != '0);

  a_lat_after_bulk :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_in.lat && rec_in.valid[0] |-> !bulk_busy[rec_in.rec[0].hdr.chan[ChanIdxW-1:0]] &&
      (!rec_in.valid[1] || !bulk_busy[rec_in.rec[1].hdr.chan[ChanIdxW-1:0]]));

  a_slot_heads :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_index[0] == '0 && slot_index[1] <= index_t'(1) && slot_index[2] <= index_t'(2) &&
      (!slot_lat[2] || slot_index[2] >= index_t'(1)));

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid[0] |-> second_pos < pos_t'(1 << ShiftW) &&
      (!place_third || third_pos >= ThirdFirst && third_pos <= HdrRoom));

  a_part_header_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      part_valid |-> part_sent >= size_t'(RecHdrBytes) && pos_t'(part_sent) < slot_size[0]);

endmodule
