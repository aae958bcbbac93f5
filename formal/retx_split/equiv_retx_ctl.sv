// ============================================================================
// equiv_retx_ctl.sv : reference and split bkd_retx_ctl from the same inputs
// ============================================================================

module equiv_retx_ctl #(
    parameter int RDI_BYTES   = 256,
    parameter int RETRY_DEPTH = 8,
    parameter int STACKS      = 2
) (
    input logic                      lclk,
    input logic                      rst_n,
    input logic [               2:0] cfg_fmt,
    input logic                      cfg_retry,
    input logic                      cfg_run,
    input logic                      dp_run,
    input logic                      dp_start,
    input logic                      lsm_clear,
    input logic [               3:0] csr_replay_limit,
    input logic [               3:0] csr_retrain_limit,
    input logic [               3:0] csr_flit_time,
    input logic                      arb_valid_a1,
    input logic [  RDI_BYTES/64-1:0] arb_lanes_a1,
    input logic [2*RDI_BYTES/64-1:0] arb_kind_a1,
    input logic [  RDI_BYTES/64-1:0] arb_stack_a1,
    input logic [8*RDI_BYTES/64-1:0] arb_seq_a1,
    input logic [  RDI_BYTES/64-1:0] arb_hs_a1,
    input logic                      arb_sof_a1,
    input logic                      arb_eof_a1,
    input logic                      rdi_xfer,
    input logic [   8*RDI_BYTES-1:0] rdi_data,
    input logic                      rxs_ack_valid,
    input logic                      rxs_ack_nak,
    input logic [               7:0] rxs_ack_seq,
    input logic [               2:0] rxs_nak_cnt
);

  `include "bkd_defs.vh"

  localparam int POS_W = $clog2(4 * RETRY_DEPTH);
  localparam int S = RDI_BYTES / 64;
  localparam int WORDS = BKD_BLOCK_BYTES / 4;
  localparam int HDR_WORD_F3 = (BKD_HDR_OFS_F3 % BKD_BLOCK_BYTES) / 4;

  // ==========================================================================
  // Handshake NOP tag
  // ==========================================================================
  // The reference finds a departing handshake NOP by its header bits in the
  // RDI output register. The current copy takes the packer's tag instead,
  // which is given here on exactly the lanes where the reference finds one.
  logic [S-1:0] hs_tag;

  always_comb begin
    logic [15:0] hdr;
    logic        place;
    for (int lane = 0; lane < S; lane++) begin
      hs_tag[lane] = 1'b0;
      for (int word = 0; word < WORDS; word++) begin
        hdr = rdi_data[8*(lane*BKD_BLOCK_BYTES+4*word)+:16];
        place = u_reference.rtx_f2_q || ((word == HDR_WORD_F3) && u_reference.rtx_f3_q) ||
            ((word == 0) && !u_reference.rtx_f3_q);
        if (place && (hdr[BKD_HB0_PROTID_HI:BKD_HB0_PROTID_LO] == BKD_PROTID_ADAPTER) &&
            hdr[BKD_HB0_STACK] && !hdr[BKD_HB0_PDS] &&
            (hdr[BKD_HB1_PDSMK_HI+8:BKD_HB1_PDSMK_LO+8] == 2'b00))
          hs_tag[lane] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs of each copy
  // ==========================================================================
  logic [       7:0] next_seq        [2];
  logic              room            [2];
  logic              hs              [2];
  logic              hs_nop          [2];
  logic              retrain_req     [2];
  logic              empty           [2];
  logic [STACKS-1:0] stack_pend      [2];
  logic              ce_replay       [2];
  logic              ue_limit        [2];
  logic [       2:0] nak_rx_ref;
  logic [       3:0] nak_rx_cur;
  logic [       7:0] old_left;
  logic              unused_old_left;

  assign unused_old_left = ^old_left;
  logic             buf_en    [2];
  logic             decide    [2];
  logic             decide_now[2];
  logic [      7:0] old_seq   [2];
  logic [POS_W-1:0] old_pos   [2];
  logic             f2        [2];
  logic [      7:0] new_seq   [2];
  logic             wr_open   [2];

  `define EQUIV_RETX_PORTS(copy) \
      .lclk                (lclk), \
      .rst_n               (rst_n), \
      .cfg_fmt             (cfg_fmt), \
      .cfg_retry           (cfg_retry), \
      .cfg_run             (cfg_run), \
      .dp_run              (dp_run), \
      .dp_start            (dp_start), \
      .lsm_clear           (lsm_clear), \
      .csr_replay_limit    (csr_replay_limit), \
      .csr_retrain_limit   (csr_retrain_limit), \
      .arb_valid_a1        (arb_valid_a1), \
      .arb_lanes_a1        (arb_lanes_a1), \
      .arb_kind_a1         (arb_kind_a1), \
      .arb_stack_a1        (arb_stack_a1), \
      .arb_seq_a1          (arb_seq_a1), \
      .arb_hs_a1           (arb_hs_a1), \
      .arb_sof_a1          (arb_sof_a1), \
      .arb_eof_a1          (arb_eof_a1), \
      .rdi_xfer            (rdi_xfer), \
      .rxs_ack_valid       (rxs_ack_valid), \
      .rxs_ack_nak         (rxs_ack_nak), \
      .rxs_ack_seq         (rxs_ack_seq), \
      .rtx_next_seq        (next_seq[copy]), \
      .rtx_room            (room[copy]), \
      .rtx_hs              (hs[copy]), \
      .rtx_hs_nop          (hs_nop[copy]), \
      .rtx_retrain_req     (retrain_req[copy]), \
      .rtx_empty           (empty[copy]), \
      .rtx_stack_pend      (stack_pend[copy]), \
      .rtx_ce_replay       (ce_replay[copy]), \
      .rtx_ue_retrain_limit(ue_limit[copy]), \
      .rtx_buf_en          (buf_en[copy]), \
      .rtx_decide          (decide[copy]), \
      .rtx_decide_now      (decide_now[copy]), \
      .rtx_old_seq         (old_seq[copy]), \
      .rtx_old_pos         (old_pos[copy]), \
      .rtx_f2              (f2[copy]), \
      .rtx_new_seq         (new_seq[copy]), \
      .rtx_wr_open         (wr_open[copy])

  bkd_retx_ctl_reference #(
      .RDI_BYTES  (RDI_BYTES),
      .RETRY_DEPTH(RETRY_DEPTH),
      .STACKS     (STACKS)
  ) u_reference (
      .rdi_data      (rdi_data),
      .csr_flit_time (csr_flit_time),
      .rxs_nak_cnt   (rxs_nak_cnt),
      .rtx_nak_rx_cnt(nak_rx_ref),
      `EQUIV_RETX_PORTS(0)
  );

  bkd_retx_ctl #(
      .RDI_BYTES  (RDI_BYTES),
      .RETRY_DEPTH(RETRY_DEPTH),
      .STACKS     (STACKS)
  ) u_current (
      .txp_hs_p1     (hs_tag),
      .csr_flit_time ({csr_flit_time, 1'b0}),
      .rxs_nak_cnt   ({1'b0, rxs_nak_cnt}),
      .rtx_nak_rx_cnt(nak_rx_cur),
      .rtx_old_left  (old_left),
      `EQUIV_RETX_PORTS(1)
  );

  `undef EQUIV_RETX_PORTS

  // ==========================================================================
  // Start
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge lclk) begin
    started <= 1'b1;
  end

  // The current copy counts the flit time in half-lclk, so it takes twice
  // the reference's value, which the register never leaves at 0
  always_comb begin
    if (!started) assume (!rst_n);
    assume (csr_flit_time != 4'd0);
  end

  // ==========================================================================
  // Outputs and registers match
  // ==========================================================================
  // The register checks make the output checks inductive
  always_comb begin
    assert (next_seq[0] == next_seq[1]);
    assert (room[0] == room[1]);
    assert (hs[0] == hs[1]);
    assert (hs_nop[0] == hs_nop[1]);
    assert (retrain_req[0] == retrain_req[1]);
    assert (empty[0] == empty[1]);
    assert (stack_pend[0] == stack_pend[1]);
    assert (ce_replay[0] == ce_replay[1]);
    assert (ue_limit[0] == ue_limit[1]);
    assert ({1'b0, nak_rx_ref} == nak_rx_cur);
    assert (buf_en[0] == buf_en[1]);
    assert (decide[0] == decide[1]);
    assert (decide_now[0] == decide_now[1]);
    assert (old_seq[0] == old_seq[1]);
    assert (old_pos[0] == old_pos[1]);
    assert (f2[0] == f2[1]);
    assert (new_seq[0] == new_seq[1]);
    assert (wr_open[0] == wr_open[1]);

    assert (u_reference.rtx_bypass_q == u_current.rtx_bypass_q);
    assert (u_reference.rtx_on_q == u_current.rtx_on_q);
    assert (u_reference.rtx_f2_q == u_current.rtx_f2_q);
    assert (u_reference.rtx_f3_q == u_current.rtx_f3_q);
    assert (u_reference.rtx_next_q == u_current.rtx_next_q);
    assert (u_reference.rtx_base_q == u_current.rtx_base_q);
    assert (u_reference.rtx_top_q == u_current.rtx_top_q);
    assert (u_reference.rtx_old_pos_q == u_current.rtx_old_pos_q);
    assert (u_reference.rtx_unacked_q == u_current.rtx_unacked_q);
    assert (u_reference.rtx_room_q == u_current.rtx_room_q);
    assert (u_reference.rtx_open_q == u_current.rtx_open_q);
    assert (u_reference.rtx_open_seq_q == u_current.rtx_open_seq_q);
    assert (u_reference.rtx_nak_valid_q == u_current.rtx_nak_valid_q);
    assert (u_reference.rtx_nak_seq_q == u_current.rtx_nak_seq_q);
    assert (u_reference.rtx_replay_cnt_q == u_current.rtx_replay_cnt_q);
    assert (u_reference.rtx_retrain_cnt_q == u_current.rtx_retrain_cnt_q);
    assert (u_reference.rtx_timer_q == u_current.rtx_timer_q);
    assert ({u_reference.rtx_tick_cnt_q, 1'b0} == u_current.rtx_tick_cnt_q);
    assert (u_reference.rtx_sent_q == u_current.rtx_sent_q);
    assert (u_reference.rtx_retrain_req_q == u_current.rtx_retrain_req_q);
    assert (u_reference.rtx_ue_q == u_current.rtx_ue_q);
    assert (u_reference.rtx_ce_replay_q == u_current.rtx_ce_replay_q);
    assert (u_reference.rtx_early_q == u_current.rtx_early_q);
    assert (u_reference.rtx_early_nak_q == u_current.rtx_early_nak_q);
    assert (u_reference.rtx_early_seq_q == u_current.rtx_early_seq_q);
    assert (u_reference.rtx_escalated_q == u_current.rtx_escalated_q);
    assert (u_reference.rtx_pend_q == u_current.rtx_pend_q);
    assert (u_reference.rtx_last_seq_q == u_current.rtx_last_seq_q);
    assert (u_reference.rtx_hs_q == u_current.u_hs.rtx_hs_q);
    assert (u_reference.rtx_hs_nop_q == u_current.u_hs.rtx_hs_nop_q);
    assert (u_reference.rtx_hs_flits_q == u_current.u_hs.rtx_hs_flits_q);
    assert (u_reference.rtx_hs_count_q == u_current.u_hs.rtx_hs_count_q);
    assert (u_reference.rtx_hs_wait_q == u_current.u_hs.rtx_hs_wait_q);
    assert (u_reference.rtx_hs_gap_q == u_current.u_hs.rtx_hs_gap_q);
  end

endmodule
