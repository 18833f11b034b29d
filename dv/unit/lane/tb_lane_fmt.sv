// =============================================================================
// tb_lane_fmt.sv : reference encoders for training words and markers
// =============================================================================

package tb_lane_fmt;

  localparam logic [3:0] TbTrainType = 4'hF;
  localparam logic [11:0] TbTrainPat = 12'hA5C;
  localparam logic [11:0] TbMarkerPat = 12'h3C9;
  localparam int unsigned TbSeenBit = 38;

  // CRC-8, polynomial 0x07, zero preset, most significant bit first
  function automatic logic [7:0] tb_crc8(logic [55:0] bits);
    logic [7:0] crc = 8'h00;
    for (int i = 55; i >= 0; i--) begin
      logic top = crc[7];
      crc = crc << 1;
      if (top ^ bits[i]) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  function automatic logic [63:0] tb_seal(logic [55:0] body);
    return {tb_crc8(body), body};
  endfunction

  function automatic logic [63:0] tb_train(int lane, int count, logic [27:0] msg);
    logic [55:0] body = '0;
    body[3:0]   = TbTrainType;
    body[15:4]  = TbTrainPat;
    body[18:16] = 3'(lane);
    body[27:20] = 8'(count);
    body[55:28] = msg;
    return tb_seal(body);
  endfunction

  function automatic logic [63:0] tb_marker(int lane);
    logic [55:0] body = '0;
    body[3:0]   = TbTrainType;
    body[15:4]  = TbMarkerPat;
    body[18:16] = 3'(lane);
    return tb_seal(body);
  endfunction

  function automatic logic tb_is_train(logic [63:0] word);
    return word[3:0] == TbTrainType && word[15:4] == TbTrainPat && !word[19] &&
        word[63:56] == tb_crc8(word[55:0]);
  endfunction

  // Message kind of a training-pattern word (0 training, 1 exchange), or -1
  function automatic int tb_kind(logic [63:0] word);
    return tb_is_train(word) ? int'(word[29:28]) : -1;
  endfunction

endpackage
