// ============================================================================
// equiv_txfmt.sv : original and mutated bkd_txfmt from the same inputs
// ============================================================================

module equiv_txfmt #(
    parameter int RDI_BYTES = 256
) (
    input logic                    lclk,
    input logic                    rst_n,
    input logic [             2:0] cfg_fmt,
    input logic                    cfg_retry,
    input logic [             1:0] lsm_session,
    input logic                    cfg_run,
    input logic                    dp_start,
    input logic                    arb_valid_a1,
    input logic [RDI_BYTES/64-1:0] arb_lanes_a1,
    input logic [ RDI_BYTES*8-1:0] arb_data_a1,
    input logic [RDI_BYTES/32-1:0] arb_kind_a1,
    input logic [RDI_BYTES/64-1:0] arb_stack_a1,
    input logic [RDI_BYTES/32-1:0] arb_protid_a1,
    input logic [ RDI_BYTES/8-1:0] arb_seq_a1,
    input logic                    arb_sof_a1,
    input logic                    arb_eof_a1,
    input logic [RDI_BYTES/64-1:0] arb_explicit_a1,
    input logic [RDI_BYTES/64-1:0] arb_hs_a1,
    input logic                    arb_pds_a1,
    input logic [             7:0] arb_pds_seq_a1,
    input logic                    arb_restart_a1,
    input logic                    rxs_ack_pend,
    input logic                    rxs_nak_sched,
    input logic [             7:0] rxs_good_seq
);

  `include "bkd_defs.vh"

  localparam int S = RDI_BYTES / 64;

  // Outputs of each copy
  logic                       ack_sent[2];
  logic [                2:0] nak_sent[2];
  logic                       valid   [2];
  logic [              S-1:0] lanes   [2];
  logic [S*BKD_LANE_BITS-1:0] data    [2];
  logic                       sof     [2];
  logic                       eof     [2];
  logic                       restart [2];
  logic                       pds     [2];
  logic [               15:0] pds_hdr [2];

  `define EQUIV_TXFMT_PORTS(copy) \
      .lclk            (lclk), \
      .rst_n           (rst_n), \
      .cfg_fmt         (cfg_fmt), \
      .cfg_retry       (cfg_retry), \
      .lsm_session     (lsm_session), \
      .cfg_run         (cfg_run), \
      .dp_start        (dp_start), \
      .arb_valid_a1    (arb_valid_a1), \
      .arb_lanes_a1    (arb_lanes_a1), \
      .arb_data_a1     (arb_data_a1), \
      .arb_kind_a1     (arb_kind_a1), \
      .arb_stack_a1    (arb_stack_a1), \
      .arb_protid_a1   (arb_protid_a1), \
      .arb_seq_a1      (arb_seq_a1), \
      .arb_sof_a1      (arb_sof_a1), \
      .arb_eof_a1      (arb_eof_a1), \
      .arb_explicit_a1 (arb_explicit_a1), \
      .arb_hs_a1       (arb_hs_a1), \
      .arb_pds_a1      (arb_pds_a1), \
      .arb_pds_seq_a1  (arb_pds_seq_a1), \
      .arb_restart_a1  (arb_restart_a1), \
      .rxs_ack_pend    (rxs_ack_pend), \
      .rxs_nak_sched   (rxs_nak_sched), \
      .rxs_good_seq    (rxs_good_seq), \
      .txf_ack_sent    (ack_sent[copy]), \
      .txf_nak_sent_cnt(nak_sent[copy]), \
      .txf_valid_f1    (valid[copy]), \
      .txf_lanes_f1    (lanes[copy]), \
      .txf_data_f1     (data[copy]), \
      .txf_sof_f1      (sof[copy]), \
      .txf_eof_f1      (eof[copy]), \
      .txf_restart_f1  (restart[copy]), \
      .txf_pds_f1      (pds[copy]), \
      .txf_pds_hdr_f1  (pds_hdr[copy])

  bkd_txfmt #(.RDI_BYTES(RDI_BYTES)) u_original (`EQUIV_TXFMT_PORTS(0));
  bkd_txfmt_mutant #(.RDI_BYTES(RDI_BYTES)) u_mutant (`EQUIV_TXFMT_PORTS(1));

  `undef EQUIV_TXFMT_PORTS

  // Reset state at the start
  logic started = 1'b0;
  logic fresh_q = 1'b0;

  always_ff @(posedge lclk) begin
    started <= 1'b1;
  end

  // Set from a cycle that clears the accumulators until the next flit beat
  always_ff @(posedge lclk) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else if (!cfg_run || dp_start) begin
      fresh_q <= 1'b1;
    end else if (u_original.txf_beat_valid) begin
      fresh_q <= 1'b0;
    end
  end

  // The output data register has no reset and powers up alike in both
  // copies. The arbiter drops a flit that dp_run cut, so the first beat after
  // dp_run rises or dp_start pulses always starts a flit.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_original.txf_data_q == u_mutant.txf_data_q);
    end
    if (fresh_q && u_original.txf_beat_valid) assume (arb_sof_a1);
  end

  // Outputs and every register match, except txf_acc1 from a clear to the
  // next flit beat
  always_comb begin
    assert (ack_sent[0] == ack_sent[1]);
    assert (nak_sent[0] == nak_sent[1]);
    assert (valid[0] == valid[1]);
    assert (lanes[0] == lanes[1]);
    assert (data[0] == data[1]);
    assert (sof[0] == sof[1]);
    assert (eof[0] == eof[1]);
    assert (restart[0] == restart[1]);
    assert (pds[0] == pds[1]);
    assert (pds_hdr[0] == pds_hdr[1]);

    assert (u_original.txf_next_beat == u_mutant.txf_next_beat);
    assert (u_original.txf_acc0 == u_mutant.txf_acc0);
    assert (fresh_q || (u_original.txf_acc1 == u_mutant.txf_acc1));
    assert (u_original.txf_prev_expl == u_mutant.txf_prev_expl);
    assert (u_original.txf_prev_seq == u_mutant.txf_prev_seq);
    assert (u_original.txf_fmt_f3 == u_mutant.txf_fmt_f3);
    assert (u_original.txf_fmt_f56 == u_mutant.txf_fmt_f56);
    assert (u_original.txf_fmt_flit == u_mutant.txf_fmt_flit);
    assert (u_original.txf_fmt_raw == u_mutant.txf_fmt_raw);
    assert (u_original.txf_fmt_lane == u_mutant.txf_fmt_lane);
    assert (u_original.txf_restart_q == u_mutant.txf_restart_q);
    assert (u_original.txf_pds_q == u_mutant.txf_pds_q);
    assert (u_original.txf_pds_hdr_q == u_mutant.txf_pds_hdr_q);
    assert (u_original.txf_valid_q == u_mutant.txf_valid_q);
    assert (u_original.txf_lanes_q == u_mutant.txf_lanes_q);
    assert (u_original.txf_sof_q == u_mutant.txf_sof_q);
    assert (u_original.txf_eof_q == u_mutant.txf_eof_q);
    assert (u_original.txf_ack_q == u_mutant.txf_ack_q);
    assert (u_original.txf_nak_q == u_mutant.txf_nak_q);
    assert (u_original.txf_data_q == u_mutant.txf_data_q);
  end

endmodule
