// =============================================================================
// fv_replay.sv : go-back-N replay properties with a reference model
// =============================================================================

module fv_replay
  import mc_pkg::*;
#(
    parameter bit CheckPointers = 1'b1,
    parameter bit CheckData = 1'b1,
    parameter bit CheckOrder = 1'b1,
    parameter bit CheckBounds = 1'b1,
    parameter bit CheckResend = 1'b1,
    parameter bit CheckResume = 1'b1,
    parameter int unsigned BackBound = 2,
    parameter int unsigned NewBound = 24,
    parameter int unsigned TimerMin = 16,
    localparam mc_cfg_t CFG = CFG_FORMAL,
    localparam int unsigned PayloadW = 4,
    localparam int unsigned SeqBits = CFG.seq_bits
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  mc_link_ctl_t                link,
    input  mc_ctrl_t                    ctrl,
    input  mc_ret_t                     ret,
    input  logic                        pay_valid,
    output logic                        pay_ready,
    input  logic         [PayloadW-1:0] pay_data,
    output logic                        txf_valid,
    input  logic                        txf_ready,
    output logic                        txf_data,
    output mc_seq_t                     txf_seq,
    output logic         [PayloadW-1:0] txf_payload,
    output logic                        retrain_req
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned Window = CFG.replay_window;
  localparam int unsigned Entries = CFG.replay_entries;
  localparam int unsigned SeqCount = 1 << SeqBits;
  localparam int unsigned WaitW = 5;

  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [PayloadW-1:0] payload_t;
  typedef logic [WaitW-1:0] wait_t;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  seq_t                                 next_seq;
  seq_t                                 oldest_seq;
  seq_t                                 replay_seq;
  logic                                 read_pending;
  seq_t                                 read_seq;
  payload_t                             read_data;
  logic     [Entries-1:0][PayloadW-1:0] ram;

  fv_replay_core u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .link        (link),
      .ctrl        (ctrl),
      .ret         (ret),
      .pay_valid   (pay_valid),
      .pay_ready   (pay_ready),
      .pay_data    (pay_data),
      .txf_valid   (txf_valid),
      .txf_ready   (txf_ready),
      .txf_data    (txf_data),
      .txf_seq     (txf_seq),
      .txf_payload (txf_payload),
      .retrain_req (retrain_req),
      .next_seq    (next_seq),
      .oldest_seq  (oldest_seq),
      .replay_seq  (replay_seq),
      .read_pending(read_pending),
      .read_seq    (read_seq),
      .read_data   (read_data),
      .ram         (ram)
  );

  // ===========================================================================
  // Sequence model
  // ===========================================================================

  seq_t                    model_next;
  seq_t                    model_oldest;
  payload_t [SeqCount-1:0] sent_payload;

  logic                    load;
  logic                    sent;
  seq_t                    flit_seq;
  seq_t                    ack;
  seq_t                    outstanding;
  logic                    ack_valid;
  logic                    nak_valid;
  logic                    resume_valid;
  seq_t                    oldest_next;
  seq_t                    next_next;

  assign load = pay_valid && pay_ready;
  assign sent = txf_valid && txf_ready && txf_data;
  assign flit_seq = seq_t'(txf_seq);
  assign ack = seq_t'(ret.ack);
  assign outstanding = model_next - model_oldest;

  // An acknowledge counts only inside the sent window
  assign ack_valid    = ret.valid && link.active && !link.init && !link.resume &&
      (seq_t'(ack - model_oldest) <= outstanding);
  assign nak_valid = ack_valid && ret.nak;
  assign resume_valid = link.resume && (seq_t'(seq_t'(link.peer_exp) - model_oldest) <= outstanding);

  always_comb begin
    oldest_next = model_oldest;
    if (resume_valid) oldest_next = seq_t'(link.peer_exp);
    else if (ack_valid) oldest_next = ack;
    next_next = model_next + seq_t'(load);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_next   <= '0;
      model_oldest <= '0;
    end else if (link.init) begin
      model_next   <= '0;
      model_oldest <= '0;
    end else begin
      model_next   <= next_next;
      model_oldest <= oldest_next;
    end
  end

  // Payloads are datapath only, like the replay RAM
  always_ff @(posedge clk) begin
    if (load) sent_payload[model_next] <= pay_data;
  end

  // ===========================================================================
  // Order model
  // ===========================================================================

  // A data flit continues from the last one sent, or restarts where the
  // protocol allows it: the oldest unacknowledged flit, or the sequence of a
  // NAK or resume until a flit loaded after the request has resent it. Both
  // are sampled when the flit is loaded, because an acknowledge can pass a
  // read already under way.

  logic back_arm;
  seq_t back_target;
  logic back_q;
  seq_t back_to_q;
  logic back_done;
  logic back_open;
  seq_t expect_q;
  logic load_edge;
  seq_t load_oldest_q;
  seq_t load_release_q;
  seq_t load_limit_q;
  logic load_fresh_q;
  logic load_back_q;
  seq_t load_back_to_q;
  logic order_ok;
  logic released_ok;
  logic window_ok;

  always_comb begin
    back_arm    = 1'b0;
    back_target = '0;
    if (link.resume) begin
      back_arm    = 1'b1;
      back_target = oldest_next;
    end else if (nak_valid) begin
      back_arm    = 1'b1;
      back_target = ack;
    end
    back_done = sent && back_q && load_back_q && (load_back_to_q == back_to_q) &&
        (flit_seq == back_to_q);
    back_open = seq_t'(back_to_q - oldest_next) < seq_t'(next_next - oldest_next);
  end

  assign load_edge = txf_ready && !link.init;
  assign order_ok  = (flit_seq == expect_q) || (flit_seq == load_oldest_q) ||
      (load_back_q && (flit_seq == load_back_to_q)) || released_ok;

  // Released flits pass the order check and are caught by the window check
  assign released_ok = (seq_t'(load_release_q - flit_seq) >= seq_t'(1)) &&
      (seq_t'(load_release_q - flit_seq) <= seq_t'(Window));
  assign window_ok = seq_t'(flit_seq - load_release_q) < seq_t'(load_limit_q - load_release_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_q         <= 1'b0;
      back_to_q      <= '0;
      expect_q       <= '0;
      load_oldest_q  <= '0;
      load_release_q <= '0;
      load_limit_q   <= '0;
      load_fresh_q   <= 1'b0;
      load_back_q    <= 1'b0;
      load_back_to_q <= '0;
    end else if (link.init) begin
      back_q         <= 1'b0;
      back_to_q      <= '0;
      expect_q       <= '0;
      load_oldest_q  <= '0;
      load_release_q <= '0;
      load_limit_q   <= '0;
      load_fresh_q   <= 1'b0;
      load_back_q    <= 1'b0;
      load_back_to_q <= '0;
    end else begin
      if (sent) expect_q <= flit_seq + seq_t'(1);
      if (back_arm && (back_target != next_next)) begin
        back_q    <= 1'b1;
        back_to_q <= back_target;
      end else if (back_done) begin
        back_q <= 1'b0;
      end
      load_fresh_q <= load_edge;
      if (load_edge) begin
        load_oldest_q  <= model_oldest;
        load_release_q <= oldest_next;
        load_limit_q   <= next_next;
        load_back_q    <= back_q;
        load_back_to_q <= back_to_q;
      end
    end
  end

  // ===========================================================================
  // Resume model
  // ===========================================================================

  // The first flit taken after a resume carries the resume go-back point,
  // whatever acknowledges arrive before the framer takes it.

  logic resume_wait_q;
  seq_t resume_to_q;
  logic resume_first_ok;

  assign resume_first_ok = !(resume_wait_q && txf_valid && txf_ready) || (flit_seq == resume_to_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_wait_q <= 1'b0;
      resume_to_q   <= '0;
    end else if (link.init) begin
      resume_wait_q <= 1'b0;
      resume_to_q   <= '0;
    end else if (link.resume) begin
      resume_wait_q <= 1'b1;
      resume_to_q   <= oldest_next;
    end else if (txf_valid && txf_ready) begin
      resume_wait_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Progress model
  // ===========================================================================

  // Waits count cycles with txf_ready and the link up, and restart at any
  // new NAK or resume. A go-back target that has been acknowledged meanwhile
  // is no longer waited for.

  wait_t back_wait;
  wait_t new_wait;
  logic  steady;
  logic  new_blocked;

  assign steady      = txf_ready && link.active && !link.init && !link.resume && !nak_valid;
  assign new_blocked = pay_valid && !pay_ready && (outstanding < seq_t'(Window));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_wait <= '0;
      new_wait  <= '0;
    end else begin
      back_wait <= (steady && back_q && back_open && !back_done && (back_wait != '1)) ? back_wait + wait_t'(1) : '0;
      new_wait <= (steady && new_blocked && (new_wait != '1)) ? new_wait + wait_t'(1) : '0;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [SeqCount-1:0] known;
  seq_t                oldest_last_q;
  seq_t                release_step;
  logic                data_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) oldest_last_q <= '0;
    else oldest_last_q <= oldest_seq;
  end

  assign release_step = oldest_seq - oldest_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SeqCount; s++) known[s] <= 1'b0;
    end else if (link.init) begin
      for (int s = 0; s < SeqCount; s++) known[s] <= 1'b0;
    end else if (load) begin
      known[model_next] <= 1'b1;
    end
  end

  // Stored and in-flight payloads match the model
  logic stored_ok;
  logic inflight_ok;

  always_comb begin
    stored_ok = 1'b1;
    for (int s = 0; s < SeqCount; s++) begin
      if (seq_t'(seq_t'(s) - model_oldest) < outstanding) begin
        if (!known[s] || (ram[s%Entries] != sent_payload[s])) stored_ok = 1'b0;
      end
    end
  end

  assign inflight_ok = !read_pending || (known[read_seq] && (read_data == sent_payload[read_seq]));

  assign data_ok = (mc_seq_t'(flit_seq) == txf_seq) && known[flit_seq] &&
      (txf_payload == sent_payload[flit_seq]);

`ifdef FORMAL

  // ===========================================================================
  // Solver form: immediate checks on the current state
  // ===========================================================================

  logic     started = 1'b0;
  mc_ctrl_t past_ctrl;
  logic     past_live;
  logic     past_load;
  seq_t     past_next;
  seq_t     past_oldest;
  payload_t past_pay_data;
  logic     past_ignored;
  logic     past_active;
  logic     past_pulse;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk) past_ctrl <= ctrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_live     <= 1'b0;
      past_load     <= 1'b0;
      past_next     <= '0;
      past_oldest   <= '0;
      past_pay_data <= '0;
      past_ignored  <= 1'b0;
      past_active   <= 1'b0;
      past_pulse    <= 1'b0;
    end else begin
      past_live     <= !link.init;
      past_load     <= load;
      past_next     <= next_seq;
      past_oldest   <= oldest_seq;
      past_pay_data <= pay_data;
      past_ignored  <= !link.init && !resume_valid && !ack_valid;
      past_active   <= link.active;
      past_pulse    <= link.init || link.resume;
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (ctrl == past_ctrl);
    assume (ctrl.replay_timer >= 16'(TimerMin));
    if (rst_n) begin
      assume (!txf_ready || (link.active && !link.init));
      assume (!(link.init && link.resume));
      if (link.init || link.resume) assume (!link.active);
      if (past_pulse) assume (link.active);
      if (link.active && !past_active) assume (past_pulse);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (CheckPointers) begin
        assert (next_seq == model_next);
        assert (oldest_seq == model_oldest);
        assert (outstanding <= seq_t'(Window));
        assert (seq_t'(replay_seq - model_oldest) <= outstanding);
        if (past_ignored) assert (oldest_seq == past_oldest);
        if (past_live) assert (release_step <= seq_t'(past_next - past_oldest));
        if (past_load)
          assert (txf_data && (flit_seq == past_next) && (txf_payload == past_pay_data));
      end
      if (CheckData) begin
        assert (stored_ok);
        assert (inflight_ok);
        if (txf_data) assert (data_ok);
      end
      if (CheckOrder && sent) assert (order_ok);
      if (CheckBounds) begin
        assert (back_wait <= wait_t'(BackBound));
        assert (new_wait <= wait_t'(NewBound));
      end
      if (CheckResend && load_fresh_q && txf_data) assert (window_ok);
      if (CheckResume) assert (resume_first_ok);
    end
  end

`else

  // ===========================================================================
  // Simulation form: concurrent assertions
  // ===========================================================================

  assume property (@(posedge clk) disable iff (!rst_n) $stable(ctrl));

  assume property (@(posedge clk) disable iff (!rst_n) ctrl.replay_timer >= 16'(TimerMin));

  // Framer and link training contract
  assume property (@(posedge clk) disable iff (!rst_n) txf_ready |-> link.active && !link.init);

  assume property (@(posedge clk) disable iff (!rst_n) !(link.init && link.resume));

  assume property (@(posedge clk) disable iff (!rst_n)
      link.init || link.resume |-> !link.active ##1 link.active);

  // verilog_format: off
  assume property (@(posedge clk) disable iff (!rst_n)
      !link.active ##1 link.active |-> $past(link.init || link.resume));
  // verilog_format: on

  if (CheckPointers) begin : g_pointers
    assert property (@(posedge clk) disable iff (!rst_n)
        (next_seq == model_next) && (oldest_seq == model_oldest));

    assert property (@(posedge clk) disable iff (!rst_n) outstanding <= seq_t'(Window));

    assert property (@(posedge clk) disable iff (!rst_n)
        seq_t'(replay_seq - model_oldest) <= outstanding);

    // verilog_format: off
    assert property (@(posedge clk) disable iff (!rst_n)
        !link.init && !resume_valid && !ack_valid |=> $stable(oldest_seq));

    assert property (@(posedge clk) disable iff (!rst_n)
        !link.init |=> release_step <= $past(outstanding));

    assert property (@(posedge clk) disable iff (!rst_n)
        load |=> txf_data && (flit_seq == $past(next_seq)) && (txf_payload == $past(pay_data)));
    // verilog_format: on
  end

  if (CheckData) begin : g_data
    assert property (@(posedge clk) disable iff (!rst_n) stored_ok && inflight_ok);

    assert property (@(posedge clk) disable iff (!rst_n) txf_data |-> data_ok);
  end

  if (CheckOrder) begin : g_order
    assert property (@(posedge clk) disable iff (!rst_n) sent |-> order_ok);
  end

  if (CheckBounds) begin : g_bounds
    assert property (@(posedge clk) disable iff (!rst_n) back_wait <= wait_t'(BackBound));

    assert property (@(posedge clk) disable iff (!rst_n) new_wait <= wait_t'(NewBound));
  end

  if (CheckResend) begin : g_resend
    assert property (@(posedge clk) disable iff (!rst_n) load_fresh_q && txf_data |-> window_ok);
  end

  if (CheckResume) begin : g_resume
    assert property (@(posedge clk) disable iff (!rst_n) resume_first_ok);
  end

`endif

endmodule
