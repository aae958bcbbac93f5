// ============================================================================
// bkd_replay_prop.sv : replay-start bound, retry to the packer
// ============================================================================

module bkd_replay_prop #(
    parameter int RDI_BYTES   = 64,
    parameter int RETRY_DEPTH = 4,
    parameter int S           = RDI_BYTES / 64,
    parameter int LEVEL_W     = (S == 8) ? 6 : 5
) (
    input logic               lclk,
    input logic               rst_n,
    input logic [        2:0] cfg_fmt,
    input logic               cfg_run,
    input logic               lsm_clear,
    input logic [        1:0] cfg_stack_en,
    input logic [        1:0] cfg_throttle,
    input logic [        1:0] lsm_tx_en,
    input logic [        3:0] csr_replay_limit,
    input logic [        3:0] csr_retrain_limit,
    input logic [        4:0] csr_flit_time,
    input logic [        9:0] txq_count,
    input logic [2*S*512-1:0] txq_data,
    input logic [    4*S-1:0] txq_protid,
    input logic               rxs_ack_valid,
    input logic               rxs_ack_nak,
    input logic [        7:0] rxs_ack_seq,
    input logic               rxs_ack_pend,
    input logic [LEVEL_W-1:0] txp_level_free,
    input logic               rdi_pl_trdy,
    input logic               rdi_pl_stallreq
);

  // A replayed flit that follows a flit of its own throttled stack waits one
  // more flit time. At 512 bytes no flit spans beats, the start takes 3 lclk
  // and the bound allows one more, and the throttle wait rounds up to 1.
  localparam int F = 4 / S;
  localparam int CREDIT_W = (S == 8) ? 4 : 3;
  localparam int QUEUE_MAX = (S == 8) ? 16 : 8;
`ifdef BKD_THROTTLE
  localparam int BOUND = (S == 8) ? 5 : 3 * F + 1;
`else
  localparam int BOUND = (S == 8) ? 4 : 2 * F + 1;
