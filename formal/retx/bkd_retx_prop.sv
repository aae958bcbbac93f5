// ============================================================================
// bkd_retx_prop.sv : replayed flits equal the flits written, 512 bytes
// ============================================================================

module bkd_retx_prop #(
    parameter int RDI_BYTES   = 512,
    parameter int RETRY_DEPTH = 4,
    parameter int STACKS      = 2,
    parameter int S           = RDI_BYTES / 64,
    parameter int TAG_BITS    = 10
) (
    input logic                lclk,
    input logic                rst_n,
    input logic [         2:0] cfg_fmt,
    input logic                cfg_run,
    input logic                lsm_clear,
    input logic [         3:0] csr_replay_limit,
    input logic [         3:0] csr_retrain_limit,
    input logic [         4:0] csr_flit_time,
    input logic                rxs_ack_valid,
    input logic                rxs_ack_nak,
    input logic [         7:0] rxs_ack_seq,
    input logic                arb_rp_take,
    input logic                pick_new,
    input logic                pick_nop,
    input logic [       S-1:0] pick_lanes,
    input logic [       S-1:0] pick_nop_lanes,
    input logic                rdi_pl_trdy,
    input logic [TAG_BITS-1:0] tag_salt
);

  // The script cuts BKD_BLOCK_BITS to TAG_BITS in its copy of the RTL. Every
  // bit of a block takes the same path, so a few tag bits stand for the
  // payload.
  localparam int BLOCK = TAG_BITS;
  localparam int FLIT_LANES = 4;

  localparam logic [1:0] KIND_NONE = 2'b00;
  localparam logic [1:0] KIND_NEW = 2'b01;
  localparam logic [1:0] KIND_REPLAY = 2'b10;
  localparam logic [1:0] KIND_NOP = 2'b11;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic               arb_valid_a1;
  logic [      S-1:0] arb_lanes_a1;
  logic [S*BLOCK-1:0] arb_data_a1;
  logic [    2*S-1:0] arb_kind_a1;
  logic [      S-1:0] arb_stack_a1;
  logic [    2*S-1:0] arb_protid_a1;
  logic [    8*S-1:0] arb_seq_a1;
  logic [      S-1:0] arb_hs_a1;
  logic               arb_sof_a1;
  logic               arb_eof_a1;

  logic [        7:0] rtx_next_seq;
  logic               rtx_room;
  logic               rtx_replay;
  logic               rtx_hs;
  logic               rtx_hs_nop;
  logic               rtx_rp_valid;
  logic [      S-1:0] rtx_rp_lanes;
  logic [S*BLOCK-1:0] rtx_rp_data;
  logic [      S-1:0] rtx_rp_stack;
  logic [    2*S-1:0] rtx_rp_protid;
  logic [    8*S-1:0] rtx_rp_seq;
  logic               rtx_rp_sof;
  logic               rtx_rp_eof;
  logic               rtx_rp_first;
  logic               rtx_retrain_req;
  logic               rtx_empty;
  logic [ STACKS-1:0] rtx_stack_pend;
  logic               rtx_ce_replay;
  logic               rtx_ue_retrain_limit;
  logic [        3:0] rtx_nak_rx_cnt;

  logic               dp_start;
  logic               run_q;

  assign dp_start = cfg_run && !run_q;

  bkd_retx #(
      .RDI_BYTES  (RDI_BYTES),
      .RETRY_DEPTH(RETRY_DEPTH),
      .STACKS     (STACKS)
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
      .rdi_lp_valid        (1'b0),
      .rdi_pl_trdy         (rdi_pl_trdy),
      .txp_hs_p1           ({S{1'b0}}),
      .rxs_ack_valid       (rxs_ack_valid),
      .rxs_ack_nak         (rxs_ack_nak),
      .rxs_ack_seq         (rxs_ack_seq),
      .rxs_nak_cnt         ({3'b000, rxs_ack_valid && rxs_ack_nak}),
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

  // ==========================================================================
  // Tags
  // ==========================================================================
  // Block b of the flit numbered n carries a tag of n and b, mixed with a
  // salt chosen at reset so that no fixed pattern can pass by chance. The
  // stack and protocol identifier follow from the number as well. TAG_BITS
  // must be at least 10.
  logic [TAG_BITS-1:0] salt_q;

  function automatic logic [BLOCK-1:0] tag(input logic [7:0] seq, input int block);
    logic [BLOCK-1:0] value;
    value = BLOCK'({seq, 2'(block)}) ^ salt_q;
    return value;
  endfunction

  function automatic logic stack_of(input logic [7:0] seq);
    return seq[0] ^ salt_q[0];
  endfunction

  function automatic logic [1:0] protid_of(input logic [7:0] seq);
    return seq[2:1] ^ salt_q[2:1];
  endfunction

  // ==========================================================================
  // Arbiter stage a1
  // ==========================================================================
  // A 256-byte flit fills the four lanes of a slot, and a beat holds one in
  // slot 0 or two. A Format 2 beat holds lanes contiguous from lane 0, each a
  // flit or a NOP. NEW flits take consecutive numbers from rtx_next_seq and
  // are sent only with room and outside replays and the handshake, as the
  // arbiter sends them. A replay beat is taken whole, whenever the grant
  // input says so.
  logic       f2;
  logic [2:0] fmt_q;

  assign f2 = (cfg_fmt == 3'd2);

  logic               next_valid;
  logic [      S-1:0] next_lanes;
  logic [S*BLOCK-1:0] next_data;
  logic [    2*S-1:0] next_kind;
  logic [      S-1:0] next_stack;
  logic [    2*S-1:0] next_protid;
  logic [    8*S-1:0] next_seq;
  logic [      S-1:0] next_hs;

  always_comb begin
    int         rank;
    logic [7:0] seq;
    next_valid  = 1'b0;
    next_lanes  = '0;
    next_data   = '0;
    next_kind   = '0;
    next_stack  = '0;
    next_protid = '0;
    next_seq    = '0;
    next_hs     = '0;
    rank        = 0;
    if (arb_rp_take) begin
      next_valid  = 1'b1;
      next_lanes  = rtx_rp_lanes;
      next_data   = rtx_rp_data;
      next_stack  = rtx_rp_stack;
      next_protid = rtx_rp_protid;
      next_seq    = rtx_rp_seq;
      for (int lane = 0; lane < S; lane++) begin
        next_kind[2*lane+:2] = rtx_rp_lanes[lane] ? KIND_REPLAY : KIND_NONE;
      end
    end else if (pick_new || pick_nop) begin
      next_valid = 1'b1;
      next_lanes = pick_lanes;
      for (int lane = 0; lane < S; lane++) begin
        if (pick_lanes[lane]) begin
          if (pick_nop_lanes[lane] || !pick_new) begin
            next_kind[2*lane+:2] = KIND_NOP;
          end else begin
            seq = 8'(rtx_next_seq + rank);
            if (seq < rtx_next_seq) seq = seq + 8'd1;
            next_kind[2*lane+:2]         = KIND_NEW;
            next_seq[8*lane+:8]          = seq;
            next_stack[lane]             = stack_of(seq);
            next_protid[2*lane+:2]       = protid_of(seq);
            next_data[lane*BLOCK+:BLOCK] = tag(seq, f2 ? 0 : lane % FLIT_LANES);
          end
          if (f2 || (lane % FLIT_LANES == FLIT_LANES - 1)) begin
            if (!pick_nop_lanes[lane] && pick_new) rank++;
          end
        end
      end
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      run_q         <= 1'b0;
      arb_valid_a1  <= 1'b0;
      arb_lanes_a1  <= '0;
      arb_data_a1   <= '0;
      arb_kind_a1   <= '0;
      arb_stack_a1  <= '0;
      arb_protid_a1 <= '0;
      arb_seq_a1    <= '0;
      arb_hs_a1     <= '0;
      arb_sof_a1    <= 1'b0;
      arb_eof_a1    <= 1'b0;
    end else begin
      run_q         <= cfg_run;
      arb_valid_a1  <= next_valid && cfg_run;
      arb_lanes_a1  <= next_lanes;
      arb_data_a1   <= next_data;
      arb_kind_a1   <= next_kind;
      arb_stack_a1  <= next_stack;
      arb_protid_a1 <= next_protid;
      arb_seq_a1    <= next_seq;
      arb_hs_a1     <= next_hs;
      arb_sof_a1    <= next_valid && cfg_run;
      arb_eof_a1    <= next_valid && cfg_run;
    end
  end

  always_ff @(posedge lclk) begin
    fmt_q <= cfg_fmt;
    if (!rst_n) salt_q <= tag_salt;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge lclk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
`ifdef BKD_F2
    assume (cfg_fmt == 3'd2);
`else
    assume (cfg_fmt >= 3'd3 && cfg_fmt <= 3'd6);
`endif
    // The run starts once after reset and stays on, with the reset limits
    // and flit time, because a replay's data path does not depend on them
    assume (cfg_run == run_q || !rst_n || !run_q);
    if (init_q) assume (!cfg_run);
    if (!init_q) assume (cfg_fmt == fmt_q);
    assume (csr_flit_time == 5'd1);
    assume (csr_replay_limit == 4'd4);
    assume (csr_retrain_limit == 4'd2);
    assume (lsm_clear == !rst_n);
    assume (!arb_rp_take || rtx_rp_valid);

    // Slot or lane shapes of a beat
    if (f2) begin
      assume (pick_lanes[0] && ((pick_lanes & (pick_lanes + 1'b1)) == '0));
    end else begin
      assume (pick_lanes == S'(8'h0F) || pick_lanes == S'(8'hFF));
      for (int lane = 0; lane < S; lane++) begin
        assume (pick_nop_lanes[lane] == pick_nop_lanes[lane-lane%FLIT_LANES]);
      end
    end
    assume (!pick_new || (rtx_room && !rtx_replay && !rtx_hs && cfg_run));
    assume (!(pick_new && pick_nop));
  end

  // ==========================================================================
  // Replayed flits
  // ==========================================================================
  // Every lane of a replay beat that the arbiter takes carries the tag of the
  // flit written with its number, and with BKD_SIDE also its stack and
  // protocol identifier. The side table of 256 numbers then enters the model,
  // which is why those tasks stop at a lower depth. The lanes of a 256-byte
  // flit carry one number, and a second flit follows the first.
  always_comb begin
    if (rst_n && rtx_rp_valid && arb_rp_take) begin
      for (int lane = 0; lane < S; lane++) begin
        if (rtx_rp_lanes[lane]) begin
          assert (rtx_rp_data[lane*BLOCK+:BLOCK] == tag(
              rtx_rp_seq[8*lane+:8], f2 ? 0 : lane % FLIT_LANES
          ));
`ifdef BKD_SIDE
          assert (rtx_rp_stack[lane] == stack_of(rtx_rp_seq[8*lane+:8]));
          assert (rtx_rp_protid[2*lane+:2] == protid_of(rtx_rp_seq[8*lane+:8]));
`endif
          assert (rtx_rp_seq[8*lane+:8] != 8'd0);
        end
      end
      assert (rtx_rp_lanes[0]);
      if (!f2) begin
        assert (rtx_rp_lanes == S'(8'h0F) || rtx_rp_lanes == S'(8'hFF));
        for (int lane = 1; lane < FLIT_LANES; lane++) begin
          assert (rtx_rp_seq[8*lane+:8] == rtx_rp_seq[7:0]);
          assert (!rtx_rp_lanes[FLIT_LANES] ||
                  rtx_rp_seq[8*(FLIT_LANES+lane)+:8] == rtx_rp_seq[8*FLIT_LANES+:8]);
        end
        assert (!rtx_rp_lanes[FLIT_LANES] ||
                rtx_rp_seq[8*FLIT_LANES+:8] ==
                ((rtx_rp_seq[7:0] == 8'd255) ? 8'd1 : rtx_rp_seq[7:0] + 8'd1));
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      cover (rtx_rp_valid && arb_rp_take && rtx_rp_lanes[S-1] && !rtx_rp_first);
      cover (rtx_rp_valid && arb_rp_take && rtx_rp_lanes[S-1] && rtx_rp_seq[7:0] == 8'd4);
    end
  end

endmodule
