// =============================================================================
// mc_sync_handshake.sv : held-data toggle handshake between clocks
// =============================================================================

module mc_sync_handshake #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [WIDTH-1:0] src_data,
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,
    input  logic             dst_ready,
    output logic [WIDTH-1:0] dst_data
);

  // ===========================================================================
  // Source side
  // ===========================================================================

  logic             src_alive;
  logic             acknowledge;
  logic             request;
  logic             acknowledge_s;
  logic [WIDTH-1:0] hold;
  logic             src_take;

  mc_sync_bit #(
      .STAGES   (STAGES),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (acknowledge),
      .q    (acknowledge_s)
  );

  assign src_ready = src_alive && (request == acknowledge_s);
  assign src_take  = src_valid && src_ready;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_alive <= 1'b0;
      request   <= 1'b0;
      hold      <= '0;
    end else begin
      src_alive <= 1'b1;
      if (src_take) begin
        request <= !request;
        hold    <= src_data;
      end
    end
  end

  // ===========================================================================
  // Destination side
  // ===========================================================================

  logic request_d;

  mc_sync_bit #(
      .STAGES   (STAGES),
      .RESET_VAL(1'b0)
  ) u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (request),
      .q    (request_d)
  );

  // The held word has been stable for the synchronizer delay when the
  // toggle arrives, so it is read directly in the destination clock.
  assign dst_valid = request_d != acknowledge;
  assign dst_data  = hold;

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) acknowledge <= 1'b0;
    else if (dst_valid && dst_ready) acknowledge <= !acknowledge;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_hold_stable :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !src_ready && src_alive |=> $stable(
      hold
  ));

  a_dst_stable :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
      dst_valid && !dst_ready |=> dst_valid);

endmodule