`endif
  localparam int START_COVER = (S == 8) ? 2 : F + 1;

  // Format 2 bound to the RDI output register, counted from the Ack/Nak
  // register: 5 lclk of pipeline, the residue drain, the PDS fill and one beat
  localparam int F2_DRAIN = (5 * S + 4 + S - 1) / S;
  localparam int F2_FILL = (6 + S - 1) / S;
  localparam int F2_BOUND = 5 + F2_DRAIN + F2_FILL + 1;

  localparam logic [1:0] KIND_REPLAY = 2'b10;

  // Wires between the units
  logic [         7:0] txq_pop;
  logic [         7:0] rtx_next_seq;
  logic                rtx_room;
  logic                rtx_replay;
  logic                rtx_hs;
  logic                rtx_hs_nop;
  logic                rtx_rp_valid;
  logic [       S-1:0] rtx_rp_lanes;
  logic [   S*512-1:0] rtx_rp_data;
  logic [       S-1:0] rtx_rp_stack;
  logic [     2*S-1:0] rtx_rp_protid;
  logic [     8*S-1:0] rtx_rp_seq;
  logic                rtx_rp_sof;
  logic                rtx_rp_eof;
  logic                rtx_rp_first;
  logic                arb_rp_take;
  logic                arb_valid_a1;
  logic [       S-1:0] arb_lanes_a1;
  logic [   S*512-1:0] arb_data_a1;
  logic [     2*S-1:0] arb_kind_a1;
  logic [       S-1:0] arb_stack_a1;
  logic [     2*S-1:0] arb_protid_a1;
  logic [     8*S-1:0] arb_seq_a1;
  logic                arb_sof_a1;
  logic                arb_eof_a1;
  logic [       S-1:0] arb_explicit_a1;
  logic [       S-1:0] arb_hs_a1;
  logic                arb_pds_a1;
  logic [         7:0] arb_pds_seq_a1;
  logic                arb_restart_a1;
  logic                rtx_retrain_req;
  logic                rtx_empty;
  logic [         1:0] rtx_stack_pend;
  logic                rtx_ce_replay;
  logic                rtx_ue_retrain_limit;
  logic [         3:0] rtx_nak_rx_cnt;
  logic                dp_start;
  logic                run_q;
  logic [         1:0] rdi_valid_q;
  logic [CREDIT_W-1:0] txp_credit;
  logic                txp_need_fill;
  logic                txp_pause_req;
  logic [ LEVEL_W-1:0] txp_level;
  logic                rdi_lp_valid;
  logic                rdi_ready;

  // Datapath start, as bkd_lsm forms it
  assign dp_start = cfg_run && !run_q;

  // ==========================================================================
  // Units
  // ==========================================================================
  bkd_arb #(
      .RDI_BYTES(RDI_BYTES),
      .STACKS   (2)
  ) u_arb (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_run        (cfg_run),
      .cfg_stack_en   (cfg_stack_en),
      .cfg_throttle   (cfg_throttle),
      .lsm_tx_en      (lsm_tx_en),
      .txq_count      (txq_count),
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
      .rtx_rp_data    (rtx_rp_data),
      .rtx_rp_stack   (rtx_rp_stack),
      .rtx_rp_protid  (rtx_rp_protid),
      .rtx_rp_seq     (rtx_rp_seq),
      .rtx_rp_sof     (rtx_rp_sof),
      .rtx_rp_eof     (rtx_rp_eof),
      .rtx_rp_first   (rtx_rp_first),
      .arb_rp_take    (arb_rp_take),
      .rxs_ack_pend   (rxs_ack_pend),
      .txp_credit     (txp_credit),
      .txp_need_fill  (txp_need_fill),
      .txp_pause_req  (txp_pause_req),
      .txp_level      (txp_level),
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
      .lsm_clear           (lsm_clear),
      .csr_replay_limit    (csr_replay_limit),
      .csr_retrain_limit   (csr_retrain_limit),
      .csr_flit_time       (csr_flit_time),
      .arb_valid_a1        (arb_valid_a1),
      .arb_lanes_a1        (arb_lanes_a1),
      .arb_data_a1         (arb_data_a1),
      .arb_kind_a1         (arb_kind_a1),
      .arb_stack_a1        (arb_stack_a1),
      .arb_protid_a1       (arb_protid_a1),
      .arb_seq_a1          (arb_seq_a1),
      .arb_hs_a1           (arb_hs_a1),
      .arb_sof_a1          (arb_sof_a1),
      .arb_eof_a1          (arb_eof_a1),
      .rdi_lp_valid        (rdi_lp_valid),
      .rdi_pl_trdy         (rdi_ready),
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

`ifdef BKD_F2
  // Format 2 runs on through the formatter and the packer, without parity
  logic             txf_valid_f1;
  logic [    S-1:0] txf_lanes_f1;
  logic [S*544-1:0] txf_data_f1;
  logic             txf_sof_f1;
  logic             txf_eof_f1;
  logic             txf_restart_f1;
  logic             txf_pds_f1;
  logic [     15:0] txf_pds_hdr_f1;

  bkd_txfmt #(
      .RDI_BYTES(RDI_BYTES)
  ) u_txfmt (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_retry      (1'b1),
      .lsm_session    (2'b00),
      .cfg_run        (cfg_run),
      .dp_start       (dp_start),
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
      .arb_restart_a1 (arb_restart_a1),
      .rxs_ack_pend   (rxs_ack_pend),
      .txf_valid_f1   (txf_valid_f1),
      .txf_lanes_f1   (txf_lanes_f1),
      .txf_data_f1    (txf_data_f1),
      .txf_sof_f1     (txf_sof_f1),
      .txf_eof_f1     (txf_eof_f1),
      .txf_restart_f1 (txf_restart_f1),
      .txf_pds_f1     (txf_pds_f1),
      .txf_pds_hdr_f1 (txf_pds_hdr_f1)
  );

  bkd_txpack #(
      .RDI_BYTES(RDI_BYTES)
  ) u_txpack (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_run        (cfg_run),
      .dp_start       (dp_start),
      .txf_valid_f1   (txf_valid_f1),
      .txf_lanes_f1   (txf_lanes_f1),
      .txf_data_f1    (txf_data_f1),
      .txf_sof_f1     (txf_sof_f1),
      .txf_eof_f1     (txf_eof_f1),
      .txf_restart_f1 (txf_restart_f1),
      .txf_pds_f1     (txf_pds_f1),
      .txf_pds_hdr_f1 (txf_pds_hdr_f1),
      .txp_credit     (txp_credit),
      .txp_need_fill  (txp_need_fill),
      .txp_pause_req  (txp_pause_req),
      .txp_level      (txp_level),
      .par_tx_mask    ('0),
      .par_tx_shift   (1'b0),
      .par_tx_data    ('0),
      .rdi_lp_valid   (rdi_lp_valid),
      .rdi_pl_trdy    (rdi_pl_trdy),
      .rdi_pl_stallreq(rdi_pl_stallreq)
  );

  assign rdi_ready = rdi_pl_trdy;
`else
  assign txp_credit    = CREDIT_W'(S);
  assign txp_need_fill = 1'b0;
  assign txp_pause_req = 1'b0;
  assign txp_level     = txp_level_free;
  assign rdi_lp_valid  = rdi_valid_q[1];
  assign rdi_ready     = 1'b1;
`endif

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic       first_q = 1'b1;
  logic [2:0] fmt_q;
  logic [1:0] stack_en_q;
  logic [1:0] throttle_q;
  logic [4:0] flit_time_q;
  logic       replay_q;
  logic       pending_q;
  logic [4:0] wait_q;
  logic       new_open_q;

  always_ff @(posedge lclk) begin
    first_q     <= 1'b0;
    fmt_q       <= cfg_fmt;
    stack_en_q  <= cfg_stack_en;
    throttle_q  <= cfg_throttle;
    flit_time_q <= csr_flit_time;
  end

  // Without the packer every beat reaches the RDI two stages after a1 and is
  // taken at once. The PHY leaves Active only after the stall handshake, so
  // the datapath never stops inside a new flit.
  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      replay_q    <= 1'b0;
      rdi_valid_q <= '0;
      new_open_q  <= 1'b0;
    end else begin
      if (arb_valid_a1 && arb_kind_a1[1:0] == 2'b01) new_open_q <= !arb_eof_a1;
      else if (arb_valid_a1) new_open_q <= 1'b0;
      run_q       <= cfg_run;
      replay_q    <= rtx_replay;
      rdi_valid_q <= {rdi_valid_q[0], arb_valid_a1} & {2{cfg_run}};
    end
  end

  // A format with retry, a configuration held while the datapath runs, and
  // no new Ack or Nak, RDI back-pressure or stall while a start is timed
  always_comb begin
    if (first_q) assume (!rst_n);
`ifdef BKD_F2
    assume (cfg_fmt == 3'd2);
`else
    assume (cfg_fmt >= 3'd3 && cfg_fmt <= 3'd6);
`endif
    assume (txq_count[4:0] <= QUEUE_MAX && txq_count[9:5] <= QUEUE_MAX);
    assume (!lsm_clear || !cfg_run);
`ifndef BKD_THROTTLE
    assume (cfg_throttle == 2'b00);
`endif
    if (!first_q && cfg_run) begin
      assume (cfg_fmt == fmt_q);
      assume (cfg_stack_en == stack_en_q);
      assume (cfg_throttle == throttle_q);
      assume (csr_flit_time == flit_time_q);
    end
    if (pending_q) begin
      assume (cfg_run);
      assume (!rxs_ack_valid);
      assume (rdi_pl_trdy);
      assume (!rdi_pl_stallreq);
    end
    assume (cfg_run || !new_open_q);
  end

  // ==========================================================================
  // Replay start
  // ==========================================================================
  // A Nak or Ack that raises rtx_replay starts a replay. The count runs from
  // that cycle to the first replayed beat in the a1 register, or in Format 2
  // to the load of the RDI output register that takes it. A replay that ends
  // with the buffer empty had nothing to send, which happens when the
  // handshake ends on a number that leaves no flit unacknowledged.
  logic start;
  logic replay_beat;
  logic ended;
  logic done;

  assign start = rst_n && cfg_run && rxs_ack_valid && rtx_replay && !replay_q;
  // At 512 bytes a throttled stack's replayed flit can come in slot 1,
  // behind a NOP in slot 0
  logic replay_lane;

  always_comb begin
    replay_lane = 1'b0;
    for (int lane = 0; lane < S; lane++) begin
      if (arb_lanes_a1[lane] && arb_kind_a1[2*lane+:2] == KIND_REPLAY) replay_lane = 1'b1;
    end
  end

  assign replay_beat = arb_valid_a1 && arb_sof_a1 && replay_lane;
  assign ended       = !rtx_replay && rtx_empty;

`ifdef BKD_F2
  // No replay beat is taken in the cycle before a start, so the first restart
  // beat on a1 while the count runs belongs to this replay. A throttle NOP
  // can precede its first replayed flit, and lane k of a restart beat starts
  // inside block k of a new beat. The packer entry of that block follows the
  // restart's closing entry, the residue and k blocks, and each load consumes
  // the entries that the packer takes.
  logic [2:0] restart_lane;
  logic [2:0] lane_q;
  logic       marked_q;
  logic       track_q;
  logic [5:0] ahead_q;
  logic       track_now;
  logic [5:0] ahead_now;
  logic       loaded;

  always_comb begin
    restart_lane = 3'd0;
    for (int lane = S - 1; lane >= 0; lane--) begin
      if (arb_lanes_a1[lane] && arb_kind_a1[2*lane+:2] == KIND_REPLAY) restart_lane = 3'(lane);
    end
  end

  assign track_now = marked_q || track_q;
  assign ahead_now = marked_q ?
      6'(txp_level) + 6'(u_txpack.u_f2.f2_restart_close) + 6'(lane_q) : ahead_q;
  assign loaded = track_now && (6'(u_txpack.u_f2.f2_taken) > ahead_now);
  assign done = loaded;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q   <= '0;
      marked_q <= 1'b0;
      track_q  <= 1'b0;
      ahead_q  <= '0;
    end else begin
      lane_q   <= restart_lane;
      marked_q <= pending_q && !start && arb_valid_a1 && arb_restart_a1;
      track_q  <= track_now && !loaded;
      if (track_now) ahead_q <= ahead_now - 6'(u_txpack.u_f2.f2_taken);
    end
  end
`else
  assign done = replay_beat;
`endif

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      wait_q    <= '0;
    end else if (start) begin
      pending_q <= 1'b1;
      wait_q    <= '0;
    end else if (pending_q) begin
      wait_q <= wait_q + 5'd1;
      if (done || ended) pending_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Bound
  // ==========================================================================
`ifdef BKD_F2
  // The load edge ends the cycle in which the packer takes the block, one
  // edge later than an a1 beat is seen. A throttled stack adds F, as in the
  // other formats.
  ap_replay_start :
  assert property (@(posedge lclk) !rst_n || !pending_q || done || ended ||
                   (wait_q < F2_BOUND - 2 + ((cfg_throttle != 2'b00) ? F : 0)));

  ap_restart_in :
  assert property (@(posedge lclk) !rst_n || !marked_q || (txf_valid_f1 && txf_restart_f1));

  // Reachability of a replay behind held residue
  cp_behind_residue :
  cover property (@(posedge lclk) rst_n && pending_q && done && wait_q >= 5'(F2_FILL + 4));

`ifdef BKD_LONGEST
  // Longest start
  // One cover for each start length in lclk from the Ack/Nak register to the
  // load, which is wait_q + 2 at the load, up to one past the bound with a
  // throttled stack. The longest length reached is the longest start within
  // the depth.
  localparam int LENGTH_TOP = F2_BOUND + F + 1;

  for (genvar length = 5; length <= LENGTH_TOP; length++) begin : g_length
    cp_length :
    cover property (@(posedge lclk) rst_n && pending_q && done && wait_q == 5'(length - 2));
  end
`endif
`else
  ap_replay_start :
  assert property (@(posedge lclk) !rst_n || !pending_q || done || ended || (wait_q < BOUND - 1));

  // Reachability of a replay start behind a new flit
  cp_behind_flit :
  cover property (@(posedge lclk) rst_n && pending_q && done && wait_q == START_COVER);
`endif

endmodule
