// =============================================================================
// tb_trainb_sideband.sv : frame-level sideband model for build B training
// =============================================================================

module tb_trainb_sideband
  import mc_pkg::*;
(
    input logic clk,
    input logic rx_rst_n,
    input logic tx_rst_n,

    // Receiving end
    input logic         train_en,
    input mc_sb_train_t train_body,

    // Transmitting end
    output logic         train_valid,
    output mc_sb_train_t train_out,
    output logic         normal_valid,

    input  logic        drop,           // frames lost to CRC errors
    input  logic [1:0]  reserved_kind,  // kind given to training frames, 0 none
    output int unsigned train_frames,
    output int unsigned dropped,
    output int unsigned reserved_frames
);

  // A 64 ns frame is 21 or 22 core cycles, and a frame reaches the core of
  // the transmitting end about one frame and a clock crossing after its start.
  localparam int unsigned Delay = 34;

  typedef struct {
    bit           train;
    mc_sb_train_t body;
    longint       due;
  } frame_t;

  frame_t      queue[$];
  longint      cycle;
  int unsigned phase;
  int unsigned frame_len;

  initial begin
    cycle           = 0;
    phase           = 0;
    frame_len       = 21;
    train_frames    = 0;
    dropped         = 0;
    reserved_frames = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    train_valid  <= 1'b0;
    normal_valid <= 1'b0;

    // Frame start: the framer samples the training level and body
    if (phase == 0) begin
      frame_len = (frame_len == 21) ? 22 : 21;
      if (rx_rst_n) begin
        if (train_en) train_frames++;
        if (drop) dropped++;
        else queue.push_back('{train: train_en, body: train_body, due: cycle + Delay});
      end
    end
    phase = (phase + 1) % frame_len;

    // The deframer's clock crossing is cleared by a reset of the transmitting end
    if (!tx_rst_n) queue.delete();
    else if (queue.size() != 0 && queue[0].due <= cycle) begin
      frame_t frame;
      frame = queue.pop_front();

      // Training frames turned into reserved frames on delivery, seen set
      if (reserved_kind != 2'd0 && frame.train && frame.body.kind == 2'd0) begin
        frame.body.kind = reserved_kind;
        frame.body.seen = 1'b1;
        reserved_frames++;
      end

      train_valid  <= frame.train;
      train_out    <= frame.body;
      normal_valid <= !frame.train;
    end
  end

endmodule
