// ============================================================================
// bkd_arb.v : per-flit transmit arbiter
// ============================================================================

module bkd_arb (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_run,
    cfg_stack_en,
    cfg_throttle,
    lsm_tx_en,
    txq_count,
    txq_data,
    txq_protid,
    txq_pop,
    rtx_next_seq,
    rtx_room,
    rtx_replay,
    rtx_hs,
    rtx_hs_nop,
    rtx_rp_valid,
    rtx_rp_lanes,
    rtx_rp_data,
    rtx_rp_stack,
    rtx_rp_protid,
    rtx_rp_seq,
    rtx_rp_sof,
    rtx_rp_eof,
    rtx_rp_first,
    arb_rp_take,
    rxs_ack_pend,
    txp_credit,
    txp_need_fill,
    txp_pause_req,
    txp_level,
    arb_valid_a1,
    arb_lanes_a1,
    arb_data_a1,
    arb_kind_a1,
    arb_stack_a1,
    arb_protid_a1,
    arb_seq_a1,
    arb_sof_a1,
    arb_eof_a1,
    arb_explicit_a1,
    arb_hs_a1,
    arb_pds_a1,
    arb_pds_seq_a1,
    arb_restart_a1
);

  parameter integer RDI_BYTES = 256;
  parameter integer STACKS = 2;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer BEAT_BITS = S * BKD_BLOCK_BITS;
  // At 512 bytes a 256-byte flit is one flit slot of a beat, chosen by the
  // lane logic, and the multi-beat flit path is left out
  localparam integer FLIT_PATH = (S <= BKD_FLIT_BLOCKS) ? 1 : 0;
  localparam integer BEATS = (FLIT_PATH != 0) ? BKD_FLIT_BLOCKS / S : 1;
  localparam integer CREDIT_W = (S == 8) ? 4 : 3;
  localparam integer LEVEL_W = (S == 8) ? 6 : 5;
  localparam integer BEAT_W = 2;
  localparam integer HOLD_W = 3;
  localparam integer LAST_BEAT_NUM = BEATS - 1;
  localparam integer ACK_HOLD_NUM = BEATS + 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_NUM[BEAT_W-1:0];
  localparam [HOLD_W-1:0] ACK_HOLD = ACK_HOLD_NUM[HOLD_W-1:0];
  localparam [4:0] FLIT_COUNT = BKD_FLIT_BLOCKS[4:0];
  localparam [4:0] BEAT_COUNT = S[4:0];
  localparam [3:0] BEAT_POP = S[3:0];
  localparam [CREDIT_W-1:0] BEAT_CREDIT = S[CREDIT_W-1:0];

  // Flit sources
  localparam integer SRC_W = 2;
  localparam [SRC_W-1:0] SRC_NOP = 2'd0;
  localparam [SRC_W-1:0] SRC_STACK = 2'd1;
  localparam [SRC_W-1:0] SRC_REPLAY = 2'd2;

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire cfg_run;
  input wire [1:0] cfg_stack_en;
  input wire [1:0] cfg_throttle;
  input wire [STACKS-1:0] lsm_tx_en;
  input wire [5*STACKS-1:0] txq_count;
  input wire [STACKS*S*BKD_BLOCK_BITS-1:0] txq_data;
  input wire [STACKS*2*S-1:0] txq_protid;
  output reg [4*STACKS-1:0] txq_pop;
  input wire [7:0] rtx_next_seq;
  input wire rtx_room;
  input wire rtx_replay;
  input wire rtx_hs;
  input wire rtx_hs_nop;
  input wire rtx_rp_valid;
  input wire [S-1:0] rtx_rp_lanes;
  input wire [S*BKD_BLOCK_BITS-1:0] rtx_rp_data;
  input wire [S-1:0] rtx_rp_stack;
  input wire [2*S-1:0] rtx_rp_protid;
  input wire [8*S-1:0] rtx_rp_seq;
  input wire rtx_rp_sof;
  input wire rtx_rp_eof;
  input wire rtx_rp_first;
  output reg arb_rp_take;
  input wire rxs_ack_pend;
  input wire [CREDIT_W-1:0] txp_credit;
  input wire txp_need_fill;
  input wire txp_pause_req;
  input wire [LEVEL_W-1:0] txp_level;
  output wire arb_valid_a1;
  output wire [S-1:0] arb_lanes_a1;
  output wire [S*BKD_BLOCK_BITS-1:0] arb_data_a1;
  output wire [2*S-1:0] arb_kind_a1;
  output wire [S-1:0] arb_stack_a1;
  output wire [2*S-1:0] arb_protid_a1;
  output wire [8*S-1:0] arb_seq_a1;
  output wire arb_sof_a1;
  output wire arb_eof_a1;
  output wire [S-1:0] arb_explicit_a1;
  output wire [S-1:0] arb_hs_a1;
  output wire arb_pds_a1;
  output wire [7:0] arb_pds_seq_a1;
  output wire arb_restart_a1;

  // A replay flit ends by the beat count kept here, and Format 2 beats are
  // whole flits
  wire arb_unused_inputs;
  assign arb_unused_inputs = rtx_rp_eof;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg arb_busy;
  reg [BEAT_W-1:0] arb_beat;
  reg [SRC_W-1:0] arb_src;
  reg arb_src_stack;
  reg arb_cut;

  reg arb_last_vld;
  reg arb_last_stack;
  reg arb_force_expl;
  reg arb_hs_pend;
  reg [HOLD_W-1:0] arb_ack_hold;

  reg arb_valid_q;
  reg [S-1:0] arb_lanes_q;
  reg arb_sof_q;
  reg arb_eof_q;
  reg [2*S-1:0] arb_kind_q;
  reg [S-1:0] arb_stack_q;
  reg [2*S-1:0] arb_protid_q;
  reg [8*S-1:0] arb_seq_q;
  reg [S-1:0] arb_explicit_q;
  reg [S-1:0] arb_hs_q;
  reg arb_pds_q;
  reg [7:0] arb_pds_seq_q;
  reg arb_restart_q;
  reg [BEAT_BITS-1:0] arb_data_q;

  // --------------------------------------------------------------------------
  // Format and flow control
  // --------------------------------------------------------------------------
  reg arb_fmt_flit;
  reg arb_fmt_raw;
  reg arb_fmt_lane;
  reg arb_fmt_slot;

  wire arb_fmt_256 = (cfg_fmt == BKD_FMT_STD_END) || (cfg_fmt == BKD_FMT_STD_START) ||
      (cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      arb_fmt_flit <= 1'b0;
      arb_fmt_raw  <= 1'b0;
      arb_fmt_lane <= 1'b0;
      arb_fmt_slot <= 1'b0;
    end else begin
      arb_fmt_flit <= (FLIT_PATH != 0) && arb_fmt_256;
      arb_fmt_raw  <= (cfg_fmt == BKD_FMT_RAW);
      arb_fmt_lane <= (cfg_fmt == BKD_FMT_68B);
      arb_fmt_slot <= (FLIT_PATH == 0) && arb_fmt_256;
    end
  end

  wire                 arb_fmt_walk = arb_fmt_lane | arb_fmt_slot;

  wire                 arb_credit_ok = cfg_run & (txp_credit == BEAT_CREDIT);

  // --------------------------------------------------------------------------
  // Stack heads
  // --------------------------------------------------------------------------
  wire [   STACKS-1:0] arb_has_flit;
  wire [   STACKS-1:0] arb_has_beat;
  wire [   STACKS-1:0] arb_run_block;
  wire [BEAT_BITS-1:0] arb_stack_data                                        [0:STACKS-1];
  wire [          1:0] arb_stack_protid                                      [0:STACKS-1];

  genvar stack;
  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_head
      wire [4:0] arb_count = txq_count[5*stack+:5];
      assign arb_has_flit[stack] = cfg_stack_en[stack] & lsm_tx_en[stack] &
          (arb_count >= FLIT_COUNT);
      assign arb_has_beat[stack] = (arb_count >= BEAT_COUNT);
      assign arb_run_block[stack] = cfg_throttle[stack] & arb_last_vld & (arb_last_stack == stack);
      assign arb_stack_data[stack] = txq_data[stack*BEAT_BITS+:BEAT_BITS];
      assign arb_stack_protid[stack] = txq_protid[stack*2*S+:2];
    end
  endgenerate

  wire [STACKS-1:0] arb_eligible = arb_has_flit & ~arb_run_block;
  wire arb_new_open = ~rtx_replay & ~rtx_hs & rtx_room;

  // --------------------------------------------------------------------------
  // Flit start selection
  // --------------------------------------------------------------------------
  wire arb_rp_ready = rtx_replay & rtx_rp_valid & rtx_rp_sof;
  wire arb_rp_stack = rtx_rp_stack[0];
  wire arb_rp_block = cfg_throttle[arb_rp_stack] & arb_last_vld & (arb_last_stack == arb_rp_stack);
  wire arb_hs_want = rtx_hs & (arb_hs_pend | rtx_hs_nop);
  wire arb_any_new = arb_new_open & (|arb_eligible);
  wire arb_run_nop = arb_new_open & (|(arb_has_flit & arb_run_block));
  wire arb_ack_nop = ~rtx_hs & rxs_ack_pend & (arb_ack_hold == {HOLD_W{1'b0}});
  // Fill NOPs go out during the handshake too. A handshake that runs past its
  // timeout can meet a parity group, and its NOP would otherwise wait in the
  // packer residue until the next one pushed it out.
  wire arb_fill_nop = txp_need_fill;

  wire arb_can_start = arb_fmt_flit & arb_credit_ok & ~arb_busy;
  wire arb_start_replay = arb_can_start & arb_rp_ready & ~arb_rp_block;
  wire arb_start_hs = arb_can_start & ~arb_rp_ready & arb_hs_want;
  wire arb_start_new = arb_can_start & ~arb_rp_ready & ~arb_hs_want & arb_any_new;
  wire arb_start_nop = arb_can_start & ~arb_start_replay & ~arb_start_hs & ~arb_start_new &
      ((arb_rp_ready & arb_rp_block) | arb_run_nop | arb_ack_nop | arb_fill_nop);
  wire arb_start = arb_start_replay | arb_start_hs | arb_start_new | arb_start_nop;

  // --------------------------------------------------------------------------
  // Round robin between stacks
  // --------------------------------------------------------------------------
  wire arb_grant_stack;

  generate
    if (STACKS == 2) begin : g_rr
      reg arb_rr_last;
      assign arb_grant_stack = (arb_eligible == 2'b11) ? ~arb_rr_last : arb_eligible[1];

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          arb_rr_last <= 1'b0;
        end else if (arb_start_new) begin
          arb_rr_last <= arb_grant_stack;
        end
      end
    end else begin : g_single
      assign arb_grant_stack = 1'b0;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Format 2 lanes
  // --------------------------------------------------------------------------
  wire                 arb_lane_send;
  wire [        S-1:0] arb_lane_mask;
  wire [BEAT_BITS-1:0] arb_lane_data;
  wire [      2*S-1:0] arb_lane_kind;
  wire [        S-1:0] arb_lane_stack;
  wire [      2*S-1:0] arb_lane_protid;
  wire [      8*S-1:0] arb_lane_seq;
  wire [        S-1:0] arb_lane_explicit;
  wire [        S-1:0] arb_lane_hs;
  wire                 arb_lane_pds;
  wire [          7:0] arb_lane_pds_seq;
  wire                 arb_lane_restart;
  wire [ 4*STACKS-1:0] arb_lane_pop;
  wire                 arb_lane_rp_take;

  wire                 f2_send;
  wire [        S-1:0] f2_mask;
  wire [BEAT_BITS-1:0] f2_data;
  wire [      2*S-1:0] f2_kind;
  wire [        S-1:0] f2_stack;
  wire [      2*S-1:0] f2_protid;
  wire [      8*S-1:0] f2_seq;
  wire [        S-1:0] f2_explicit;
  wire [        S-1:0] f2_hs;
  wire [ 4*STACKS-1:0] f2_pop;
  wire                 f2_rp_take;

  bkd_arb_lanes #(
      .RDI_BYTES  (RDI_BYTES),
      .STACKS     (STACKS),
      .LANE_BLOCKS(1)
  ) u_lanes (
      .lclk         (lclk),
      .rst_n        (rst_n),
      .lane_mode    (arb_fmt_lane),
      .cfg_run      (cfg_run),
      .cfg_stack_en (cfg_stack_en),
      .cfg_throttle (cfg_throttle),
      .lsm_tx_en    (lsm_tx_en),
      .txq_count    (txq_count),
      .txq_data     (txq_data),
      .txq_protid   (txq_protid),
      .rtx_next_seq (rtx_next_seq),
      .rtx_room     (rtx_room),
      .rtx_replay   (rtx_replay),
      .rtx_hs       (rtx_hs),
      .rtx_hs_nop   (rtx_hs_nop),
      .rtx_rp_valid (rtx_rp_valid),
      .rtx_rp_lanes (rtx_rp_lanes),
      .rtx_rp_data  (rtx_rp_data),
      .rtx_rp_stack (rtx_rp_stack),
      .rtx_rp_protid(rtx_rp_protid),
      .rtx_rp_seq   (rtx_rp_seq),
      .rtx_rp_first (rtx_rp_first),
      .rxs_ack_pend (rxs_ack_pend),
      .txp_credit   (txp_credit),
      .txp_need_fill(txp_need_fill),
      .txp_pause_req(txp_pause_req),
      .txp_level    (txp_level),
      .lane_send    (f2_send),
      .lane_mask    (f2_mask),
      .lane_data    (f2_data),
      .lane_kind    (f2_kind),
      .lane_stack   (f2_stack),
      .lane_protid  (f2_protid),
      .lane_seq     (f2_seq),
      .lane_explicit(f2_explicit),
      .lane_hs      (f2_hs),
      .lane_pds     (arb_lane_pds),
      .lane_pds_seq (arb_lane_pds_seq),
      .lane_restart (arb_lane_restart),
      .lane_pop     (f2_pop),
      .lane_rp_take (f2_rp_take)
  );


  // --------------------------------------------------------------------------
  // Flit slots at 512 bytes
  // --------------------------------------------------------------------------
  // The two 256-byte slots of a beat are two wide lanes of the same lane
  // logic, so the round robin, the throttle and held replay flits follow the
  // Format 2 rules per slot.
  wire                 slot_send;
  wire [        S-1:0] slot_mask;
  wire [BEAT_BITS-1:0] slot_data;
  wire [      2*S-1:0] slot_kind;
  wire [        S-1:0] slot_stack;
  wire [      2*S-1:0] slot_protid;
  wire [      8*S-1:0] slot_seq;
  wire [        S-1:0] slot_explicit;
  wire [        S-1:0] slot_hs;
  wire [ 4*STACKS-1:0] slot_pop;
  wire                 slot_rp_take;

  generate
    if (FLIT_PATH == 0) begin : g_slots
      // Flit slots send no PDS and no restart
      wire       slot_unused_pds;
      wire [7:0] slot_unused_pds_seq;
      wire       slot_unused_restart;

      bkd_arb_lanes #(
          .RDI_BYTES  (RDI_BYTES),
          .STACKS     (STACKS),
          .LANE_BLOCKS(BKD_FLIT_BLOCKS)
      ) u_slots (
          .lclk         (lclk),
          .rst_n        (rst_n),
          .lane_mode    (arb_fmt_slot),
          .cfg_run      (cfg_run),
          .cfg_stack_en (cfg_stack_en),
          .cfg_throttle (cfg_throttle),
          .lsm_tx_en    (lsm_tx_en),
          .txq_count    (txq_count),
          .txq_data     (txq_data),
          .txq_protid   (txq_protid),
          .rtx_next_seq (rtx_next_seq),
          .rtx_room     (rtx_room),
          .rtx_replay   (rtx_replay),
          .rtx_hs       (rtx_hs),
          .rtx_hs_nop   (rtx_hs_nop),
          .rtx_rp_valid (rtx_rp_valid),
          .rtx_rp_lanes (rtx_rp_lanes),
          .rtx_rp_data  (rtx_rp_data),
          .rtx_rp_stack (rtx_rp_stack),
          .rtx_rp_protid(rtx_rp_protid),
          .rtx_rp_seq   (rtx_rp_seq),
          .rtx_rp_first (rtx_rp_first),
          .rxs_ack_pend (rxs_ack_pend),
          .txp_credit   (txp_credit),
          .txp_need_fill(txp_need_fill),
          .txp_pause_req(txp_pause_req),
          .txp_level    (txp_level),
          .lane_send    (slot_send),
          .lane_mask    (slot_mask),
          .lane_data    (slot_data),
          .lane_kind    (slot_kind),
          .lane_stack   (slot_stack),
          .lane_protid  (slot_protid),
          .lane_seq     (slot_seq),
          .lane_explicit(slot_explicit),
          .lane_hs      (slot_hs),
          .lane_pds     (slot_unused_pds),
          .lane_pds_seq (slot_unused_pds_seq),
          .lane_restart (slot_unused_restart),
          .lane_pop     (slot_pop),
          .lane_rp_take (slot_rp_take)
      );
    end else begin : g_no_slots
      assign slot_send     = 1'b0;
      assign slot_mask     = {S{1'b0}};
      assign slot_data     = {BEAT_BITS{1'b0}};
      assign slot_kind     = {2 * S{1'b0}};
      assign slot_stack    = {S{1'b0}};
      assign slot_protid   = {2 * S{1'b0}};
      assign slot_seq      = {8 * S{1'b0}};
      assign slot_explicit = {S{1'b0}};
      assign slot_hs       = {S{1'b0}};
      assign slot_pop      = {4 * STACKS{1'b0}};
      assign slot_rp_take  = 1'b0;
    end
  endgenerate

  assign arb_lane_send     = arb_fmt_slot ? slot_send : f2_send;
  assign arb_lane_mask     = arb_fmt_slot ? slot_mask : f2_mask;
  assign arb_lane_data     = arb_fmt_slot ? slot_data : f2_data;
  assign arb_lane_kind     = arb_fmt_slot ? slot_kind : f2_kind;
  assign arb_lane_stack    = arb_fmt_slot ? slot_stack : f2_stack;
  assign arb_lane_protid   = arb_fmt_slot ? slot_protid : f2_protid;
  assign arb_lane_seq      = arb_fmt_slot ? slot_seq : f2_seq;
  assign arb_lane_explicit = arb_fmt_slot ? slot_explicit : f2_explicit;
  assign arb_lane_hs       = arb_fmt_slot ? slot_hs : f2_hs;
  assign arb_lane_pop      = arb_fmt_slot ? slot_pop : f2_pop;
  assign arb_lane_rp_take  = arb_fmt_slot ? slot_rp_take : f2_rp_take;

  // --------------------------------------------------------------------------
  // Beat issue
  // --------------------------------------------------------------------------
  // A stack flit cut by dp_run falling is drained from its queue without
  // being sent, so that the queue head stays on a flit boundary.
  wire arb_mid_stack = arb_busy & (arb_src == SRC_STACK);
  wire arb_mid_replay = arb_busy & (arb_src == SRC_REPLAY);
  wire arb_mid_nop = arb_busy & (arb_src == SRC_NOP);
  wire arb_drain = arb_mid_stack & (arb_cut | ~cfg_run);
  // The packer reserves room for a whole flit when it gives credit for its
  // first beat, so later beats follow without waiting for credit.
  wire arb_mid_beat = cfg_run & ~arb_drain &
      (arb_mid_stack | arb_mid_nop | (arb_mid_replay & rtx_rp_valid));
  wire arb_raw_beat = arb_fmt_raw & arb_credit_ok & cfg_stack_en[0] & lsm_tx_en[0] &
      arb_has_beat[0];

  wire arb_beat_stack = arb_start_new ? arb_grant_stack : arb_src_stack;
  wire arb_stack_beat = arb_start_new | (arb_mid_stack & (arb_mid_beat | arb_drain));
  wire arb_issue = arb_start | arb_mid_beat | arb_raw_beat;
  wire arb_issue_last = arb_busy ? (arb_beat == LAST_BEAT) : (LAST_BEAT == {BEAT_W{1'b0}});
  wire arb_advance = arb_mid_beat | arb_drain;

  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_pop
      localparam [0:0] STACK_BIT = stack;
      wire arb_pop_stack = arb_stack_beat & (arb_beat_stack == STACK_BIT) & arb_has_beat[stack];
      wire arb_pop_raw = arb_raw_beat & (stack == 0);
      always @(*) begin
        txq_pop[4*stack+:4] = (arb_pop_stack | arb_pop_raw) ? BEAT_POP : arb_lane_pop[4*stack+:4];
      end
    end
  endgenerate

  always @(*) begin
    arb_rp_take = arb_start_replay | (arb_mid_replay & arb_mid_beat) | arb_lane_rp_take;
  end

  // --------------------------------------------------------------------------
  // Flit and run state
  // --------------------------------------------------------------------------
  wire arb_start_payload = arb_start_replay | arb_start_new;
  wire arb_multi_beat = (LAST_BEAT != {BEAT_W{1'b0}});

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      arb_busy       <= 1'b0;
      arb_beat       <= {BEAT_W{1'b0}};
      arb_src        <= SRC_NOP;
      arb_src_stack  <= 1'b0;
      arb_cut        <= 1'b0;
      arb_last_vld   <= 1'b0;
      arb_last_stack <= 1'b0;
      arb_force_expl <= 1'b1;
      arb_hs_pend    <= 1'b0;
      arb_ack_hold   <= {HOLD_W{1'b0}};
    end else begin
      if (arb_start) begin
        arb_busy      <= arb_multi_beat;
        arb_beat      <= {{(BEAT_W - 1) {1'b0}}, arb_multi_beat};
        arb_src       <= arb_start_replay ? SRC_REPLAY : arb_start_new ? SRC_STACK : SRC_NOP;
        arb_src_stack <= arb_start_new ? arb_grant_stack : 1'b0;
      end else if (arb_advance) begin
        arb_busy <= (arb_beat != LAST_BEAT);
        arb_beat <= (arb_beat == LAST_BEAT) ? {BEAT_W{1'b0}} : arb_beat + 1'b1;
      end else if (!cfg_run) begin
        arb_busy <= 1'b0;
        arb_beat <= {BEAT_W{1'b0}};
      end

      if (arb_drain && (arb_beat != LAST_BEAT)) begin
        arb_cut <= 1'b1;
      end else if (!arb_busy || arb_advance) begin
        arb_cut <= 1'b0;
      end

      if (!cfg_run) begin
        arb_last_vld <= 1'b0;
      end else if (arb_start_payload) begin
        arb_last_vld   <= 1'b1;
        arb_last_stack <= arb_start_replay ? arb_rp_stack : arb_grant_stack;
      end else if (arb_start) begin
        arb_last_vld <= 1'b0;
      end

      if (!cfg_run) begin
        arb_force_expl <= 1'b1;
      end else if (arb_start_payload) begin
        arb_force_expl <= 1'b0;
      end

      if (!cfg_run || !rtx_hs || arb_start_hs) begin
        arb_hs_pend <= 1'b0;
      end else if (rtx_hs_nop) begin
        arb_hs_pend <= 1'b1;
      end

      // Any flit may carry the pending Ack, and rxs_ack_pend shows that only
      // two cycles after its header, so a NOP for it waits that long.
      if (arb_start) begin
        arb_ack_hold <= ACK_HOLD;
      end else if (arb_ack_hold != {HOLD_W{1'b0}}) begin
        arb_ack_hold <= arb_ack_hold - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage a1
  // --------------------------------------------------------------------------
  wire arb_send = arb_issue & cfg_run;
  // Stack 1 is read through a constant index, so the single-stack build never
  // indexes past its one queue
  wire arb_beat_hi = (STACKS == 2) & arb_beat_stack;
  wire arb_grant_hi = (STACKS == 2) & arb_grant_stack;
  wire arb_head_ready = arb_beat_hi ? arb_has_beat[STACKS-1] : arb_has_beat[0];
  wire [BEAT_BITS-1:0] arb_head_data = arb_beat_hi ? arb_stack_data[STACKS-1] : arb_stack_data[0];
  wire [1:0] arb_head_protid = arb_grant_hi ? arb_stack_protid[STACKS-1] : arb_stack_protid[0];

  wire [BEAT_BITS-1:0] arb_beat_data =
      (arb_stack_beat && arb_head_ready) ? arb_head_data :
      arb_raw_beat ? arb_stack_data[0] :
      (arb_start_replay || arb_mid_replay) ? rtx_rp_data : {BEAT_BITS{1'b0}};

  wire [1:0] arb_flit_kind = arb_start_replay ? BKD_KIND_REPLAY :
      (arb_start_new || arb_raw_beat) ? BKD_KIND_NEW : BKD_KIND_NOP;
  wire arb_flit_stack = arb_start_replay ? arb_rp_stack : arb_start_new & arb_grant_stack;
  wire [1:0] arb_flit_protid = arb_start_replay ? rtx_rp_protid[1:0] :
      arb_start_new ? arb_head_protid :
      arb_raw_beat ? arb_stack_protid[0] : BKD_PROTID_ADAPTER;
  wire [7:0] arb_flit_seq = arb_start_replay ? rtx_rp_seq[7:0] :
      arb_start_new ? rtx_next_seq : 8'd0;
  wire arb_flit_explicit = arb_start_replay ? rtx_rp_first : arb_start_new & arb_force_expl;

  // The fields load in every cycle outside a multi-beat flit, because the
  // send and start decisions wait for the replay decision of the same cycle
  // and must stay off the enables. A cycle without a beat leaves the fields
  // of a NOP or of no lane, which arb_valid_a1 and arb_lanes_a1 mask.

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      arb_valid_q    <= 1'b0;
      arb_lanes_q    <= {S{1'b0}};
      arb_sof_q      <= 1'b0;
      arb_eof_q      <= 1'b0;
      arb_kind_q     <= {S{BKD_KIND_NONE}};
      arb_stack_q    <= {S{1'b0}};
      arb_protid_q   <= {S{BKD_PROTID_ADAPTER}};
      arb_seq_q      <= {8 * S{1'b0}};
      arb_explicit_q <= {S{1'b0}};
      arb_hs_q       <= {S{1'b0}};
      arb_pds_q      <= 1'b0;
      arb_pds_seq_q  <= 8'd0;
      arb_restart_q  <= 1'b0;
    end else begin
      arb_valid_q <= arb_send | arb_lane_send;
      arb_lanes_q <= arb_lane_send ? arb_lane_mask : ~arb_send ? {S{1'b0}} :
          (arb_start_replay || arb_mid_replay) ? rtx_rp_lanes : {S{1'b1}};
      arb_sof_q <= arb_lane_send | (arb_send & (arb_start | arb_raw_beat));
      arb_eof_q <= arb_lane_send | (arb_send & (arb_raw_beat | arb_issue_last));
      arb_pds_q <= arb_lane_pds;
      arb_pds_seq_q <= arb_lane_pds ? arb_lane_pds_seq : 8'd0;
      arb_restart_q <= arb_lane_restart;
      if (arb_fmt_walk) begin
        arb_kind_q     <= arb_lane_kind;
        arb_stack_q    <= arb_lane_stack;
        arb_protid_q   <= arb_lane_protid;
        arb_seq_q      <= arb_lane_seq;
        arb_explicit_q <= arb_lane_explicit;
        arb_hs_q       <= arb_lane_hs;
      end else if (!arb_busy) begin
        arb_kind_q     <= {S{arb_flit_kind}};
        arb_stack_q    <= {S{arb_flit_stack}};
        arb_protid_q   <= {S{arb_flit_protid}};
        arb_seq_q      <= {S{arb_flit_seq}};
        arb_explicit_q <= {S{arb_flit_explicit}};
        arb_hs_q       <= {S{arb_start_hs}};
      end
    end
  end

  // Format 2 and the flit slots load the data every cycle, so the late lane
  // choice stays off the enable of the data flops
  always @(posedge lclk) begin
    if (arb_send || arb_fmt_walk) begin
      arb_data_q <= arb_fmt_walk ? arb_lane_data : arb_beat_data;
    end
  end

  assign arb_valid_a1    = arb_valid_q;
  assign arb_lanes_a1    = arb_lanes_q;
  assign arb_data_a1     = arb_data_q;
  assign arb_kind_a1     = arb_kind_q;
  assign arb_stack_a1    = arb_stack_q;
  assign arb_protid_a1   = arb_protid_q;
  assign arb_seq_a1      = arb_seq_q;
  assign arb_sof_a1      = arb_sof_q;
  assign arb_eof_a1      = arb_eof_q;
  assign arb_explicit_a1 = arb_explicit_q;
  assign arb_hs_a1       = arb_hs_q;
  assign arb_pds_a1      = arb_pds_q;
  assign arb_pds_seq_a1  = arb_pds_seq_q;
  assign arb_restart_a1  = arb_restart_q;

endmodule
