// =============================================================================
// mc_async_fifo.sv : Gray-pointer asynchronous FIFO
// =============================================================================

module mc_async_fifo #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned STAGES = 2,
    localparam int unsigned AddrW  = $clog2(DEPTH),
    localparam int unsigned PtrW   = AddrW + 1
) (
    input  logic             wclk,
    input  logic             wrst_n,
    input  logic             wvalid,
    output logic             wready,
    output logic             wempty,
    input  logic [WIDTH-1:0] wdata,
    input  logic             rclk,
    input  logic             rrst_n,
    output logic             rvalid,
    input  logic             rready,
    output logic [WIDTH-1:0] rdata
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("mc_async_fifo depth must be a power of two");
  end

  function automatic logic [PtrW-1:0] to_gray(logic [PtrW-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PtrW-1:0] from_gray(logic [PtrW-1:0] gray);
    logic [PtrW-1:0] value;
    value[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) value[i] = value[i+1] ^ gray[i];
    return value;
  endfunction

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic            write_alive;
  logic [PtrW-1:0] read_ptr;
  logic [PtrW-1:0] read_gray;
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] write_gray;
  logic [PtrW-1:0] read_gray_w;
  logic [PtrW-1:0] read_ptr_w;
  logic            full;
  logic            push;

  mc_sync_bus #(
      .WIDTH (PtrW),
      .STAGES(STAGES)
  ) u_read_ptr_sync (
      .clk  (wclk),
      .rst_n(wrst_n),
      .d    (read_gray),
      .q    (read_gray_w)
  );

  assign read_ptr_w = from_gray(read_gray_w);
  assign full = (write_ptr[AddrW-1:0] == read_ptr_w[AddrW-1:0]) &&
                (write_ptr[AddrW] != read_ptr_w[AddrW]);
  assign wready = write_alive && !full;

  // Empty as seen from the write side, which lags the reads
  assign wempty = write_ptr == read_ptr_w;
  assign push = wvalid && wready;

  always_ff @(posedge wclk or negedge wrst_n) begin
    if (!wrst_n) begin
      write_alive <= 1'b0;
      write_ptr   <= '0;
      write_gray  <= '0;
    end else begin
      write_alive <= 1'b1;
      if (push) begin
        write_ptr  <= write_ptr + 1'b1;
        write_gray <= to_gray(write_ptr + 1'b1);
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  mc_rf_dual_clock #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_mem (
      .wclk (wclk),
      .we   (push),
      .waddr(write_ptr[AddrW-1:0]),
      .wdata(wdata),
      .raddr(read_ptr[AddrW-1:0]),
      .rdata(rdata)
  );

  // ===========================================================================
  // Read side
  // ===========================================================================

  logic            read_alive;
  logic [PtrW-1:0] write_gray_r;
  logic            empty;
  logic            pop;

  mc_sync_bus #(
      .WIDTH (PtrW),
      .STAGES(STAGES)
  ) u_write_ptr_sync (
      .clk  (rclk),
      .rst_n(rrst_n),
      .d    (write_gray),
      .q    (write_gray_r)
  );

  assign empty  = write_gray_r == read_gray;
  assign rvalid = read_alive && !empty;
  assign pop    = rvalid && rready;

  always_ff @(posedge rclk or negedge rrst_n) begin
    if (!rrst_n) begin
      read_alive <= 1'b0;
      read_ptr   <= '0;
      read_gray  <= '0;
    end else begin
      read_alive <= 1'b1;
      if (pop) begin
        read_ptr  <= read_ptr + 1'b1;
        read_gray <= to_gray(read_ptr + 1'b1);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_overflow :
  assert property (@(posedge wclk) disable iff (!wrst_n) push |-> !full);

  a_no_underflow :
  assert property (@(posedge rclk) disable iff (!rrst_n) pop |-> !empty);

  a_write_gray_step :
  assert property (@(posedge wclk) disable iff (!wrst_n) $countones(
      write_gray ^ $past(write_gray)
  ) <= 1);

  a_read_gray_step :
  assert property (@(posedge rclk) disable iff (!rrst_n) $countones(
      read_gray ^ $past(read_gray)
  ) <= 1);

  a_rdata_stable :
  assert property (@(posedge rclk) disable iff (!rrst_n) rvalid && !rready |=> !rvalid || $stable(
      rdata
  ));

endmodule
