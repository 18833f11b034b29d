// =============================================================================
// tb_pkg.sv : testbench classes for the build A top
// =============================================================================

package tb_pkg;
  import mc_pkg::*;

  import "DPI-C" function int tb_flit_crc(input bit [CrcLo-1:0] flit);

  longint tb_cycle;

  function automatic void tb_fail(string msg);
    $display("[%0d] ERROR %s", tb_cycle, msg);
    $fatal(1, "TEST FAILED");
  endfunction

  typedef class tb_wire_monitor;
  typedef class tb_lane_model;

  // ===========================================================================
  // Lane words
  // ===========================================================================

  localparam bit [11:0]   TrainPattern   = 12'hA5C;
  localparam bit [11:0]   MarkerPattern  = 12'h3C9;
  localparam int unsigned MarkerInterval = CFG_A.marker_interval;

  typedef enum int {
    ColNone,
    ColUnknown,
    ColTrain,
    ColMarker,
    ColFlit
  } tb_col_e;

  // CRC-8, polynomial 0x07, preset zero, over bits 55:0 from bit 55 down
  function automatic bit [7:0] tb_lane_check(bit [55:0] body);
    bit [7:0] crc = '0;
    for (int i = 55; i >= 0; i--) begin
      bit feedback = crc[7] ^ body[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc ^= 8'h07;
    end
    return crc;
  endfunction

  function automatic bit [LaneW-1:0] tb_marker_word(int unsigned lane);
    bit [55:0] body = {37'd0, 3'(lane), MarkerPattern, 4'hF};
    return {tb_lane_check(body), body};
  endfunction

  function automatic bit [LaneW-1:0] tb_training_word(int unsigned lane, bit [7:0] count,
                                                      bit [27:0] message);
    bit [55:0] body = {message, count, 1'b0, 3'(lane), TrainPattern, 4'hF};
    return {tb_lane_check(body), body};
  endfunction

  // Message kind of a lane word, 0 for a training word and 1 for an exchange
  // word, or -1 for a word without the training pattern and a good CRC-8
  function automatic int tb_word_kind(bit [LaneW-1:0] word);
    if (word[3:0] != 4'hF || word[15:4] != TrainPattern ||
        word[63:56] != tb_lane_check(word[55:0]))
      return -1;
    return int'(word[29:28]);
  endfunction

  // Kind of the first valid lane of a column, -1 when no lane is valid
  function automatic int tb_column_kind(bit [FlitW-1:0] column, bit [Lanes-1:0] valid);
    for (int n = 0; n < Lanes; n++) if (valid[n]) return tb_word_kind(column[n*LaneW+:LaneW]);
    return -1;
  endfunction

`include "tb_packet.svh"
`include "tb_model.svh"
`include "tb_axis.svh"
`include "tb_apb.svh"
`include "tb_wire.svh"
`include "tb_lane.svh"
`include "tb_env.svh"

endpackage
