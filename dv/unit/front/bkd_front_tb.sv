// ============================================================================
// bkd_front_tb.sv : Format 2 transmit front end testbench
// ============================================================================

module bkd_front_tb #(
    parameter int RDI_BYTES = 256,
    parameter int STACKS    = 2
);

  `include "bkd_defs.vh"

  localparam int S = RDI_BYTES / 64;
  localparam int W = RDI_BYTES * 8;
  localparam int BEAT_BITS = S * BKD_BLOCK_BITS;
  localparam int CREDIT_W = (S == 8) ? 4 : 3;
  localparam int LEVEL_W = (S == 8) ? 6 : 5;
  // 256-byte flit slots of a beat in Format 6
  localparam int SLOTS = (S == 8) ? 2 : 1;
  localparam int FLIT_BITS = 4 * BKD_BLOCK_BITS;
  // Lanes of a receive group: four, or eight at 512 bytes
  localparam int GROUP = (S > 4) ? S : 4;

  // ==========================================================================
  // Options
  // ==========================================================================
  string test_name;
  int    cycles = 6000;
  int    retry = 1;
  int    throttle = 0;
  int    replay_rate = 40;
  int    pause_rate = 0;
  int    handshake = 0;
  int    credit_full = 0;
  int    drop_rate = 16;
  int    run_drop = 0;
  int    format = 2;
  int    sparse = 0;
  int    want_split = 0;
  int    packer = 0;
  int    parity_n = 0;
  int    burst = 0;
  int    trdy_percent = 100;
  int    stall_rate = 0;

  initial begin
    if (!$value$plusargs("NAME=%s", test_name)) test_name = "front";
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("RETRY=%d", retry));
    void'($value$plusargs("THROTTLE=%d", throttle));
    void'($value$plusargs("REPLAY_RATE=%d", replay_rate));
    void'($value$plusargs("PAUSE_RATE=%d", pause_rate));
    void'($value$plusargs("HANDSHAKE=%d", handshake));
    void'($value$plusargs("CREDIT_FULL=%d", credit_full));
    void'($value$plusargs("DROP_RATE=%d", drop_rate));
    void'($value$plusargs("RUN_DROP=%d", run_drop));
    void'($value$plusargs("FORMAT=%d", format));
    void'($value$plusargs("SPARSE=%d", sparse));
    void'($value$plusargs("WANT_SPLIT=%d", want_split));
    void'($value$plusargs("PACKER=%d", packer));
    void'($value$plusargs("PARITY_N=%d", parity_n));
    void'($value$plusargs("BURST=%d", burst));
    void'($value$plusargs("TRDY_PCT=%d", trdy_percent));
    void'($value$plusargs("STALL_RATE=%d", stall_rate));
    if (format != 2 && (format != 6 || S < 4))
      $fatal(1, "FORMAT=6 runs at RDI_BYTES=256 and 512 only");
    if (parity_n != 0 && packer == 0) $fatal(1, "PARITY_N needs PACKER=1");
  end

  // ==========================================================================
  // Clock, reset and control
  // ==========================================================================
  logic              lclk;
  logic              rst_n;
  logic [       2:0] cfg_fmt;
  logic              cfg_retry;
  logic              dp_run;
  logic              dp_start;
  logic [       1:0] cfg_stack_en;
  logic [       1:0] cfg_throttle;
  logic [STACKS-1:0] lsm_tx_en;
  int                cycle;

  initial lclk = 1'b0;
  always #1 lclk = ~lclk;

  int errors;
  int checks;

  function automatic void expect_true(input logic condition, input string reason);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("[%0d] ERROR %s", cycle, reason);
    end
  endfunction

  function automatic logic [7:0] seq_next(logic [7:0] seq);
    return (seq == 8'd255) ? 8'd1 : seq + 8'd1;
  endfunction

  // ==========================================================================
  // Nets
  // ==========================================================================
  logic [          STACKS-1:0] fdi_lp_valid;
  logic [        STACKS*S-1:0] fdi_lp_lanes;
  logic [        STACKS*W-1:0] fdi_lp_data;
  logic [      STACKS*2*S-1:0] fdi_lp_protid;
  wire  [          STACKS-1:0] fdi_pl_ready;
  wire  [          STACKS-1:0] fdi_pl_valid;
  wire  [        STACKS*S-1:0] fdi_pl_lanes;
  wire  [        STACKS*W-1:0] fdi_pl_data;
  wire  [      STACKS*2*S-1:0] fdi_pl_protid;
  logic [          STACKS-1:0] fdi_lp_ready;
  wire  [          STACKS-1:0] fdi_pl_error;

  wire  [        STACKS*5-1:0] txq_count;
  wire  [STACKS*BEAT_BITS-1:0] txq_data;
  wire  [      STACKS*2*S-1:0] txq_protid;
  wire  [        STACKS*4-1:0] txq_pop;
  logic [          STACKS-1:0] rxq_wr;
  logic [    STACKS*GROUP-1:0] rxq_lanes;
  logic [       GROUP*512-1:0] rxq_data;
  logic [         2*GROUP-1:0] rxq_protid;
  wire  [          STACKS-1:0] rxq_room;
  wire  [          STACKS-1:0] fdi_ue_tx_hdr;
  wire  [       STACKS*16-1:0] fdi_ue_hdr;

  logic [                 7:0] rtx_next_seq;
  logic                        rtx_room;
  logic                        rtx_replay;
  logic                        rtx_hs;
  logic                        rtx_hs_nop;
  logic                        rtx_rp_valid;
  logic [               S-1:0] rtx_rp_lanes;
  logic [       BEAT_BITS-1:0] rtx_rp_data;
  logic [               S-1:0] rtx_rp_stack;
  logic [             2*S-1:0] rtx_rp_protid;
  logic [             8*S-1:0] rtx_rp_seq;
  logic                        rtx_rp_first;
  wire                         arb_rp_take;
  logic                        rxs_ack_pend;
  logic                        rxs_nak_sched;
  logic [                 7:0] rxs_good_seq;
  logic [        CREDIT_W-1:0] txp_credit;
  logic                        txp_pause_req;
  // A full packer residue, so the arbiter never fills a beat with NOP lanes
  // here. The fill rule is checked at the top level by the wire monitor.
  logic [         LEVEL_W-1:0] txp_level = LEVEL_W'((S == 8) ? 40 : 24);

  wire                         arb_valid_a1;
  wire  [               S-1:0] arb_lanes_a1;
  wire  [       BEAT_BITS-1:0] arb_data_a1;
  wire  [             2*S-1:0] arb_kind_a1;
  wire  [               S-1:0] arb_stack_a1;
  wire  [             2*S-1:0] arb_protid_a1;
  wire  [             8*S-1:0] arb_seq_a1;
  wire                         arb_sof_a1;
  wire                         arb_eof_a1;
  wire  [               S-1:0] arb_explicit_a1;
  wire  [               S-1:0] arb_hs_a1;
  wire                         arb_pds_a1;
  wire  [                 7:0] arb_pds_seq_a1;
  wire                         arb_restart_a1;

  wire                         txf_ack_sent;
  wire  [                 3:0] txf_nak_sent_cnt;
  wire                         txf_valid_f1;
  wire  [               S-1:0] txf_lanes_f1;
  wire  [ S*BKD_LANE_BITS-1:0] txf_data_f1;
  wire                         txf_sof_f1;
  wire                         txf_eof_f1;
  wire                         txf_restart_f1;
  wire                         txf_pds_f1;
  wire  [                15:0] txf_pds_hdr_f1;

  // Packer and its parity windows, with +PACKER=1
  wire  [        CREDIT_W-1:0] pack_credit;
  wire                         pack_need_fill;
  wire                         pack_paused;
  wire                         pack_pause_req;
  wire  [         LEVEL_W-1:0] pack_level;
  wire                         pack_load;
  wire  [       BEAT_BITS-1:0] pack_next_data;
  wire                         rdi_lp_valid;
  wire  [               W-1:0] rdi_lp_data;
  wire  [               S-1:0] pack_hs;
  wire                         rdi_lp_stallack;
  logic [               S-1:0] par_mask;
  logic [               S-1:0] par_step;
  logic                        par_shift;
  logic                        rdi_pl_trdy;
  logic                        rdi_pl_stallreq;

  wire  [        CREDIT_W-1:0] arb_credit = (packer != 0) ? pack_credit : txp_credit;
  wire                         arb_need_fill = (packer != 0) && pack_need_fill;
  wire                         arb_pause_req = (packer != 0) ? pack_pause_req : txp_pause_req;
  wire  [         LEVEL_W-1:0] arb_level = (packer != 0) ? pack_level : txp_level;

  // ==========================================================================
  // Units under test
  // ==========================================================================
  for (genvar stack = 0; stack < STACKS; stack++) begin : g_fdi
    bkd_fdi #(
        .RDI_BYTES(RDI_BYTES),
        .STACK_ID (stack)
    ) u_fdi (
        .lclk              (lclk),
        .rst_n             (rst_n),
        .fdi_lp_valid      (fdi_lp_valid[stack]),
        .fdi_lp_lanes      (fdi_lp_lanes[stack*S+:S]),
        .fdi_lp_data       (fdi_lp_data[stack*W+:W]),
        .fdi_lp_protid     (fdi_lp_protid[stack*2*S+:2*S]),
        .fdi_pl_ready      (fdi_pl_ready[stack]),
        .fdi_pl_valid      (fdi_pl_valid[stack]),
        .fdi_pl_lanes      (fdi_pl_lanes[stack*S+:S]),
        .fdi_pl_data       (fdi_pl_data[stack*W+:W]),
        .fdi_pl_protid     (fdi_pl_protid[stack*2*S+:2*S]),
        .fdi_lp_ready      (fdi_lp_ready[stack]),
        .fdi_lp_state_req  (4'd0),
        .fdi_pl_state_sts  (),
        .fdi_pl_inband_pres(),
        .fdi_pl_error      (fdi_pl_error[stack]),
        .fdi_lp_linkerror  (1'b0),
        .cfg_fmt           (cfg_fmt),
        .lsm_state         (BKD_ST_ACTIVE),
        .lsm_inband_pres   (1'b1),
        .lsm_tx_en         (lsm_tx_en[stack]),
        .lsm_flush         (1'b0),
        .lsm_clear         (1'b0),
        .fdi_state_req     (),
        .fdi_linkerror_req (),
        .txq_count         (txq_count[stack*5+:5]),
        .txq_data          (txq_data[stack*BEAT_BITS+:BEAT_BITS]),
        .txq_protid        (txq_protid[stack*2*S+:2*S]),
        .txq_pop           (txq_pop[stack*4+:4]),
        .rxq_wr            (rxq_wr[stack]),
        .rxq_lanes         (rxq_lanes[stack*GROUP+:GROUP]),
        .rxq_data          (rxq_data),
        .rxq_protid        (rxq_protid),
        .rxq_room          (rxq_room[stack]),
        .fdi_ue_tx_hdr     (fdi_ue_tx_hdr[stack]),
        .fdi_ue_hdr        (fdi_ue_hdr[stack*16+:16])
    );
  end

  bkd_arb #(
      .RDI_BYTES(RDI_BYTES),
      .STACKS   (STACKS)
  ) u_arb (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_run        (dp_run),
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
      .rtx_rp_sof     (rtx_rp_valid),
      .rtx_rp_eof     (rtx_rp_valid),
      .rtx_rp_first   (rtx_rp_first),
      .arb_rp_take    (arb_rp_take),
      .rxs_ack_pend   (rxs_ack_pend),
      .txp_credit     (arb_credit),
      .txp_need_fill  (arb_need_fill),
      .txp_pause_req  (arb_pause_req),
      .txp_level      (arb_level),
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

  bkd_txfmt #(
      .RDI_BYTES(RDI_BYTES)
  ) u_txfmt (
      .lclk            (lclk),
      .rst_n           (rst_n),
      .cfg_fmt         (cfg_fmt),
      .cfg_retry       (cfg_retry),
      .lsm_session     (2'b00),
      .cfg_run         (dp_run),
      .dp_start        (dp_start),
      .arb_valid_a1    (arb_valid_a1),
      .arb_lanes_a1    (arb_lanes_a1),
      .arb_data_a1     (arb_data_a1),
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
      .rxs_ack_pend    (rxs_ack_pend),
      .rxs_nak_sched   (rxs_nak_sched),
      .rxs_good_seq    (rxs_good_seq),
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

  bkd_txpack #(
      .RDI_BYTES(RDI_BYTES)
  ) u_txpack (
      .lclk            (lclk),
      .rst_n           (rst_n),
      .cfg_fmt         (cfg_fmt),
      .cfg_run         (dp_run && packer != 0),
      .dp_start        (dp_start),
      .txf_valid_f1    (txf_valid_f1),
      .txf_lanes_f1    (txf_lanes_f1),
      .txf_data_f1     (txf_data_f1),
      .txf_sof_f1      (txf_sof_f1),
      .txf_eof_f1      (txf_eof_f1),
      .txf_restart_f1  (txf_restart_f1),
      .txf_pds_f1      (txf_pds_f1),
      .txf_pds_hdr_f1  (txf_pds_hdr_f1),
      .txf_hs_f1       ('0),
      .txp_credit      (pack_credit),
      .txp_need_fill   (pack_need_fill),
      .txp_paused      (pack_paused),
      .txp_pause_req   (pack_pause_req),
      .txp_level       (pack_level),
      .par_tx_mask     (par_mask),
      .par_tx_mask_step(par_step),
      .par_tx_mask_hold(par_mask),
      .par_tx_shift    (par_shift),
      .txp_load        (pack_load),
      .txp_next_data   (pack_next_data),
      .par_tx_data     ('0),
      .rdi_lp_valid    (rdi_lp_valid),
      .rdi_lp_data     (rdi_lp_data),
      .txp_hs_p1       (pack_hs),
      .rdi_pl_trdy     (rdi_pl_trdy),
      .rdi_pl_stallreq (rdi_pl_stallreq),
      .rdi_lp_stallack (rdi_lp_stallack)
  );

  // ==========================================================================
  // FDI sources
  // ==========================================================================
  typedef struct packed {
    logic [511:0] data;
    logic [1:0]   protid;
    logic         stack;
  } flit_t;

  flit_t              expected  [STACKS] [$];
  int                 offered   [STACKS];
  int                 dropped   [STACKS];
  int                 sent_new  [STACKS];
  logic  [STACKS-1:0] source_on;

  always @(posedge lclk) begin
    for (int stack = 0; stack < STACKS; stack++) begin
      if (!rst_n) begin
        fdi_lp_valid[stack] <= 1'b0;
      end else if (!fdi_lp_valid[stack] || fdi_pl_ready[stack]) begin
        if (fdi_lp_valid[stack] && format == 6) begin
          // A transfer holds one 256-byte flit per valid slot, its identifier
          // in header bits 7:6
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (!fdi_lp_lanes[stack*S+4*slot]) begin
              // slot not sent
            end else if (fdi_lp_data[stack*W+slot*FLIT_BITS+6+:2] == 2'b00) begin
              dropped[stack]++;
            end else begin
              for (int block = 0; block < 4; block++) begin
                expected[stack].push_back('{fdi_lp_data[stack*W+slot*FLIT_BITS+block*512+:512],
                                          fdi_lp_data[stack*W+slot*FLIT_BITS+6+:2], stack[0]});
                offered[stack]++;
              end
            end
          end
        end else if (fdi_lp_valid[stack]) begin
          for (int lane = 0; lane < S; lane++) begin
            if (fdi_lp_lanes[stack*S+lane]) begin
              if (fdi_lp_protid[stack*2*S+2*lane+:2] == 2'b00) begin
                dropped[stack]++;
              end else begin
                expected[stack].push_back('{fdi_lp_data[stack*W+lane*512+:512],
                                          fdi_lp_protid[stack*2*S+2*lane+:2], stack[0]});
                offered[stack]++;
              end
            end
          end
        end
        fdi_lp_valid[stack] <= source_on[stack] && (burst != 0 || $urandom_range(
            0, 3
        ) != 0) && (sparse == 0 || stack == 0 || $urandom_range(
            0, sparse
        ) == 0);
        begin
          int count;
          // Bursts are saturated
          count = (burst != 0) ? S : $urandom_range(1, S);
          // Format 6 at 512 bytes sends slot 0 alone or both slots
          if (format == 6 && S == 8) count = (count > 4) ? 8 : 4;
          for (int lane = 0; lane < S; lane++) begin
            fdi_lp_lanes[stack*S+lane] <= (format == 6 && S == 4) || (lane < count);
            fdi_lp_data[stack*W+lane*512+:512] <= {16{$urandom()}};
            fdi_lp_protid[stack*2*S+2*lane+:2] <= ($urandom_range(
                0, drop_rate
            ) == 0) ? 2'b00 : 2'($urandom_range(
                1, 3
            ));
          end
          if (format == 6) begin
            for (int slot = 0; slot < SLOTS; slot++) begin
              fdi_lp_data[stack*W+slot*FLIT_BITS+6+:2] <= ($urandom_range(0, drop_rate) == 0) ?
                  2'b00 : 2'($urandom_range(1, 3));
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Retry buffer model
  // ==========================================================================
  flit_t                 sent_by_seq    [256];
  logic  [FLIT_BITS-1:0] flit_by_seq    [256];
  logic                  seq_stored     [256];
  logic  [          7:0] next_q;
  logic  [          7:0] oldest;
  int                    replay_left;
  logic  [          7:0] replay_seq;
  int                    replay_wait;
  logic                  replay_first;
  int                    replays;
  int                    restarts;
  int                    hs_count;
  int                    pds_count;
  int                    implicit_count;

  // NEW lanes on a1 advance the next number at once
  always_comb begin
    logic [7:0] seq;
    seq = next_q;
    if (arb_valid_a1 && format == 6) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (arb_sof_a1 && arb_lanes_a1[4*slot] && arb_kind_a1[8*slot+:2] == BKD_KIND_NEW &&
            seq != 8'd0)
          seq = seq_next(seq);
      end
    end else if (arb_valid_a1) begin
      for (int lane = 0; lane < S; lane++) begin
        if (arb_lanes_a1[lane] && arb_kind_a1[2*lane+:2] == BKD_KIND_NEW && seq != 8'd0)
          seq = seq_next(seq);
      end
    end
    rtx_next_seq = seq;
  end

  // Replay beats of up to S consecutive flits, or in Format 6 of up to SLOTS
  // flits in the a1 layout
  always_comb begin
    logic [7:0] seq;
    int         count;
    rtx_rp_valid  = rtx_replay && (replay_wait == 0) && (replay_left > 0);
    rtx_rp_lanes  = '0;
    rtx_rp_data   = '0;
    rtx_rp_stack  = '0;
    rtx_rp_protid = '0;
    rtx_rp_seq    = '0;
    rtx_rp_first  = replay_first;
    count         = (format == 6) ? 1 : (replay_left < S) ? replay_left : S;
    seq           = replay_seq;
    if (format == 6) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot < replay_left || slot == 0) begin
          rtx_rp_data[slot*FLIT_BITS+:FLIT_BITS] = flit_by_seq[seq];
          for (int block = 4 * slot; block < 4 * slot + 4; block++) begin
            rtx_rp_lanes[block]       = 1'b1;
            rtx_rp_stack[block]       = sent_by_seq[seq].stack;
            rtx_rp_protid[2*block+:2] = sent_by_seq[seq].protid;
            rtx_rp_seq[8*block+:8]    = seq;
          end
          seq = seq_next(seq);
        end
      end
      count = 0;
    end
    for (int lane = 0; lane < S; lane++) begin
      if (lane < count) begin
        rtx_rp_lanes[lane]         = 1'b1;
        rtx_rp_data[lane*512+:512] = sent_by_seq[seq].data;
        rtx_rp_stack[lane]         = sent_by_seq[seq].stack;
        rtx_rp_protid[2*lane+:2]   = sent_by_seq[seq].protid;
        rtx_rp_seq[8*lane+:8]      = seq;
        seq                        = seq_next(seq);
      end
    end
  end

  // Replay flits expected on a1, in order
  logic [7:0] replay_expect[$];
  logic       dp_run_q;

  always @(posedge lclk) dp_run_q <= dp_run;

  always @(posedge lclk) begin
    if (!rst_n) begin
      next_q <= (retry != 0) ? 8'd1 : 8'd0;
      for (int seq = 0; seq < 256; seq++) seq_stored[seq] <= 1'b0;
      oldest       <= 8'd1;
      rtx_replay   <= 1'b0;
      replay_left  <= 0;
      replay_wait  <= 0;
      replay_first <= 1'b0;
      rtx_hs       <= 1'b0;
      rtx_hs_nop   <= 1'b0;
    end else if (!dp_run && !dp_run_q) begin
      // Replays and flits held for them are dropped with the datapath, one
      // cycle late so that the last beat on a1 is still checked
      rtx_replay   <= 1'b0;
      replay_left  <= 0;
      replay_first <= 1'b0;
      rtx_hs       <= 1'b0;
      rtx_hs_nop   <= 1'b0;
      replay_expect.delete();
    end else begin
      next_q <= rtx_next_seq;
      if (arb_valid_a1 && format == 6) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          logic [7:0] seq;
          seq = arb_seq_a1[32*slot+:8];
          if (arb_sof_a1 && arb_lanes_a1[4*slot] && arb_kind_a1[8*slot+:2] == BKD_KIND_NEW &&
              seq != 8'd0) begin
            flit_by_seq[seq] <= arb_data_a1[slot*FLIT_BITS+:FLIT_BITS];
            sent_by_seq[seq] <= '{'0, arb_protid_a1[8*slot+:2], arb_stack_a1[4*slot]};
            seq_stored[seq]  <= 1'b1;
          end
        end
      end else if (arb_valid_a1) begin
        for (int lane = 0; lane < S; lane++) begin
          logic [7:0] seq;
          seq = arb_seq_a1[8*lane+:8];
          if (arb_lanes_a1[lane] && arb_kind_a1[2*lane+:2] == BKD_KIND_NEW && seq != 8'd0)
            seq_stored[seq] <= 1'b1;
          if (arb_lanes_a1[lane] && arb_kind_a1[2*lane+:2] == BKD_KIND_NEW && seq != 8'd0)
            sent_by_seq[seq] <= '{
                arb_data_a1[lane*512+:512],
                arb_protid_a1[2*lane+:2],
                arb_stack_a1[lane]
            };
        end
      end
      if (replay_wait > 0) replay_wait <= replay_wait - 1;

      // Take of a beat
      if (arb_rp_take) begin
        int         count;
        logic [7:0] seq;
        count = (format == 6) ? ((replay_left < SLOTS) ? replay_left : SLOTS) :
            (replay_left < S) ? replay_left : S;
        seq = replay_seq;
        for (int lane = 0; lane < count; lane++) begin
          replay_expect.push_back(seq);
          seq = seq_next(seq);
        end
        replay_first <= 1'b0;
        // An Ack that purges during a replay makes it skip flits
        if (replay_left > count + 1 && $urandom_range(0, 7) == 0) begin
          replay_left <= replay_left - count - 1;
          replay_seq  <= seq_next(seq);
        end else begin
          replay_left <= replay_left - count;
          replay_seq  <= seq;
        end
        if (replay_left - count <= 0) rtx_replay <= 1'b0;
      end

      // Start a replay from a recent flit, or end a handshake with one
      rtx_hs_nop <= 1'b0;
      if (rtx_hs) begin
        if ($urandom_range(0, 15) == 0) rtx_hs_nop <= 1'b1;
        if (handshake == 0 || $urandom_range(0, 299) == 0) begin
          rtx_hs <= 1'b0;
          hs_count++;
        end
      end else if (!rtx_replay && retry && next_q != 8'd0 && replay_rate != 0 && $urandom_range(
              0, replay_rate * 10
          ) == 0 && (u_arb.arb_lane_send == 1'b0 || $urandom_range(
              0, 1
          ) == 0)) begin
        int         depth;
        logic [7:0] first;
        depth = $urandom_range(1, 12);
        first = next_q;
        for (int back = 0; back < depth; back++) first = (first == 8'd1) ? 8'd255 : first - 8'd1;
        if (seq_stored[first]) begin
          rtx_replay   <= 1'b1;
          replay_left  <= depth;
          replay_seq   <= first;
          replay_wait  <= 2;
          replay_first <= 1'b1;
          replays++;
        end
      end else if (!rtx_replay && handshake != 0 && $urandom_range(0, 999) == 0) begin
        rtx_hs <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Link and receiver stimulus
  // ==========================================================================
  always @(posedge lclk) begin
    if (!rst_n) begin
      txp_credit    <= 3'd0;
      txp_pause_req <= 1'b0;
      rxs_ack_pend  <= 1'b0;
      rxs_nak_sched <= 1'b0;
      rxs_good_seq  <= 8'd0;
      rtx_room      <= 1'b0;
      rdi_pl_trdy   <= 1'b1;
    end else begin
      txp_credit <= credit_full ? CREDIT_W'(S) :
          (format == 6 && S == 8) ? CREDIT_W'(4 * $urandom_range(
          0, 2
      )) : (format == 6) ? CREDIT_W'(S * $urandom_range(
          0, 1
      )) : CREDIT_W'($urandom_range(
          0, S
      ));
      if (pause_rate != 0 && format == 2 && $urandom_range(0, pause_rate) == 0)
        txp_pause_req <= ~txp_pause_req;
      rtx_room    <= ($urandom_range(0, 9) != 0);
      rdi_pl_trdy <= credit_full || ($urandom_range(0, 99) < trdy_percent);
      if ($urandom_range(0, 3) == 0) rxs_ack_pend <= $urandom_range(0, 1);
      if ($urandom_range(0, 63) == 0) rxs_nak_sched <= ~rxs_nak_sched;
      if ($urandom_range(0, 7) == 0) rxs_good_seq <= 8'($urandom_range(1, 255));
    end
  end

  // Receive groups: any lane pattern for each stack
  flit_t rx_expected[STACKS] [$];
  int    rx_written [STACKS];
  int    rx_read    [STACKS];

  always @(posedge lclk) begin
    if (!rst_n) begin
      rxq_wr       <= '0;
      rxq_lanes    <= '0;
      fdi_lp_ready <= '0;
    end else begin
      logic [GROUP-1:0] free;
      free = '1;
      for (int stack = 0; stack < STACKS; stack++) begin
        logic [GROUP-1:0] mask;
        if (GROUP == 4) begin
          mask = (format == 6) ? (($urandom_range(0, STACKS) == stack) ? 4'hf : 4'h0) :
              4'($urandom_range(0, 15)) & free;
        end else if (format == 6) begin
          // Each 256-byte slot of the group goes to one stack or to none
          mask = '0;
          for (int slot = 0; slot < GROUP / 4; slot++) begin
            if ($urandom_range(0, STACKS) == stack) mask[4*slot+:4] = 4'hf;
          end
          mask = mask & free;
        end else begin
          mask = GROUP'($urandom_range(0, 255)) & free;
        end
        free = free & ~mask;
        rxq_wr[stack]                 <= rxq_room[stack] && (mask != '0);
        rxq_lanes[stack*GROUP+:GROUP] <= mask;
        fdi_lp_ready[stack]           <= ($urandom_range(0, 2) != 0);
      end
      for (int lane = 0; lane < GROUP; lane++) begin
        rxq_data[lane*512+:512] <= {16{$urandom()}};
        rxq_protid[2*lane+:2]   <= 2'($urandom_range(1, 3));
      end
    end
  end

  always @(posedge lclk) begin
    if (rst_n) begin
      for (int stack = 0; stack < STACKS; stack++) begin
        if (fdi_pl_valid[stack] && fdi_lp_ready[stack]) begin
          for (int lane = 0; lane < S; lane++) begin
            if (fdi_pl_lanes[stack*S+lane]) begin
              flit_t want;
              want = rx_expected[stack].pop_front();
              expect_true(
                  fdi_pl_data[stack*W+lane*512+:512] == want.data &&
                          fdi_pl_protid[stack*2*S+2*lane+:2] == want.protid,
                  $sformatf("stack %0d received flit out of order", stack));
              rx_read[stack]++;
            end
          end
        end
        if (rxq_wr[stack]) begin
          for (int lane = 0; lane < GROUP; lane++) begin
            if (rxq_lanes[stack*GROUP+lane]) begin
              rx_expected[stack].push_back('{rxq_data[lane*512+:512], rxq_protid[2*lane+:2],
                                           stack[0]});
              rx_written[stack]++;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Checks on a1 and f1
  // ==========================================================================
  always @(posedge lclk) begin
    // A beat on a1 was taken from its queue even when dp_run has just fallen
    if (rst_n && arb_valid_a1) begin
      for (int lane = 0; lane < S; lane++) begin
        if (arb_lanes_a1[lane]) begin
          logic [1:0] kind;
          kind = arb_kind_a1[2*lane+:2];
          if (kind == BKD_KIND_NEW) begin
            flit_t want;
            int    stack;
            stack = arb_stack_a1[lane];
            if (expected[stack].size() == 0) begin
              expect_true(1'b0, "NEW flit with nothing offered");
            end else begin
              want = expected[stack].pop_front();
              expect_true(
                  arb_data_a1[lane*512+:512] == want.data &&
                          arb_protid_a1[2*lane+:2] == want.protid,
                  $sformatf("stack %0d NEW flit not the oldest offered", stack));
            end
            sent_new[stack]++;
          end else if (kind == BKD_KIND_REPLAY && format == 6) begin
            // One 256-byte flit in each slot of the beat
            logic [7:0] seq;
            seq = arb_seq_a1[8*lane+:8];
            if (lane % 4 == 0) begin
              expect_true(replay_expect.size() != 0 && replay_expect[0] == seq, $sformatf(
                          "replay flit %0d out of order", seq));
              if (replay_expect.size() != 0) void'(replay_expect.pop_front());
            end
            expect_true(
                arb_data_a1[lane*512+:512] == flit_by_seq[seq][(lane%4)*512+:512] &&
                        arb_stack_a1[lane] == sent_by_seq[seq].stack,
                $sformatf("replay flit %0d payload", seq));
          end else if (kind == BKD_KIND_REPLAY) begin
            logic [7:0] seq;
            seq = arb_seq_a1[8*lane+:8];
            expect_true(replay_expect.size() != 0 && replay_expect[0] == seq, $sformatf(
                        "replay flit %0d out of order", seq));
            if (replay_expect.size() != 0) void'(replay_expect.pop_front());
            expect_true(
                arb_data_a1[lane*512+:512] == sent_by_seq[seq].data &&
                        arb_stack_a1[lane] == sent_by_seq[seq].stack,
                $sformatf("replay flit %0d payload", seq));
          end
        end
      end
      if (arb_restart_a1) restarts++;
      if (arb_pds_a1) pds_count++;
    end
    if (rst_n && txf_valid_f1) begin
      for (int lane = 0; lane < S; lane++) begin
        if (txf_lanes_f1[lane] && txf_data_f1[lane*544+6+:2] != 2'b00 &&
            txf_data_f1[lane*544+12+:2] != 2'b01)
          implicit_count++;
      end
    end
  end

  // Throttle over flit positions: each Format 2 lane, or each 256-byte flit
  // slot. The last stack is kept across beats and pauses and dropped when
  // dp_run falls.
  logic last_payload_q;
  logic last_stack_q;
  int   throttle_gaps;
  int   throttled_sent;
  int   slot_pairs;
  int   slot_splits;

  // Beats with two flit slots, and replayed pairs split by a NOP
  always @(posedge lclk) begin
    if (rst_n && dp_run && arb_valid_a1 && format == 6 && SLOTS == 2 && arb_lanes_a1[4]) begin
      logic [1:0] first;
      logic [1:0] second;
      first  = arb_kind_a1[1:0];
      second = arb_kind_a1[2*(S/2)+:2];
      if (first != BKD_KIND_NOP && second != BKD_KIND_NOP) slot_pairs++;
      if ((first == BKD_KIND_REPLAY && second == BKD_KIND_NOP) ||
          (first == BKD_KIND_NOP && second == BKD_KIND_REPLAY))
        slot_splits++;
    end
  end

  always @(posedge lclk) begin
    logic last_payload;
    logic last_stack;
    last_payload = last_payload_q;
    last_stack   = last_stack_q;
    if (!rst_n || !dp_run) begin
      last_payload = 1'b0;
    end else if (arb_valid_a1) begin
      for (int lane = 0; lane < S; lane++) begin
        logic [1:0] kind;
        kind = arb_kind_a1[2*lane+:2];
        if (arb_lanes_a1[lane] && (format == 2 || (lane % 4 == 0 && arb_sof_a1))) begin
          if (kind == BKD_KIND_NEW || kind == BKD_KIND_REPLAY) begin
            if (cfg_throttle[arb_stack_a1[lane]]) begin
              throttled_sent++;
              expect_true(!(last_payload && last_stack == arb_stack_a1[lane]), $sformatf(
                          "throttled stack %0d in two consecutive positions", arb_stack_a1[lane]));
            end
            last_payload = 1'b1;
            last_stack   = arb_stack_a1[lane];
          end else begin
            if (last_payload && cfg_throttle[last_stack]) throttle_gaps++;
            last_payload = 1'b0;
          end
        end
      end
    end
    last_payload_q <= last_payload;
    last_stack_q   <= last_stack;
  end

  // ==========================================================================
  // Packer output
  // ==========================================================================
  // Slot j of the stream is parity when j mod 1025N is at least 1024N
  longint beats_loaded;
  longint blocks_loaded;
  logic   pack_started;
  int     pack_pauses;
  int     parity_beats;

  function automatic logic [S-1:0] parity_lanes(longint beat);
    logic [S-1:0] mask = '0;
    if (parity_n != 0) begin
      for (int lane = 0; lane < S; lane++) begin
        mask[lane] = ((beat * S + lane) % (1025 * parity_n)) >= (1024 * parity_n);
      end
    end
    return mask;
  endfunction

  always_comb begin
    par_mask  = parity_lanes(beats_loaded);
    par_step  = parity_lanes(beats_loaded + 1);
    par_shift = dp_run && parity_n != 0 && parity_n < S;
  end

  // Output idle in a running stream only where a flit boundary meets a beat
  // boundary, which for whole 256-byte flits is a multiple of four data blocks
  always @(posedge lclk) begin
    if (!rst_n || !dp_run || packer == 0) begin
      beats_loaded  <= 0;
      blocks_loaded <= 0;
      pack_started  <= 1'b0;
    end else begin
      if (format == 6 && pack_started && !rdi_lp_valid) begin
        pack_pauses++;
        expect_true(blocks_loaded % 4 == 0, $sformatf(
                    "output idle after %0d data blocks, inside a flit", blocks_loaded));
      end
      if (pack_load) begin
        beats_loaded  <= beats_loaded + 1;
        blocks_loaded <= blocks_loaded + S - $countones(par_mask);
        pack_started  <= 1'b1;
        if (par_mask != '0) parity_beats++;
      end
    end
  end

  // Bursts: the sources stop for a while, so the arbiter has only Ack NOPs or
  // nothing. With parity the stop point walks across the last beats of the
  // window, so the queue runs dry with the parity slot at each lane.
  int bursts;

  initial begin
    @(posedge source_on[0]);
    while (burst != 0) begin
      if (parity_n != 0) begin
        longint window;
        longint lead;
        window = 1024 * parity_n;
        lead   = 4 * (bursts % 24);
        while (burst != 0 && ((blocks_loaded + lead) % window) >= 32) @(posedge lclk);
        while (burst != 0 && ((blocks_loaded + lead) % window) < 32) @(posedge lclk);
      end else begin
        repeat ($urandom_range(burst / 2, burst)) @(posedge lclk);
      end
      if (burst == 0) break;
      source_on <= '0;
      repeat ($urandom_range(2, 48)) @(posedge lclk);
      if (burst == 0) break;
      source_on <= '1;
      bursts++;
    end
  end

  // Stall requests held to their acknowledge, or dropped after a few lclk
  int stalls;
  int stall_acks;

  initial begin
    rdi_pl_stallreq = 1'b0;
    @(posedge source_on[0]);
    while (stall_rate != 0) begin
      int hold;
      repeat ($urandom_range(stall_rate / 2, stall_rate)) @(posedge lclk);
      if (stall_rate == 0) break;
      hold = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 12) : 200;
      rdi_pl_stallreq <= 1'b1;
      stalls++;
      repeat (hold) begin
        @(posedge lclk);
        if (rdi_lp_stallack) break;
      end
      if (rdi_lp_stallack) begin
        stall_acks++;
        expect_true(blocks_loaded % 4 == 0, $sformatf(
                    "stall acknowledged after %0d data blocks, inside a flit", blocks_loaded));
        repeat ($urandom_range(1, 6)) @(posedge lclk);
      end
      rdi_pl_stallreq <= 1'b0;
      @(posedge lclk);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    rst_n        = 1'b0;
    cfg_fmt      = BKD_FMT_NONE;
    cfg_retry    = 1'b0;
    dp_run       = 1'b0;
    dp_start     = 1'b0;
    cfg_stack_en = (STACKS == 2) ? 2'b11 : 2'b01;
    cfg_throttle = 2'b00;
    lsm_tx_en    = '0;
    source_on    = '0;
    repeat (4) @(posedge lclk);
    rst_n = 1'b1;
    #0;
    cfg_fmt      = (format == 6) ? BKD_FMT_LAT_FULL : BKD_FMT_68B;
    cfg_retry    = (retry != 0);
    cfg_throttle = 2'(throttle);
    repeat (3) @(posedge lclk);
    dp_run   <= 1'b1;
    dp_start <= 1'b1;
    @(posedge lclk);
    dp_start  <= 1'b0;
    lsm_tx_en <= '1;
    source_on <= '1;
    repeat (cycles) @(posedge lclk);

    // Drain with full credit and no replay
    source_on <= '0;
    burst       = 0;
    stall_rate  = 0;
    credit_full = 1;
    replay_rate = 0;
    handshake   = 0;
    run_drop    = 0;
    pause_rate  = 0;
    txp_pause_req <= 1'b0;
    repeat (400) @(posedge lclk);

    for (int stack = 0; stack < STACKS; stack++) begin
      expect_true(expected[stack].size() == 0, $sformatf(
                  "stack %0d: %0d offered flits never sent", stack, expected[stack].size()));
      expect_true(offered[stack] > 0, $sformatf("stack %0d offered nothing", stack));
      $display("  stack %0d: offered %0d dropped %0d sent %0d, received %0d of %0d", stack,
               offered[stack], dropped[stack], sent_new[stack], rx_read[stack], rx_written[stack]);
    end
    expect_true(replay_expect.size() == 0, "replay flits taken but never sent");
    $display("  replays %0d restarts %0d handshakes %0d PDS %0d implicit %0d", replays, restarts,
             hs_count, pds_count, implicit_count);
    $display("  throttled flits %0d, NOPs behind a throttled stack %0d", throttled_sent,
             throttle_gaps);
    if (throttle != 0) expect_true(throttled_sent > 0, "no flit of a throttled stack sent");
    if (format == 6 && SLOTS == 2) begin
      $display("  beats with two flits %0d, replayed pairs split by a NOP %0d", slot_pairs,
               slot_splits);
      // A lone throttled stack never fills both slots of a beat
      if (STACKS == 2 || throttle == 0) expect_true(slot_pairs > 0, "no beat with two flits");
    end
    if (want_split != 0) expect_true(slot_splits > 0, "no replayed pair split by a NOP");
    if (packer != 0) begin
      $display("  packer beats %0d, data blocks %0d, parity beats %0d, idle lclk %0d, bursts %0d",
               beats_loaded, blocks_loaded, parity_beats, pack_pauses, bursts);
      $display("  stall requests %0d, acknowledged %0d", stalls, stall_acks);
      expect_true(parity_n == 0 || parity_beats > 0, "no parity slot in the run");
    end
    if (errors == 0) begin
      $display("BKD_TEST PASS %s", test_name);
    end else begin
      $display("BKD_TEST FAIL %s %0d errors in %0d checks", test_name, errors, checks);
    end
    $finish;
  end

  always @(posedge lclk) cycle <= cycle + 1;

  // Datapath stops and restarts, as a Retrain does
  initial begin
    @(posedge source_on[0]);
    while (run_drop != 0) begin
      repeat ($urandom_range(run_drop / 2, run_drop)) @(posedge lclk);
      if (run_drop == 0) break;
      dp_run <= 1'b0;
      repeat ($urandom_range(2, 6)) @(posedge lclk);
      dp_run   <= 1'b1;
      dp_start <= 1'b1;
      @(posedge lclk);
      dp_start <= 1'b0;
    end
  end

endmodule
