// ============================================================================
// bkd_stream_prop.sv : per-stack stream order over a lossy link
// ============================================================================

module bkd_stream_prop #(
    parameter int RDI_BYTES   = 256,
    parameter int RETRY_DEPTH = 4,
    parameter int S           = RDI_BYTES / 64
) (
    input logic       lclk,
    input logic       rst_n,
    input logic [2:0] cfg_fmt,
    input logic       cfg_run,
    input logic [1:0] cfg_throttle,
    input logic [1:0] lsm_tx_en,
    input logic [3:0] csr_replay_limit,
    input logic [3:0] csr_retrain_limit,
    input logic       txp_grant,
    input logic       local_ack_pend,
    input logic       local_nak_sched,
    input logic [7:0] local_good_seq,
    input logic       forward_bad,
    input logic       forward_lost,
    input logic       return_send,
    input logic       return_lost,
    input logic [1:0] rxq_room
);

  localparam int TAG_LO = 16;
  localparam int COUNT_W = 4;
  localparam int KEEP = TAG_LO + COUNT_W + 1;

  localparam logic [1:0] PROTID = 2'b01;

  // ==========================================================================
  // Link control
  // ==========================================================================
  logic       first_q = 1'b1;
  logic       run_q;
  logic       clear_q;
  logic [2:0] start_pipe_q;
  logic [2:0] fmt_q;
  logic [1:0] throttle_q;
  logic [3:0] replay_limit_q;
  logic [3:0] retrain_limit_q;
  logic       dp_start;

  assign dp_start = cfg_run && !run_q;

  always_ff @(posedge lclk) begin
    first_q         <= 1'b0;
    fmt_q           <= cfg_fmt;
    throttle_q      <= cfg_throttle;
    replay_limit_q  <= csr_replay_limit;
    retrain_limit_q <= csr_retrain_limit;
  end

  // The retry state is cleared until the first Active entry and then kept
  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      run_q        <= 1'b0;
      clear_q      <= 1'b1;
      start_pipe_q <= '0;
    end else begin
      run_q        <= cfg_run;
      start_pipe_q <= {start_pipe_q[1:0], dp_start};
      if (cfg_run) clear_q <= 1'b0;
    end
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    assume (cfg_fmt >= 3'd4 && cfg_fmt <= 3'd6);
    if (!first_q && (cfg_run || run_q)) begin
      assume (cfg_fmt == fmt_q);
      assume (cfg_throttle == throttle_q);
      assume (csr_replay_limit == replay_limit_q);
      assume (csr_retrain_limit == retrain_limit_q);
    end
  end

  // ==========================================================================
  // Stack sources
  // ==========================================================================
  // Each stack always holds two whole flits. Block 0 of every flit carries
  // the stack and the flit's count in byte 2, and every other bit is 0.
  logic [        5:0] txq_pop;
  logic [COUNT_W-1:0] sent_q     [2];
  logic [2*S*512-1:0] txq_data;
  logic [    4*S-1:0] txq_protid;

  always_comb begin
    txq_data = '0;
    for (int stack = 0; stack < 2; stack++) begin
      txq_data[stack*S*512+TAG_LO+:COUNT_W+1] = {stack[0], sent_q[stack]};
    end
    txq_protid = {(2 * S) {PROTID}};
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q[0] <= '0;
      sent_q[1] <= '0;
    end else begin
      for (int stack = 0; stack < 2; stack++) begin
        if (txq_pop[3*stack+:3] != 3'd0) sent_q[stack] <= sent_q[stack] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Transmitter: arbiter, retry buffer and formatter
  // ==========================================================================
  logic [      7:0] rtx_next_seq;
  logic             rtx_room;
  logic             rtx_replay;
  logic             rtx_hs;
  logic             rtx_hs_nop;
  logic             rtx_rp_valid;
  logic [    S-1:0] rtx_rp_lanes;
  logic [S*512-1:0] rtx_rp_data;
  logic [    S-1:0] rtx_rp_stack;
  logic [  2*S-1:0] rtx_rp_protid;
  logic [  8*S-1:0] rtx_rp_seq;
  logic             rtx_rp_sof;
  logic             rtx_rp_eof;
  logic             rtx_rp_first;
  logic             arb_rp_take;
  logic             arb_valid_a1;
  logic [    S-1:0] arb_lanes_a1;
  logic [S*512-1:0] arb_data_a1;
  logic [  2*S-1:0] arb_kind_a1;
  logic [    S-1:0] arb_stack_a1;
  logic [  2*S-1:0] arb_protid_a1;
  logic [  8*S-1:0] arb_seq_a1;
  logic             arb_sof_a1;
  logic             arb_eof_a1;
  logic [    S-1:0] arb_explicit_a1;
  logic [    S-1:0] arb_hs_a1;
  logic             arb_pds_a1;
  logic [      7:0] arb_pds_seq_a1;
  logic             arb_restart_a1;
  logic             rtx_retrain_req;
  logic             rtx_empty;
  logic [      1:0] rtx_stack_pend;
  logic             rtx_ce_replay;
  logic             rtx_ue_retrain_limit;
  logic [      2:0] rtx_nak_rx_cnt;
  logic             rxs_ack_valid;
  logic             rxs_ack_nak;
  logic [      7:0] rxs_ack_seq;
  logic             txf_ack_sent;
  logic [      2:0] txf_nak_sent_cnt;
  logic             txf_valid_f1;
  logic [    S-1:0] txf_lanes_f1;
  logic [S*544-1:0] txf_data_f1;
  logic             txf_sof_f1;
  logic             txf_eof_f1;
  logic             txf_restart_f1;
  logic             txf_pds_f1;
  logic [     15:0] txf_pds_hdr_f1;

  logic [S*512-1:0] arb_data_kept;
  logic [S*512-1:0] rtx_rp_data_kept;
  logic             link_valid_q;
  logic             link_lost_q;
  logic             link_bad_q;
  logic [     15:0] link_hdr_q;
  logic [   2047:0] link_data_q;

  // Data above the tag is 0 at the source. It is also tied to 0 between the
  // arbiter and the retry buffer and formatter, which leaves the solver
  // only the header bits and the tag of lane 0.
  assign arb_data_kept    = {{(S * 512 - KEEP) {1'b0}}, arb_data_a1[KEEP-1:0]};
  assign rtx_rp_data_kept = {{(S * 512 - KEEP) {1'b0}}, rtx_rp_data[KEEP-1:0]};

  bkd_arb #(
      .RDI_BYTES(RDI_BYTES),
      .STACKS   (2)
  ) u_arb (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_run        (cfg_run),
      .cfg_stack_en   (2'b11),
      .cfg_throttle   (cfg_throttle),
      .lsm_tx_en      (lsm_tx_en),
      .txq_count      (8'h88),
      .txq_data       (txq_data),
      .txq_protid     (txq_protid),
      .txq_pop        (txq_pop),
      .rtx_next_seq   (rtx_next_seq),
      .rtx_room       (rtx_room),
      .rtx_replay     (rtx_replay),
      .rtx_hs         (rtx_hs),
      .rtx_hs_nop     (rtx_hs_nop),
      .rtx_rp_valid   (rtx_rp_valid),
      .rtx_rp_lanes   (rtx_rp_lanes),
      .rtx_rp_data    (rtx_rp_data_kept),
      .rtx_rp_stack   (rtx_rp_stack),
      .rtx_rp_protid  (rtx_rp_protid),
      .rtx_rp_seq     (rtx_rp_seq),
      .rtx_rp_sof     (rtx_rp_sof),
      .rtx_rp_eof     (rtx_rp_eof),
      .rtx_rp_first   (rtx_rp_first),
      .arb_rp_take    (arb_rp_take),
      .rxs_ack_pend   (local_ack_pend),
      .txp_credit     (txp_grant ? 3'(S) : 3'd0),
      .txp_need_fill  (1'b0),
      .txp_pause_req  (1'b0),
      .arb_valid_a1   (arb_valid_a1),
      .arb_lanes_a1   (arb_lanes_a1),
      .arb_data_a1    (arb_data_a1),
      .arb_kind_a1    (arb_kind_a1),
      .arb_stack_a1   (arb_stack_a1),
      .arb_protid_a1  (arb_protid_a1),
      .arb_seq_a1     (arb_seq_a1),
      .arb_sof_a1     (arb_sof_a1),
      .arb_eof_a1     (arb_eof_a1),
      .arb_explicit_a1(arb_explicit_a1),
      .arb_hs_a1      (arb_hs_a1),
      .arb_pds_a1     (arb_pds_a1),
      .arb_pds_seq_a1 (arb_pds_seq_a1),
      .arb_restart_a1 (arb_restart_a1)
  );

  bkd_retx #(
      .RDI_BYTES  (RDI_BYTES),
      .RETRY_DEPTH(RETRY_DEPTH),
      .STACKS     (2)
  ) u_retx (
      .lclk                (lclk),
      .rst_n               (rst_n),
      .cfg_fmt             (cfg_fmt),
      .cfg_retry           (1'b1),
      .cfg_run             (cfg_run),
      .dp_run              (cfg_run),
      .dp_start            (dp_start),
      .lsm_clear           (clear_q),
      .csr_replay_limit    (csr_replay_limit),
      .csr_retrain_limit   (csr_retrain_limit),
      .csr_flit_time       (4'd1),
      .arb_valid_a1        (arb_valid_a1),
      .arb_lanes_a1        (arb_lanes_a1),
      .arb_data_a1         (arb_data_kept),
      .arb_kind_a1         (arb_kind_a1),
      .arb_stack_a1        (arb_stack_a1),
      .arb_protid_a1       (arb_protid_a1),
      .arb_seq_a1          (arb_seq_a1),
      .arb_hs_a1           (arb_hs_a1),
      .arb_sof_a1          (arb_sof_a1),
      .arb_eof_a1          (arb_eof_a1),
      .rdi_lp_valid        (link_valid_q),
      .rdi_pl_trdy         (1'b1),
      .rxs_ack_valid       (rxs_ack_valid),
      .rxs_ack_nak         (rxs_ack_nak),
      .rxs_ack_seq         (rxs_ack_seq),
      .rtx_next_seq        (rtx_next_seq),
      .rtx_room            (rtx_room),
      .rtx_replay          (rtx_replay),
      .rtx_hs              (rtx_hs),
      .rtx_hs_nop          (rtx_hs_nop),
      .rtx_rp_valid        (rtx_rp_valid),
      .rtx_rp_lanes        (rtx_rp_lanes),
      .rtx_rp_data         (rtx_rp_data),
      .rtx_rp_stack        (rtx_rp_stack),
      .rtx_rp_protid       (rtx_rp_protid),
      .rtx_rp_seq          (rtx_rp_seq),
      .rtx_rp_sof          (rtx_rp_sof),
      .rtx_rp_eof          (rtx_rp_eof),
      .rtx_rp_first        (rtx_rp_first),
      .arb_rp_take         (arb_rp_take),
      .rtx_retrain_req     (rtx_retrain_req),
      .rtx_empty           (rtx_empty),
      .rtx_stack_pend      (rtx_stack_pend),
      .rtx_ce_replay       (rtx_ce_replay),
      .rtx_ue_retrain_limit(rtx_ue_retrain_limit),
      .rtx_nak_rx_cnt      (rtx_nak_rx_cnt)
  );

  bkd_txfmt #(
      .RDI_BYTES(RDI_BYTES)
  ) u_txfmt (
      .lclk            (lclk),
      .rst_n           (rst_n),
      .cfg_fmt         (cfg_fmt),
      .cfg_retry       (1'b1),
      .lsm_session     (2'b00),
      .cfg_run         (cfg_run),
      .dp_start        (dp_start),
      .arb_valid_a1    (arb_valid_a1),
      .arb_lanes_a1    (arb_lanes_a1),
      .arb_data_a1     (arb_data_kept),
      .arb_kind_a1     (arb_kind_a1),
      .arb_stack_a1    (arb_stack_a1),
      .arb_protid_a1   (arb_protid_a1),
      .arb_seq_a1      (arb_seq_a1),
      .arb_sof_a1      (arb_sof_a1),
      .arb_eof_a1      (arb_eof_a1),
      .arb_explicit_a1 (arb_explicit_a1),
      .arb_hs_a1       (arb_hs_a1),
      .arb_pds_a1      (arb_pds_a1),
      .arb_pds_seq_a1  (arb_pds_seq_a1),
      .arb_restart_a1  (arb_restart_a1),
      .rxs_ack_pend    (local_ack_pend),
      .rxs_nak_sched   (local_nak_sched),
      .rxs_good_seq    (local_good_seq),
      .txf_ack_sent    (txf_ack_sent),
      .txf_nak_sent_cnt(txf_nak_sent_cnt),
      .txf_valid_f1    (txf_valid_f1),
      .txf_lanes_f1    (txf_lanes_f1),
      .txf_data_f1     (txf_data_f1),
      .txf_sof_f1      (txf_sof_f1),
      .txf_eof_f1      (txf_eof_f1),
      .txf_restart_f1  (txf_restart_f1),
      .txf_pds_f1      (txf_pds_f1),
      .txf_pds_hdr_f1  (txf_pds_hdr_f1)
  );

  // The PHY leaves Active only after the stall handshake, in which the
  // packer withholds credit until nothing is left in flight
  logic [1:0] grant_q;

  always_ff @(posedge lclk) grant_q <= {grant_q[0], txp_grant};

  always_comb begin
    if (run_q && !cfg_run) assume (grant_q == 2'b00 && !arb_valid_a1 && !txf_valid_f1);
  end

  // ==========================================================================
  // Forward link
  // ==========================================================================
  // One flit per beat at 256 bytes. The RDI register takes each f1 beat and
  // the PHY takes it at once. The receiver sees it in the next cycle, intact,
  // marked CRC-bad or lost, and whatever is in flight is dropped when the
  // datapath stops. A lost flit reaches the receiver as the unpacker shows a
  // flit whose header was zeroed, with no lane and a resync pulse, because a
  // flit that vanished without a trace would make the next implicit number
  // unreadable by any receiver.

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_lost_q  <= 1'b0;
      link_bad_q   <= 1'b0;
      link_hdr_q   <= '0;
      link_data_q  <= '0;
    end else begin
      link_valid_q <= cfg_run && txf_valid_f1;
      link_lost_q  <= forward_lost;
      link_bad_q   <= forward_bad;
      link_hdr_q   <= txf_data_f1[15:0];
      for (int lane = 0; lane < 4; lane++) begin
        link_data_q[lane*512+:512] <= txf_data_f1[lane*544+:512];
      end
    end
  end

  // ==========================================================================
  // Receiver
  // ==========================================================================
  logic [   7:0] rxs_expect_seq;
  logic [   1:0] rxq_wr;
  logic [   7:0] rxq_lanes;
  logic [2047:0] rxq_data;
  logic [   7:0] rxq_protid;
  logic          remote_ack_pend;
  logic          remote_nak_sched;
  logic [   7:0] remote_good_seq;
  logic          remote_ack_valid;
  logic          remote_ack_nak;
  logic [   7:0] remote_ack_seq;
  logic          rxs_ce_crc;
  logic          rxs_ue_crc;
  logic          rxs_ce_overflow;
  logic          rxs_ue_overflow;
  logic [  15:0] rxs_err_hdr;
  logic [   2:0] rxs_crc_cnt;

  bkd_rxseq #(
      .STACKS(2)
  ) u_rxseq (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_retry      (1'b1),
      .cfg_run        (cfg_run),
      .dp_start       (dp_start),
      .lsm_clear      (clear_q),
      .lsm_rx_keep    (2'b11),
      .lsm_rx_session (2'b00),
      .rxu_valid_u3   (cfg_run && link_valid_q && !link_lost_q),
      .rxu_lanes_u3   (4'b1111),
      .rxu_data_u3    (link_data_q),
      .rxu_hdr_u3     ({4{link_hdr_q}}),
      .rxu_crc_ok_u3  ({4{!link_bad_q}}),
      .rxu_resync_u3  (start_pipe_q[2] || (link_valid_q && link_lost_q)),
      .rxu_pds_u3     (4'b0000),
      .rxs_expect_seq (rxs_expect_seq),
      .rxq_wr         (rxq_wr),
      .rxq_lanes      (rxq_lanes),
      .rxq_data       (rxq_data),
      .rxq_protid     (rxq_protid),
      .rxq_room       (rxq_room),
      .rxs_ack_valid  (remote_ack_valid),
      .rxs_ack_nak    (remote_ack_nak),
      .rxs_ack_seq    (remote_ack_seq),
      .rxs_ack_pend   (remote_ack_pend),
      .rxs_nak_sched  (remote_nak_sched),
      .rxs_good_seq   (remote_good_seq),
      .txf_ack_sent   (return_send && cfg_run),
      .rxs_ce_crc     (rxs_ce_crc),
      .rxs_ue_crc     (rxs_ue_crc),
      .rxs_ce_overflow(rxs_ce_overflow),
      .rxs_ue_overflow(rxs_ue_overflow),
      .rxs_err_hdr    (rxs_err_hdr),
      .rxs_crc_cnt    (rxs_crc_cnt)
  );

  // ==========================================================================
  // Return link
  // ==========================================================================
  // The receiving side sends its Ack or Nak state in any header it chooses,
  // and the header reaches the transmitter one cycle later unless it is lost.
  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_ack_valid <= 1'b0;
      rxs_ack_nak   <= 1'b0;
      rxs_ack_seq   <= '0;
    end else begin
      rxs_ack_valid <= cfg_run && return_send && !return_lost;
      rxs_ack_nak   <= remote_nak_sched;
      rxs_ack_seq   <= remote_good_seq;
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  logic [COUNT_W-1:0] delivered_q[2];
  logic               misorder;

  always_comb begin
    misorder = 1'b0;
    for (int stack = 0; stack < 2; stack++) begin
      if (rxq_wr[stack] && rxq_data[TAG_LO+:COUNT_W+1] != {stack[0], delivered_q[stack]})
        misorder = 1'b1;
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q[0] <= '0;
      delivered_q[1] <= '0;
    end else begin
      for (int stack = 0; stack < 2; stack++) begin
        if (rxq_wr[stack]) delivered_q[stack] <= delivered_q[stack] + 1'b1;
      end
    end
  end

  // Delivered stream equals sent stream
  ap_order :
  assert property (@(posedge lclk) !rst_n || !misorder);

  // Reachability: delivery after a replay
  logic replayed_q;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) replayed_q <= 1'b0;
    else if (rtx_replay && !rtx_hs && link_bad_q) replayed_q <= 1'b1;
  end

  cp_delivered :
  cover property (@(posedge lclk) rst_n && rxq_wr[1] && delivered_q[1] == 4'd1);

  cp_replayed :
  cover property (@(posedge lclk) rst_n && replayed_q && rxq_wr[0] && delivered_q[0] == 4'd2);

  // Reachability: a replay that starts with RETRY_DEPTH flits sent and none
  // delivered, and the delivery of all of them from the replay. Flits sent
  // before the replay reach the receiver ahead of the first replayed flit, so
  // no delivery before that flit arrives means every later one was replayed.
  localparam logic [1:0] KIND_REPLAY = 2'b10;

  logic [COUNT_W:0] sent_total;
  logic [COUNT_W:0] delivered_total;
  logic [COUNT_W:0] delivered_next;
  logic             replay_q;
  logic             full_replay_q;
  logic [      2:0] replay_flits_q;
  logic [      1:0] replay_seen_q;
  logic             replay_arrived_q;
  logic             early_q;
  logic             replay_flit;

  assign sent_total      = sent_q[0] + sent_q[1];
  assign delivered_total = delivered_q[0] + delivered_q[1];
  assign delivered_next  = delivered_total + rxq_wr[0] + rxq_wr[1];
  assign replay_flit     = arb_valid_a1 && arb_sof_a1 && arb_kind_a1[1:0] == KIND_REPLAY;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q         <= 1'b0;
      full_replay_q    <= 1'b0;
      replay_flits_q   <= '0;
      replay_seen_q    <= '0;
      replay_arrived_q <= 1'b0;
      early_q          <= 1'b0;
    end else begin
      replay_q <= rtx_replay;
      if (rtx_replay && !replay_q && !rtx_hs && rxq_wr == 2'b00 &&
          sent_total - delivered_total == RETRY_DEPTH) begin
        full_replay_q    <= 1'b1;
        replay_flits_q   <= '0;
        replay_seen_q    <= '0;
        replay_arrived_q <= 1'b0;
        early_q          <= 1'b0;
      end else if (full_replay_q) begin
        if (replay_flit && replay_flits_q != 3'd7) replay_flits_q <= replay_flits_q + 3'd1;
        replay_seen_q <= {replay_seen_q[0], replay_flit && replay_flits_q == 3'd0};
        if (replay_seen_q[1]) replay_arrived_q <= 1'b1;
        if (rxq_wr != 2'b00 && !replay_seen_q[1] && !replay_arrived_q) early_q <= 1'b1;
      end
    end
  end

  cp_full_replay :
  cover property (@(posedge lclk) rst_n && full_replay_q && !early_q &&
                  replay_flits_q >= 3'(RETRY_DEPTH) && rxq_wr != 2'b00 &&
                  delivered_next == sent_total);

endmodule
