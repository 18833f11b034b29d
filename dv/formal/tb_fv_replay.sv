// =============================================================================
// tb_fv_replay.sv : random run of the replay proof harness
// =============================================================================

module tb_fv_replay;
  import mc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam mc_cfg_t CFG = CFG_FORMAL;
  localparam int SeqMod = 1 << CFG.seq_bits;
  localparam int PayloadW = 4;
  localparam int Cycles = 60000;
  localparam int RetrainEvery = 5000;
  localparam int AckDelay = 6;

  // ===========================================================================
  // Harness
  // ===========================================================================

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  int                          seed;

  mc_link_ctl_t                link;
  mc_ctrl_t                    ctrl;
  mc_ret_t                     ret;
  logic                        pay_valid;
  logic                        pay_ready;
  logic         [PayloadW-1:0] pay_data;
  logic                        txf_valid;
  logic                        txf_ready;
  logic                        txf_data;
  mc_seq_t                     txf_seq;
  logic         [PayloadW-1:0] txf_payload;
  logic                        retrain_req;

  always #5 clk = ~clk;

  fv_replay u_harness (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (link),
      .ctrl       (ctrl),
      .ret        (ret),
      .pay_valid  (pay_valid),
      .pay_ready  (pay_ready),
      .pay_data   (pay_data),
      .txf_valid  (txf_valid),
      .txf_ready  (txf_ready),
      .txf_data   (txf_data),
      .txf_seq    (txf_seq),
      .txf_payload(txf_payload),
      .retrain_req(retrain_req)
  );

  // ===========================================================================
  // Receiver model
  // ===========================================================================

  // The receiver accepts the flit it expects and drops a few on the way.
  // Delivered payloads are compared with the offered stream, in order.

  logic [PayloadW-1:0] offered   [       $];
  int                  expected;
  logic                nak_due;
  int                  ack_pipe  [AckDelay];
  int                  delivered;
  int                  naks;
  int                  drop_pct;

  always @(posedge clk) begin
    if (rst_n && !link.init) begin
      if (pay_valid && pay_ready) offered.push_back(pay_data);
      if (txf_valid && txf_ready && txf_data && ($urandom_range(99) >= drop_pct)) begin
        if (int'(txf_seq) == expected) begin
          if (offered.size() == 0) $fatal(1, "flit %0d delivered before it was offered", expected);
          if (txf_payload != offered[0])
            $fatal(1, "payload of flit %0d is %h, expected %h", expected, txf_payload, offered[0]);
          void'(offered.pop_front());
          expected = (expected + 1) % SeqMod;
          nak_due  = 1'b0;
          delivered++;
        end else if (((int'(txf_seq) - expected + SeqMod) % SeqMod) < SeqMod / 2) begin
          nak_due = 1'b1;
        end
      end
      for (int k = AckDelay - 1; k > 0; k--) ack_pipe[k] = ack_pipe[k-1];
      ack_pipe[0] = expected;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive_cycle(input int cycle);
    int phase;
    phase       = cycle % RetrainEvery;
    drop_pct    = ((cycle / 1000) % 3 == 1) ? 5 : 0;

    link.init   = 1'b0;
    link.resume = 1'b0;
    if (phase == RetrainEvery - 20) link.active = 1'b0;
    if (phase == RetrainEvery - 2) begin
      link.resume   = 1'b1;
      link.peer_exp = mc_seq_t'(expected);
    end
    if (phase == RetrainEvery - 1) link.active = 1'b1;

    txf_ready = link.active && ($urandom_range(9) != 0);
    pay_valid = $urandom_range(3) != 0;
    pay_data  = PayloadW'($urandom);

    ret       = '0;
    if (link.active && ($urandom_range(2) == 0)) begin
      ret.valid = 1'b1;
      ret.ack   = mc_seq_t'(ack_pipe[$urandom_range(AckDelay-1)]);
      ret.nak   = nak_due && ($urandom_range(3) == 0);
      if (ret.nak) nak_due = 1'b0;
      // Acknowledges outside the window must be ignored
      if ($urandom_range(49) == 0)
        ret.ack = mc_seq_t'((int'(u_harness.model_oldest) + SeqMod / 2 + $urandom_range(
            SeqMod / 2 - 1
        )) % SeqMod);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    expected  = 0;
    nak_due   = 1'b0;
    delivered = 0;
    naks      = 0;
    drop_pct  = 0;
    for (int k = 0; k < AckDelay; k++) ack_pipe[k] = 0;

    ctrl              = '0;
    ctrl.replay_timer = 16'(24 + $urandom_range(40));
    ctrl.replay_limit = 8'd8;
    link              = '0;
    ret               = '0;
    pay_valid         = 1'b0;
    pay_data          = '0;
    txf_ready         = 1'b0;

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    link.init = 1'b1;
    @(negedge clk);
    link.init   = 1'b0;
    link.active = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      drive_cycle(cycle);
      if (ret.nak) naks++;
    end
    @(negedge clk);
    pay_valid = 1'b0;
    ret       = '0;
    repeat (4) @(posedge clk);

    $display("tb_fv_replay: delivered %0d flits, %0d NAKs", delivered, naks);
    if (delivered < 5000) $fatal(1, "too few flits delivered: %0d", delivered);
    if (naks < 20) $fatal(1, "too few NAKs: %0d", naks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
