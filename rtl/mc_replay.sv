// =============================================================================
// mc_replay.sv : sequence numbers, replay buffer and go-back-N
// =============================================================================

module mc_replay
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_A,
    parameter type payload_t = mc_payload_t,
    parameter type txflit_t = mc_txflit_t,
    parameter type ret_t = mc_ret_t
) (
    input  logic         clk,
    /* verilator lint_off SYNCASYNCNET */
    // Reset also disables the assertions
    input  logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Widths and the credit fields of the return are not used here
    input  mc_link_ctl_t link,
    input  mc_ctrl_t     ctrl,
    input  ret_t         ret,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         pay_valid,
    output logic         pay_ready,
    input  payload_t     pay_data,
    output logic         txf_valid,
    input  logic         txf_ready,
    output txflit_t      txf,
    output logic         retrain_req,
    output logic         replay_evt,
    output logic         limit_evt
);

  localparam int unsigned SeqBits = CFG.seq_bits;
  localparam int unsigned Entries = CFG.replay_entries;
  localparam int unsigned Window = CFG.replay_window;
  localparam int unsigned AddrW = $clog2(Entries);
  localparam int unsigned LimitW = $bits(ctrl.replay_limit);
  localparam int unsigned CountW = LimitW + 1;
  localparam int unsigned TimerW = $bits(ctrl.replay_timer);

  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [TimerW-1:0] timer_t;

  // Sequence numbers map straight onto RAM entries
  if (Entries > (1 << SeqBits) || (1 << AddrW) != Entries || Window > Entries) begin : g_bad_cfg
    $error("replay entries must be a power of two within the sequence space");
  end

  // ===========================================================================
  // State
  // ===========================================================================

  seq_t   next_seq;  // N
  seq_t   oldest_seq;  // A
  seq_t   replay_seq;  // next flit to read, N outside a replay
  seq_t   read_seq;  // flit whose read data arrives this cycle
  logic   read_pending;
  count_t replay_count;
  timer_t timer;
  timer_t timer_limit;

  // ===========================================================================
  // Acknowledge and NAK
  // ===========================================================================

  seq_t   ack_seq;
  seq_t   ack_span;
  seq_t   outstanding;
  logic   ack_ok;
  logic   nak_goback;

  assign ack_seq = seq_t'(ret.ack);
  assign ack_span = ack_seq - oldest_seq;
  assign outstanding = next_seq - oldest_seq;
  assign ack_ok = ret.valid && link.active && !link.init && !link.resume && ack_span <= outstanding;
  assign nak_goback = ack_ok && ret.nak;

  // ===========================================================================
  // Resume after a retrain
  // ===========================================================================

  seq_t resume_seq;
  logic resume_ok;

  assign resume_seq = seq_t'(link.peer_exp);
  assign resume_ok  = (resume_seq - oldest_seq) <= outstanding;

  // ===========================================================================
  // Go-back-N
  // ===========================================================================

  seq_t oldest_new;
  logic progress;
  logic expire;
  logic goback;
  logic counted;
  logic redirect;
  seq_t target;
  seq_t replay_from;

  always_comb begin
    oldest_new = oldest_seq;
    if (link.resume && resume_ok) oldest_new = resume_seq;
    else if (ack_ok) oldest_new = ack_seq;
    progress = oldest_new != oldest_seq;

    expire = link.active && !link.init && !link.resume && outstanding != '0 &&
        timer >= timer_limit && !progress && !nak_goback;

    goback = 1'b0;
    counted = 1'b0;
    target = replay_seq;
    if (link.resume) begin
      goback = 1'b1;
      target = oldest_new;
    end else if (nak_goback) begin
      goback  = 1'b1;
      counted = ack_seq != next_seq;
      target  = ack_seq;
    end else if (expire) begin
      goback  = 1'b1;
      counted = 1'b1;
      target  = oldest_seq;
    end else if (progress && (replay_seq - oldest_seq) < ack_span) begin
      // An acknowledge beyond the read pointer cuts the replay short
      target = ack_seq;
    end

    redirect    = goback || (target != replay_seq);
    replay_from = redirect ? target : replay_seq;
  end

  // ===========================================================================
  // Flit choice
  // ===========================================================================

  logic read_released;
  logic take_pending;
  logic new_ok;
  logic load_new;
  logic reread;
  logic issue;

  // New data only outside a replay, decided from registers alone so that
  // the return path stays off the packer handshake. A payload taken in the
  // cycle of a go-back is resent with the replay.
  assign new_ok       = link.active && !link.init && replay_seq == next_seq && !read_pending &&
      outstanding < seq_t'(Window);

  // Drop read data of a flit acknowledged in this cycle. No redirect covers
  // it when the read pointer is already past the acknowledge. A resume
  // always redirects, so only the acknowledge is compared.
  assign read_released = ack_ok && (read_seq - oldest_seq) < ack_span;

  assign pay_ready = txf_ready && new_ok;
  assign load_new = pay_valid && pay_ready;
  assign take_pending = read_pending && !redirect && !read_released;

  // A read whose data is not taken is issued again, because the RAM output
  // is only valid in the cycle after a read.
  assign reread = take_pending && !txf_ready && !link.init;
  assign issue = !link.init && !load_new && !reread && replay_from != next_seq;

  // ===========================================================================
  // Replay RAM
  // ===========================================================================

  logic                 ram_ce;
  logic     [AddrW-1:0] ram_addr;
  payload_t             ram_rdata;

  always_comb begin
    ram_ce   = load_new || reread || issue;
    ram_addr = replay_from[AddrW-1:0];
    if (load_new) ram_addr = next_seq[AddrW-1:0];
    else if (reread) ram_addr = read_seq[AddrW-1:0];
  end

  mc_ram_sp #(
      .DEPTH(Entries),
      .WIDTH($bits(payload_t))
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (load_new),
      .addr (ram_addr),
      .wdata(pay_data),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq     <= '0;
      oldest_seq   <= '0;
      replay_seq   <= '0;
      read_seq     <= '0;
      read_pending <= 1'b0;
    end else if (link.init) begin
      next_seq     <= '0;
      oldest_seq   <= '0;
      replay_seq   <= '0;
      read_seq     <= '0;
      read_pending <= 1'b0;
    end else begin
      oldest_seq   <= oldest_new;
      read_pending <= issue || reread;
      if (load_new) next_seq <= next_seq + 1'b1;
      if (issue) begin
        read_seq   <= replay_from;
        replay_seq <= replay_from + 1'b1;
      end else if (load_new && !redirect) begin
        replay_seq <= next_seq + 1'b1;
      end else begin
        replay_seq <= replay_from;
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  txflit_t txf_q;

  // Reload while the link is down too. A flit held across a retrain would
  // otherwise go out ahead of the resume go-back and draw a needless NAK.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txf_q <= '0;
    end else if (link.init) begin
      txf_q <= '0;
    end else if (txf_ready || !link.active) begin
      if (take_pending) begin
        txf_q.data    <= 1'b1;
        txf_q.seq     <= mc_seq_t'(read_seq);
        txf_q.payload <= ram_rdata;
      end else if (load_new) begin
        txf_q.data    <= 1'b1;
        txf_q.seq     <= mc_seq_t'(next_seq);
        txf_q.payload <= pay_data;
      end else begin
        txf_q.data    <= 1'b0;
        txf_q.seq     <= mc_seq_t'(replay_from);
        txf_q.payload <= '0;
      end
    end
  end

  assign txf_valid = link.active;
  assign txf       = txf_q;

  // ===========================================================================
  // Replay timer
  // ===========================================================================

  logic timer_clear;

  assign timer_clear = link.init || link.resume || progress || goback || outstanding == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timer <= '0;
    else if (timer_clear) timer <= '0;
    else if (link.active && timer != '1) timer <= timer + 1'b1;
  end

  // The limit is taken when the timer restarts, so a write of REPLAY_TIMER
  // never moves the expiry of a timer that is already running.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timer_limit <= '1;
    else if (timer_clear) timer_limit <= ctrl.replay_timer;
  end

  // ===========================================================================
  // Replay limit
  // ===========================================================================

  count_t count_kept;
  count_t count_new;
  count_t limit;

  always_comb begin
    limit      = count_t'(ctrl.replay_limit);
    count_kept = (progress || link.resume) ? '0 : replay_count;
    count_new  = (counted && count_kept <= limit) ? count_kept + 1'b1 : count_kept;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_count <= '0;
      replay_evt   <= 1'b0;
      limit_evt    <= 1'b0;
    end else if (link.init) begin
      replay_count <= '0;
      replay_evt   <= 1'b0;
      limit_evt    <= 1'b0;
    end else begin
      replay_count <= count_new;
      replay_evt   <= goback && target != next_seq;
      limit_evt    <= replay_count <= limit && count_new > limit;
    end
  end

  assign retrain_req = link.active && replay_count > limit;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= seq_t'(Window));

  a_replay_inside :
  assert property (@(posedge clk) disable iff (!rst_n) (replay_seq - oldest_seq) <= outstanding);

  // Only flits still unacknowledged enter the output register
  a_load_unreleased :
  assert property (@(posedge clk) disable iff (!rst_n)
      txf_ready && !link.init && take_pending |-> (read_seq - oldest_new) < (next_seq - oldest_new));

  // The first flit offered after a resume carries the go-back point
  a_resume_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      link.resume && !link.init |=> !txf.data && (txf.seq == mc_seq_t'($past(
      replay_from
  ))));

  // A running timer keeps the limit it started with
  a_timer_limit_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !timer_clear |=> $stable(timer_limit));

  a_txf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      txf_valid && !txf_ready && !link.init |=> $stable(
      txf
  ));

endmodule
