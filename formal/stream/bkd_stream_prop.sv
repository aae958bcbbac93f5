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
  localparam logic [1:0] KIND_NEW = 2'b01;
  localparam logic [1:0] KIND_REPLAY = 2'b10;

  // ==========================================================================
  // Link control
  // ==========================================================================
  logic       first_q = 1'b1;
  logic       run_q;
  logic       clear_q;
  logic       start_q;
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
      start_q      <= 1'b0;
    end else begin
      run_q        <= cfg_run;
      start_q      <= dp_start;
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
  logic [        7:0] txq_pop;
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
        if (txq_pop[4*stack+:4] != 4'd0) sent_q[stack] <= sent_q[stack] + 1'b1;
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
  logic [      3:0] rtx_nak_rx_cnt;
  logic             rxs_ack_valid;
  logic             rxs_ack_nak;
  logic [      7:0] rxs_ack_seq;
  logic             txf_ack_sent;
  logic [      3:0] txf_nak_sent_cnt;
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
      .txq_count      (10'h108),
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
      .csr_flit_time       (5'd2),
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
  // marked CRC-bad or lost, and a beat taken in the last Active cycle still
  // reaches the receiver after the datapath stops. A lost flit reaches the
  // receiver as the unpacker shows a flit whose header was zeroed, with no
  // lane and a resync pulse, because a flit that vanished without a trace
  // would make the next implicit number unreadable by any receiver.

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
  logic [   3:0] rxs_crc_cnt;

  // Beats taken while Active drain after cfg_run falls. The start resync
  // comes with the first beat of the next Active entry, one link cycle
  // after dp_start, so it clears KNOWN behind the drained beats.
  bkd_rxseq #(
      .STACKS(2)
  ) u_rxseq (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_retry      (1'b1),
      .lsm_clear      (clear_q),
      .lsm_rx_keep    (2'b11),
      .lsm_rx_session (2'b00),
      .rxu_valid_u3   (link_valid_q && !link_lost_q),
      .rxu_lanes_u3   (4'b1111),
      .rxu_data_u3    (link_data_q),
      .rxu_hdr_u3     ({4{link_hdr_q}}),
      .rxu_crc_ok_u3  ({4{!link_bad_q}}),
      .rxu_resync_u3  (start_q || (link_valid_q && link_lost_q)),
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

`ifdef BKD_STREAM_LEMMAS
  // ==========================================================================
  // Window invariants
  // ==========================================================================
  // These tie the transmit window, the buffer and side memory, the replay
  // queue, the flits in flight and the receiver's E, G and L to the counts
  // of the scoreboard. They are true to the depth of the lemma task, but
  // k-induction with them does not close, so the stream rule is bounded.
  // Numbers run 1..255 and wrap to 1, and distances count 255 as 0
  function automatic logic [7:0] seq_norm(input logic [7:0] value);
    return (value == 8'd255) ? 8'd0 : value;
  endfunction

  function automatic logic [7:0] seq_dist(input logic [7:0] later, input logic [7:0] earlier);
    logic [8:0] diff;
    diff = {1'b0, seq_norm(later)} - {1'b0, seq_norm(earlier)};
    return diff[8] ? diff[7:0] + 8'd255 : diff[7:0];
  endfunction

  function automatic logic [7:0] seq_add(input logic [7:0] value, input logic [2:0] count);
    logic [8:0] sum;
    sum = {1'b0, value} + {6'd0, count};
    return (sum > 9'd255) ? sum[7:0] + 8'd1 : sum[7:0];
  endfunction

  // Transmit window
  logic [7:0] win_next;
  logic [7:0] win_base;
  logic [7:0] win_top;
  logic [8:0] win_unacked;
  logic [3:0] win_pos;
  logic [3:0] win_wr_pos;
  logic [7:0] win_old;
  logic [7:0] win_expect;
  logic [7:0] win_good;
  logic [7:0] win_held;
  logic [7:0] win_ahead;

  assign win_next    = u_retx.u_ctl.rtx_next_q;
  assign win_base    = u_retx.u_ctl.rtx_base_q;
  assign win_top     = u_retx.u_ctl.rtx_top_q;
  assign win_unacked = u_retx.u_ctl.rtx_unacked_q;
  assign win_pos     = u_retx.u_ctl.rtx_old_pos_q;
  assign win_wr_pos  = u_retx.u_buf.rtx_wr_pos_q;
  assign win_old     = seq_add(win_base, 3'd1);
  assign win_expect  = u_rxseq.u_decide.rxs_expect_q;
  assign win_good    = u_rxseq.u_decide.rxs_good_q;
  assign win_held    = seq_dist(win_next, win_old);
  assign win_ahead   = seq_dist(win_expect, win_old);

  ai_next :
  assert property (@(posedge lclk) !rst_n || (win_next != 8'd0 && win_base != 8'd255 &&
                   win_top == seq_norm(win_next == 8'd1 ? 8'd255 : win_next - 8'd1)));

  // A 256-byte flit is one beat
  ai_beat :
  assert property (@(posedge lclk) !rst_n || (!u_arb.arb_busy && u_arb.arb_beat == '0 &&
                   u_retx.u_buf.rtx_rd_beat_q == '0 && u_retx.u_buf.rtx_wr_beat_q == '0 &&
                   (!arb_valid_a1 || (arb_sof_a1 && arb_eof_a1))));

  ai_closed :
  assert property (@(posedge lclk) !rst_n || !u_retx.u_ctl.rtx_open_q);

  ai_unacked :
  assert property (@(posedge lclk) !rst_n || (win_unacked == {1'b0, win_held} &&
                   win_held <= 8'(RETRY_DEPTH)));

  ai_wr_pos :
  assert property (@(posedge lclk) !rst_n || win_wr_pos == 4'(win_pos + 4 * win_held));

  ai_expect :
  assert property (@(posedge lclk) !rst_n || (win_ahead <= win_held &&
                   seq_dist(win_expect, win_good) == 8'd1 && win_expect != 8'd0));

  // An Ack or Nak on its way back, or held for the handshake, never names a
  // number past G
  ai_return :
  assert property (@(posedge lclk) !rst_n || ((!rxs_ack_valid ||
                   seq_dist(win_good, rxs_ack_seq) <= 8'd8) && (!u_retx.u_ctl.rtx_early_q ||
                   seq_dist(win_good, u_retx.u_ctl.rtx_early_seq_q) <= 8'd8)));

  // Stack and count of each flit held, from the side memory and the bank
  logic [       3:0] held_stack;
  logic [       3:0] held_protid_ok;
  logic [COUNT_W:0] held_tag    [4];
  logic [COUNT_W:0] held_want   [4];
  logic [       3:0] held_valid;
  logic [COUNT_W-1:0] pend_count[2];
  logic [COUNT_W-1:0] taken_count[2];
  logic               a1_new;
  logic [        1:0] last_slot;

  assign a1_new = arb_valid_a1 && arb_sof_a1 && arb_kind_a1[1:0] == KIND_NEW;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      logic [3:0] pos;
      pos              = 4'(win_pos + 4 * slot);
      held_valid[slot] = 8'(slot) < win_held;
      held_stack[slot] = u_retx.u_buf.rtx_side[seq_add(win_old, 3'(slot))][0];
      held_protid_ok[slot] = u_retx.u_buf.rtx_side[seq_add(win_old, 3'(slot))][2:1] == PROTID;
      held_tag[slot]   = u_retx.u_buf.g_bank[0].u_ram.g_flops.ram_array[pos[3:2]][TAG_LO+:COUNT_W+1];
    end
    // A flit accepted in the previous cycle is written to the receive FIFO now
    for (int stack = 0; stack < 2; stack++) taken_count[stack] = delivered_q[stack] + rxq_wr[stack];
    for (int stack = 0; stack < 2; stack++) begin
      pend_count[stack] = '0;
      for (int slot = 0; slot < 4; slot++) begin
        if (held_valid[slot] && 8'(slot) >= win_ahead && held_stack[slot] == stack[0])
          pend_count[stack] = pend_count[stack] + 1'b1;
      end
      if (a1_new && arb_stack_a1[0] == stack[0]) pend_count[stack] = pend_count[stack] + 1'b1;
    end
    for (int slot = 0; slot < 4; slot++) begin
      logic [COUNT_W-1:0] count;
      count = taken_count[held_stack[slot]];
      for (int other = 0; other < 4; other++) begin
        if (held_valid[other] && held_stack[other] == held_stack[slot]) begin
          if (8'(other) >= win_ahead && other < slot) count = count + 1'b1;
          if (8'(other) < win_ahead && other >= slot) count = count - 1'b1;
        end
      end
      held_want[slot] = {held_stack[slot], count};
    end
  end

  ai_sent :
  assert property (@(posedge lclk) !rst_n || (sent_q[0] - taken_count[0] == pend_count[0] &&
                   sent_q[1] - taken_count[1] == pend_count[1]));

  // A write to the receive FIFO carries the flit numbered G, still held
  assign last_slot = 2'(win_ahead - 8'd1);

  ai_write :
  assert property (@(posedge lclk) !rst_n || rxq_wr == 2'b00 || (win_ahead != 8'd0 &&
                   rxq_wr == (held_stack[last_slot] ? 2'b10 : 2'b01) &&
                   rxq_data[TAG_LO+:COUNT_W+1] == held_tag[last_slot]));

  ai_held :
  assert property (@(posedge lclk) !rst_n || ((!held_valid[0] || held_tag[0] == held_want[0]) &&
                   (!held_valid[1] || held_tag[1] == held_want[1]) &&
                   (!held_valid[2] || held_tag[2] == held_want[2]) &&
                   (!held_valid[3] || held_tag[3] == held_want[3]) &&
                   (held_protid_ok | ~held_valid) == 4'hf));

  ai_a1 :
  assert property (@(posedge lclk) !rst_n || !a1_new || (arb_seq_a1[7:0] == win_next &&
                   arb_data_a1[TAG_LO+:COUNT_W+1] ==
                   {arb_stack_a1[0], sent_q[arb_stack_a1[0]] - 1'b1}));

  // Room is registered, so a NEW flit on a1 was started with at most three
  // flits held
  ai_room :
  assert property (@(posedge lclk) !rst_n || ((!u_retx.u_ctl.rtx_room_q || win_unacked <= 9'd2) &&
                   (!a1_new || win_held <= 8'd3)));

  // Flits in flight and in the replay queue. Each carries a number at most 8
  // behind the next one, and the tag of that number while it is held.
  localparam int HELD_SPAN = 8;

  logic [3:0] fresh_q;

  logic [        7:0] fly_num     [6];
  logic [COUNT_W:0]   fly_tag     [6];
  logic [        5:0] fly_on;
  logic [        5:0] fly_stack;
  logic [        5:0] fly_ok;
  logic [        1:0] fly_protid[6];
  logic [        7:0] link_num_q;
  logic [        7:0] rx_num_q;
  logic [        1:0] fifo_index  [3];
  logic [       15:0] f1_hdr;
  logic               f1_payload;
  logic               link_payload;

  localparam int META_SEQ = 3 * S;
  localparam int META_LANES = META_SEQ + 8 * S + $clog2(S);
  localparam int META_EOF = META_LANES + S;
  localparam int META_SOF = META_EOF + 1;

  logic [2:0] fifo_whole;

  assign f1_hdr       = txf_data_f1[15:0];
  assign f1_payload   = txf_valid_f1 && txf_sof_f1 && f1_hdr[7:6] != 2'b00;
  assign link_payload = link_valid_q && link_hdr_q[7:6] != 2'b00;

  // Number of the last payload flit on f1 and on the link, lost ones too
  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      link_num_q <= '0;
      rx_num_q   <= '0;
    end else begin
      link_num_q <= u_txfmt.txf_prev_seq;
      if (link_payload) rx_num_q <= link_num_q;
    end
  end

  always_comb begin
    for (int entry = 0; entry < 3; entry++) begin
      logic [2:0] index;
      index             = 3'(u_retx.u_buf.rtx_fifo_rd_q) + 3'(entry);
      fifo_index[entry] = 2'(index >= 3'd3 ? index - 3'd3 : index);
    end

    // a1, the replay queue (three entries), the bank read, f1 and the link
    fly_on[0]    = arb_valid_a1 && arb_sof_a1 && arb_kind_a1[1:0] inside {KIND_NEW, KIND_REPLAY};
    fly_num[0]   = arb_seq_a1[7:0];
    fly_tag[0]   = arb_data_a1[TAG_LO+:COUNT_W+1];
    fly_stack[0] = arb_stack_a1[0];
    fly_protid[0] = arb_protid_a1[1:0];
    for (int entry = 0; entry < 3; entry++) begin
      logic [META_SOF:0] meta;
      logic [S*512-1:0] data;
      case (fifo_index[entry])
        2'd1: begin
          meta = u_retx.u_buf.rtx_fifo_meta_1;
          data = u_retx.u_buf.rtx_fifo_data_1;
        end
        2'd2: begin
          meta = u_retx.u_buf.rtx_fifo_meta_2;
          data = u_retx.u_buf.rtx_fifo_data_2;
        end
        default: begin
          meta = u_retx.u_buf.rtx_fifo_meta_0;
          data = u_retx.u_buf.rtx_fifo_data_0;
        end
      endcase
      fly_on[1+entry]    = 2'(entry) < u_retx.u_buf.rtx_fifo_count_q;
      fly_num[1+entry]   = meta[META_SEQ+:8];
      fly_tag[1+entry]   = data[TAG_LO+:COUNT_W+1];
      fly_stack[1+entry] = meta[0];
      fifo_whole[entry] = !fly_on[1+entry] || (meta[META_SOF] && meta[META_EOF] &&
                                               meta[META_LANES+:S] == '1);
      fly_protid[1+entry] = meta[2:1];
    end
    fly_on[4]    = f1_payload;
    fly_num[4]   = u_txfmt.txf_prev_seq;
    fly_tag[4]   = txf_data_f1[TAG_LO+:COUNT_W+1];
    fly_stack[4] = f1_hdr[5];
    fly_protid[4] = f1_hdr[7:6];
    fly_on[5]    = link_payload;
    fly_num[5]   = link_num_q;
    fly_tag[5]   = link_data_q[TAG_LO+:COUNT_W+1];
    fly_stack[5] = link_hdr_q[5];
    fly_protid[5] = link_hdr_q[7:6];

    for (int stage = 0; stage < 6; stage++) begin
      logic [7:0] slot;
      slot = seq_dist(fly_num[stage], win_old);
      fly_ok[stage] = !fly_on[stage] || (fly_num[stage] != 8'd0 &&
          (seq_dist(win_next, fly_num[stage]) >= 8'd1 || stage == 0) &&
          seq_dist(win_next, fly_num[stage]) <= 8'(RETRY_DEPTH + (stage < 4 ? 0 : stage - 3)) &&
          fly_protid[stage] == PROTID &&
          (slot >= win_held ? seq_dist(win_next, fly_num[stage]) <= 8'(fresh_q) :
                              (fly_tag[stage][COUNT_W] == fly_stack[stage] &&
                               fly_stack[stage] == held_stack[slot[1:0]] &&
                               fly_tag[stage] == held_tag[slot[1:0]])));
    end
  end

  // Positions step by one flit, and the replay read position follows its
  // number, which may fall behind A when an Ack arrives during the replay
  logic [7:0] read_seq;
  logic [3:0] read_pos;
  logic [7:0] read_ahead;
  logic [7:0] read_behind;

  assign read_seq    = u_retx.u_buf.rtx_rd_seq_q;
  assign read_pos    = u_retx.u_buf.rtx_rd_pos_q;
  assign read_ahead  = seq_dist(read_seq, win_old);
  assign read_behind = seq_dist(win_old, read_seq);

  ai_positions :
  assert property (@(posedge lclk) !rst_n || (win_pos[1:0] == 2'd0 && win_wr_pos[1:0] == 2'd0));

  ai_read :
  assert property (@(posedge lclk) !rst_n || (!u_retx.u_buf.rtx_mid_q &&
                   (!u_retx.u_buf.rtx_active_q || u_retx.u_buf.rtx_pend_q ||
                   (read_seq != 8'd0 && read_pos[1:0] == 2'd0 &&
                    seq_dist(win_next, read_seq) <= 8'(RETRY_DEPTH) &&
                    (read_ahead <= win_held ? read_pos == 4'(win_pos + 4 * read_ahead) :
                                              4'(read_pos + 4 * read_behind) == win_pos)))));

  // The replay queue, the bank read and the read number run in order
  logic [2:0] fifo_order;
  logic [2:0] queued;

  assign queued = 3'(u_retx.u_buf.rtx_fifo_count_q) + 3'(u_retx.u_buf.rtx_rd_valid_r1);

  always_comb begin
    for (int entry = 0; entry < 3; entry++) begin
      fifo_order[entry] = !fly_on[1+entry] ||
          seq_add(fly_num[1+entry], queued - 3'(entry)) == read_seq;
    end
  end

  ai_order :
  assert property (@(posedge lclk) !rst_n || !u_retx.u_buf.rtx_active_q ||
                   u_retx.u_buf.rtx_pend_q || (fifo_order == 3'b111 &&
                   (!u_retx.u_buf.rtx_rd_valid_r1 ||
                    seq_add(u_retx.u_buf.rtx_r1_fields[META_SEQ+:8], 3'd1) == read_seq)));

  ai_fifo :
  assert property (@(posedge lclk) !rst_n || (u_retx.u_buf.rtx_fifo_rd_q != 2'd3 &&
                   u_retx.u_buf.rtx_fifo_empty_q == (u_retx.u_buf.rtx_fifo_count_q == 2'd0) &&
                   u_retx.u_buf.rtx_fifo_wr_q == fifo_index[u_retx.u_buf.rtx_fifo_count_q == 2'd3 ?
                                                            2'd0 : u_retx.u_buf.rtx_fifo_count_q] &&
                   (u_retx.u_buf.rtx_active_q || (u_retx.u_buf.rtx_fifo_count_q == 2'd0 &&
                                                  !u_retx.u_buf.rtx_pend_q &&
                                                  !u_retx.u_buf.rtx_rd_valid_r1)) &&
                   fifo_whole == 3'b111 && (!u_retx.u_buf.rtx_rd_valid_r1 ||
                   (u_retx.u_buf.rtx_r1_fields[META_SOF] && u_retx.u_buf.rtx_r1_fields[META_EOF]))));

  // Numbers given out since the window was cleared, up to HELD_SPAN. The
  // side memory holds the protocol of each of them.
  logic [7:0] fresh_ok;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) fresh_q <= '0;
    else if (clear_q) fresh_q <= '0;
    else if (a1_new && cfg_run && fresh_q != 4'(HELD_SPAN)) fresh_q <= fresh_q + 1'b1;
  end

  always_comb begin
    for (int back = 1; back <= HELD_SPAN; back++) begin
      logic [7:0] number;
      number = win_next;
      for (int step = 0; step < back; step++) number = (number == 8'd1) ? 8'd255 : number - 8'd1;
      fresh_ok[back-1] = back > fresh_q || u_retx.u_buf.rtx_side[number][2:1] == PROTID;
    end
  end

  ai_fresh :
  assert property (@(posedge lclk) !rst_n || (fresh_ok == 8'hff && fresh_q <= 4'(HELD_SPAN) &&
                   8'(fresh_q) >= win_held));

  ai_replay_only :
  assert property (@(posedge lclk) !rst_n || !a1_new || !u_retx.u_buf.rtx_active_q);

  ai_fly :
  assert property (@(posedge lclk) !rst_n || fly_ok == 6'h3f);

  // Explicit headers carry the flit's own number. An implicit one follows
  // the payload flit ahead of it on the link.
  ai_f1_number :
  assert property (@(posedge lclk) !rst_n || !f1_payload ||
                   (f1_hdr[13:12] == 2'b01 ? {f1_hdr[3:0], f1_hdr[11:8]} == u_txfmt.txf_prev_seq :
                    u_txfmt.txf_prev_seq == seq_add(link_payload ? link_num_q : rx_num_q, 3'd1)));

  // The formatter's last number is that of the newest payload flit on f1,
  // on the link or past it
  ai_prev_number :
  assert property (@(posedge lclk) !rst_n || !u_txfmt.txf_prev_expl || f1_payload ||
                   u_txfmt.txf_prev_seq == (link_payload ? link_num_q : rx_num_q));

  ai_link_number :
  assert property (@(posedge lclk) !rst_n || !link_payload ||
                   (link_hdr_q[13:12] == 2'b01 ? {link_hdr_q[3:0], link_hdr_q[11:8]} == link_num_q :
                    link_num_q == seq_add(rx_num_q, 3'd1)));

  ai_known :
  assert property (@(posedge lclk) !rst_n || !u_rxseq.u_decide.rxs_known_q ||
                   u_rxseq.u_decide.rxs_last_q == rx_num_q);
`endif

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

  // Reachability: delivery of a flit taken in the last Active cycle. The
  // receive FIFO is written one cycle after the group reaches the receiver,
  // so a write with run_q low comes from a group seen with cfg_run low.
  cp_drained :
  cover property (@(posedge lclk) rst_n && !run_q && rxq_wr != 2'b00);

  // Reachability: a replay that starts with RETRY_DEPTH flits sent and none
  // delivered, and the delivery of all of them from the replay. Flits sent
  // before the replay reach the receiver ahead of the first replayed flit, so
  // no delivery before that flit arrives means every later one was replayed.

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

  // Reachability: a Nak that restarts a replay while the replay is still
  // offering flits, and two replays back to back with no NEW flit between
  // them, the first ended before the second is decided. Each is followed by
  // the delivery of every flit sent.
  logic       new_flit;
  logic       nak_q;
  logic       replaying_q;
  logic       replay_sent_q;
  logic       during_q;
  logic       nak_replay_q;
  logic [1:0] pair_q;
  logic       caught_up;

  assign new_flit  = arb_valid_a1 && arb_sof_a1 && arb_kind_a1[1:0] == KIND_NEW;
  assign caught_up = rxq_wr != 2'b00 && delivered_next == sent_total;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      nak_q         <= 1'b0;
      replaying_q   <= 1'b0;
      replay_sent_q <= 1'b0;
      during_q      <= 1'b0;
      nak_replay_q  <= 1'b0;
      pair_q        <= 2'd0;
    end else begin
      nak_q    <= rxs_ack_valid && rxs_ack_nak;
      during_q <= replaying_q && replay_sent_q && rtx_rp_valid;

      if (rtx_ce_replay) replaying_q <= 1'b1;
      else if (!rtx_replay) replaying_q <= 1'b0;

      if (rtx_ce_replay) replay_sent_q <= 1'b0;
      else if (replaying_q && replay_flit) replay_sent_q <= 1'b1;

      if (rtx_ce_replay && nak_q && during_q) nak_replay_q <= 1'b1;

      case (pair_q)
        2'd0: if (rtx_ce_replay) pair_q <= 2'd1;
        2'd1:
        if (new_flit) pair_q <= 2'd0;
        else if (!rtx_replay && !rtx_ce_replay && replay_sent_q) pair_q <= 2'd2;
        2'd2:
        if (new_flit) pair_q <= 2'd0;
        else if (rtx_ce_replay) pair_q <= 2'd3;
        default: ;
      endcase
    end
  end

  cp_nak_in_replay :
  cover property (@(posedge lclk) rst_n && rtx_ce_replay && nak_q && during_q);

  cp_nak_in_replay_delivered :
  cover property (@(posedge lclk) rst_n && nak_replay_q && !rtx_replay && caught_up);

  cp_replay_pair :
  cover property (@(posedge lclk) rst_n && pair_q == 2'd2 && rtx_ce_replay);

  cp_replay_pair_delivered :
  cover property (@(posedge lclk) rst_n && pair_q == 2'd3 && !rtx_replay && caught_up);

endmodule
