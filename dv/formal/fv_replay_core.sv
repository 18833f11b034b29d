// =============================================================================
// fv_replay_core.sv : mc_replay at CFG_FORMAL with a narrow payload
// =============================================================================

module fv_replay_core
  import mc_pkg::*;
#(
    parameter mc_cfg_t CFG = CFG_FORMAL,
    parameter int unsigned PayloadW = 4,
    localparam int unsigned SeqBits = CFG.seq_bits,
    localparam int unsigned Entries = CFG.replay_entries
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  mc_link_ctl_t                              link,
    input  mc_ctrl_t                                  ctrl,
    input  mc_ret_t                                   ret,
    input  logic                                      pay_valid,
    output logic                                      pay_ready,
    input  logic         [PayloadW-1:0]               pay_data,
    output logic                                      txf_valid,
    input  logic                                      txf_ready,
    output logic                                      txf_data,
    output mc_seq_t                                   txf_seq,
    output logic         [PayloadW-1:0]               txf_payload,
    output logic                                      retrain_req,
    output logic         [ SeqBits-1:0]               next_seq,
    output logic         [ SeqBits-1:0]               oldest_seq,
    output logic         [ SeqBits-1:0]               replay_seq,
    output logic                                      read_pending,
    output logic         [ SeqBits-1:0]               read_seq,
    output logic         [PayloadW-1:0]               read_data,
    output logic         [ Entries-1:0][PayloadW-1:0] ram
);

  // ===========================================================================
  // Narrow flit
  // ===========================================================================

  typedef logic [PayloadW-1:0] payload_t;

  typedef struct packed {
    logic     data;
    mc_seq_t  seq;
    payload_t payload;
  } txflit_t;

  txflit_t txf;

  // Event pulses only feed the counters in mc_csr
  /* verilator lint_off UNUSEDSIGNAL */
  logic    replay_evt;
  logic    limit_evt;
  /* verilator lint_on UNUSEDSIGNAL */

  mc_replay #(
      .CFG      (CFG),
      .payload_t(payload_t),
      .txflit_t (txflit_t)
  ) u_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (link),
      .ctrl       (ctrl),
      .pay_valid  (pay_valid),
      .pay_ready  (pay_ready),
      .pay_data   (pay_data),
      .ret        (ret),
      .txf_valid  (txf_valid),
      .txf_ready  (txf_ready),
      .txf        (txf),
      .retrain_req(retrain_req),
      .replay_evt (replay_evt),
      .limit_evt  (limit_evt)
  );

  assign txf_data     = txf.data;
  assign txf_seq      = txf.seq;
  assign txf_payload  = txf.payload;

  // Pointer taps
  assign next_seq     = u_replay.next_seq;
  assign oldest_seq   = u_replay.oldest_seq;
  assign replay_seq   = u_replay.replay_seq;
  assign read_pending = u_replay.read_pending;
  assign read_seq     = u_replay.read_seq;
  assign read_data    = u_replay.ram_rdata;

  // Replay RAM contents
  always_comb begin
    for (int e = 0; e < Entries; e++) ram[e] = u_replay.u_ram.g_flops.mem[e];
  end

endmodule
