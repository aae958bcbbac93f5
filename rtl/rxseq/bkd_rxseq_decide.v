// ============================================================================
// bkd_rxseq_decide.v : sequence check over the lanes of a group
// ============================================================================

module bkd_rxseq_decide (
    lclk,
    rst_n,
    lsm_clear,
    lsm_rx_keep,
    lsm_rx_session,
    rxq_room,
    txf_ack_sent,
    rxs_fmt_f2_q,
    rxs_fmt_flit,
    rxs_retry,
    rxu_valid_u3,
    rxu_lanes_u3,
    rxu_hdr_u3,
    rxu_crc_ok_u3,
    rxu_resync_u3,
    rxu_pds_u3,
    rxs_group,
    rxs_lane_valid,
    rxs_stack_of,
    rxs_protid_of,
    rxs_crc_good_of,
    rxs_crc_bad_of,
    rxs_marked_of,
    rxs_explicit_of,
    rxs_accept_of,
    rxs_dup_of,
    rxs_stray_of,
    rxs_overflow_of,
    rxs_deliver_of,
    rxs_pds_of,
    rxs_acks_of,
    rxs_expect_q,
    rxs_good_q,
    rxs_known_q,
    rxs_nak_sched_q,
    rxs_ack_pend_q
);

  parameter integer STACKS = 2;
  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / BKD_BLOCK_BYTES;
  localparam integer LANES = (S > BKD_GROUP_LANES) ? S : BKD_GROUP_LANES;
  localparam integer SLOTS = LANES / BKD_FLIT_BLOCKS;
  localparam integer STEPS = LANES + 1;
  localparam integer ANCHORS = LANES + 1;
  localparam integer POINTS = ANCHORS * STEPS;
  localparam integer SHIFTS = 2 * LANES;
  localparam integer SHIFT_ZERO = LANES;
  localparam [STEPS-1:0] STEP_ONE = 1;
  localparam [ANCHORS-1:0] ANCHOR_ONE = 1;
  localparam integer LEADS = LANES;
  localparam integer SMALLS = LANES + 1;
  localparam integer GAPS = LEADS + SMALLS;
  localparam [GAPS-1:0] GAP_ONE = 1;
  localparam integer WINDOWS = SHIFTS + LANES;

  input wire lclk;
  input wire rst_n;
  input wire lsm_clear;
  input wire [STACKS-1:0] lsm_rx_keep;
  input wire [STACKS-1:0] lsm_rx_session;
  input wire [STACKS-1:0] rxq_room;
  input wire txf_ack_sent;
  input wire rxs_fmt_f2_q;
  input wire rxs_fmt_flit;
  input wire rxs_retry;
  input wire rxu_valid_u3;
  input wire [LANES-1:0] rxu_lanes_u3;
  input wire [16*LANES-1:0] rxu_hdr_u3;
  input wire [LANES-1:0] rxu_crc_ok_u3;
  input wire rxu_resync_u3;
  input wire [LANES-1:0] rxu_pds_u3;
  output wire rxs_group;
  output wire [LANES-1:0] rxs_lane_valid;
  output wire [LANES-1:0] rxs_stack_of;
  output wire [2*LANES-1:0] rxs_protid_of;
  output wire [LANES-1:0] rxs_crc_good_of;
  output wire [LANES-1:0] rxs_crc_bad_of;
  output wire [LANES-1:0] rxs_marked_of;
  output wire [LANES-1:0] rxs_explicit_of;
  output wire [LANES-1:0] rxs_accept_of;
  output wire [LANES-1:0] rxs_dup_of;
  output wire [LANES-1:0] rxs_stray_of;
  output wire [LANES-1:0] rxs_overflow_of;
  output wire [LANES-1:0] rxs_deliver_of;
  output wire [LANES-1:0] rxs_pds_of;
  output wire [LANES-1:0] rxs_acks_of;
  output reg [7:0] rxs_expect_q;
  output reg [7:0] rxs_good_q;
  output reg rxs_known_q;
  output reg rxs_nak_sched_q;
  output reg rxs_ack_pend_q;

  genvar lane;
  genvar anchor;
  genvar shift;
  genvar step;
  genvar window;
  integer             pick;
  integer             distance;

  // ==========================================================================
  // Sequence state
  // ==========================================================================
  wire    [      7:0] rxs_last_q;
  reg     [      7:0] rxs_good_sent_q;

  // ==========================================================================
  // Lanes in stream order
  // ==========================================================================
  // A 256-byte flit is handled in the first lane of its slot. With one slot
  // a resync is taken ahead of the flit, and with two it is taken between
  // them, where the flit it stands for lay. In Format 2 each lane is a flit,
  // each lane starts from the state the lanes ahead of it left, and a resync
  // takes effect after the last lane.
  wire    [  LANES:0] rxs_known_chain;
  wire    [LANES-1:0] rxs_known_into;
  wire    [  LANES:0] rxs_ihit_chain;
  wire    [  LANES:0] rxs_inear_chain;
  wire    [LANES-1:0] rxs_ihit_into;
  wire    [LANES-1:0] rxs_inear_into;
  wire    [  LANES:0] rxs_nak_chain;
  wire    [LANES-1:0] rxs_step_of;
  wire    [LANES-1:0] rxs_ack_set;
  wire    [      1:0] rxs_keep_pair;
  wire    [      1:0] rxs_session_pair;
  wire    [      1:0] rxs_room_pair;
  wire    [LANES-1:0] rxs_lane_live;
  wire                rxs_known_idle;

  // The lanes run as if a group came, and the group valid and lsm_clear only
  // select the results at the registers, which keeps both inputs off the
  // lane chain. The lane outputs are read with rxs_group.
  //
  // Groups of beats taken before dp_run fell are still handled, and a new
  // Active entry clears KNOWN through the resync that the unpacker sends
  // behind them. dp_start is not used here, because it comes while those
  // groups are still on their way.
  assign rxs_group = rxu_valid_u3 && !lsm_clear && rxs_fmt_flit;
  assign rxs_keep_pair = {lsm_rx_keep[STACKS-1], lsm_rx_keep[0]};
  assign rxs_session_pair = {lsm_rx_session[STACKS-1], lsm_rx_session[0]};
  assign rxs_room_pair = {rxq_room[STACKS-1], rxq_room[0]};

  assign rxs_known_chain[0] = rxs_known_q && (rxs_fmt_f2_q || (SLOTS > 1) || !rxu_resync_u3);
  assign rxs_nak_chain[0] = rxs_nak_sched_q;
  assign rxs_known_idle = rxs_known_chain[0] && (rxs_fmt_f2_q || (SLOTS == 1) || !rxu_resync_u3);

  // --------------------------------------------------------------------------
  // Numbers a lane can be compared against
  // --------------------------------------------------------------------------
  // E before a lane is E advanced by the accepts ahead of it. L is an anchor
  // (the L register or the number in a lane header ahead) advanced by the
  // implicit flits taken since. Every compare is made here from the
  // registers and headers, so only one-hot selects ripple across the lanes.
  //
  // Numbers are taken modulo 255. The window registers hold, for each
  // offset, the E of the previous cycle plus the offset and the first number
  // of the duplicate span behind it (its last is the mark one offset down).
  // rxs_delta_q holds one-hot how far E has moved since. The registered
  // distance first selects the windows that stand for the current E, and an
  // anchor then meets an equality and two magnitude compares against each.
  // The selects load from registers only, so neither a subtract nor the
  // late accept count is on the compare path, and the header and L only see
  // the compares that are used.
  wire [       8*LANES-1:0] rxs_seq_of;
  wire [       8*STEPS-1:0] rxs_expect_step;
  wire [     8*ANCHORS-1:0] rxs_anchor;
  wire [ANCHORS*SHIFTS-1:0] rxs_base_hit;
  wire [ANCHORS*SHIFTS-1:0] rxs_base_near;
  wire [      8*POINTS-1:0] rxs_last_step;
  reg  [       ANCHORS-1:0] rxs_source_q;
  reg  [         STEPS-1:0] rxs_since_q;
  reg  [     8*ANCHORS-1:0] rxs_anchor_q;
  reg  [               7:0] rxs_last_now;
  reg  [ 8*(WINDOWS+1)-1:0] rxs_mark_q;
  reg  [     8*WINDOWS-1:0] rxs_low_q;
  reg  [       WINDOWS-1:0] rxs_wrap_q;
  reg  [         STEPS-1:0] rxs_delta_q;
  reg  [  8*(SHIFTS+1)-1:0] rxs_mark_now;
  reg  [      8*SHIFTS-1:0] rxs_low_now;
  reg  [        SHIFTS-1:0] rxs_wrap_now;

  assign rxs_anchor[7:0] = rxs_last_q;

  // Windows of the current E
  always @(*) begin
    rxs_mark_now = {8 * (SHIFTS + 1) {1'b0}};
    rxs_low_now  = {8 * SHIFTS{1'b0}};
    rxs_wrap_now = {SHIFTS{1'b0}};
    for (distance = 0; distance < STEPS; distance = distance + 1) begin
      rxs_mark_now = rxs_mark_now |
          ({8 * (SHIFTS + 1) {rxs_delta_q[distance]}} & rxs_mark_q[8*distance+:8*(SHIFTS+1)]);
      rxs_low_now = rxs_low_now | ({8 * SHIFTS{rxs_delta_q[distance]}} & rxs_low_q[8*distance+:8*SHIFTS]);
      rxs_wrap_now = rxs_wrap_now | ({SHIFTS{rxs_delta_q[distance]}} & rxs_wrap_q[distance+:SHIFTS]);
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_seq
      assign rxs_seq_of[8*lane+:8] = {
        rxu_hdr_u3[16*lane+BKD_HB0_SEQHI_LO+:4], rxu_hdr_u3[16*lane+8+BKD_HB1_SEQLO_LO+:4]
      };
      assign rxs_anchor[8*lane+8+:8] = rxs_seq_of[8*lane+:8];
    end

    for (step = 0; step < STEPS; step = step + 1) begin : g_expect
      assign rxs_expect_step[8*step+:8] = seq_step(rxs_expect_q, step);
    end

    for (anchor = 0; anchor < ANCHORS; anchor = anchor + 1) begin : g_anchor
      // 255 stands for 0
      for (shift = 0; shift < SHIFTS; shift = shift + 1) begin : g_shift
        wire [7:0] rxs_probe;
        wire       rxs_ones;
        wire [7:0] rxs_mark;
        wire [7:0] rxs_low;
        wire [7:0] rxs_high;
        wire       rxs_above_low;
        wire       rxs_below_high;

        assign rxs_probe = rxs_anchor[8*anchor+:8];
        assign rxs_ones = &rxs_anchor[8*anchor+:8];

        assign rxs_mark = rxs_mark_now[8*shift+8+:8];
        assign rxs_low = rxs_low_now[8*shift+:8];
        assign rxs_high = rxs_mark_now[8*shift+:8];

        assign rxs_base_hit[SHIFTS*anchor+shift] = (rxs_probe == rxs_mark) ||
                                                   (rxs_ones && (rxs_mark == 8'd0));

        assign rxs_above_low = rxs_ones ? (rxs_low == 8'd0) : at_least(rxs_probe, rxs_low);
        assign rxs_below_high = rxs_ones || at_least(rxs_high, rxs_probe);
        assign rxs_base_near[SHIFTS*anchor+shift] = rxs_wrap_now[shift] ?
                                                    (rxs_above_low || rxs_below_high) :
                                                    (rxs_above_low && rxs_below_high);
      end

      for (step = 0; step < STEPS; step = step + 1) begin : g_last
        assign rxs_last_step[8*(STEPS*anchor+step)+:8] = seq_step(rxs_anchor_q[8*anchor+:8], step);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Select chain
  // --------------------------------------------------------------------------
  // Four one-hot words ripple from lane to lane: the accepts ahead
  // (rxs_count_chain), the anchor of L (rxs_source_chain) and the implicit
  // flits taken since (rxs_since_chain), and the distance from L+1 back to E
  // (rxs_gap_chain, coded as bkd_rxseq_lane describes).
  wire [  STEPS*(LANES+1)-1:0] rxs_count_chain;
  wire [ANCHORS*(LANES+1)-1:0] rxs_source_chain;
  wire [  STEPS*(LANES+1)-1:0] rxs_since_chain;
  wire [   GAPS*(LANES+1)-1:0] rxs_gap_chain;
  wire [             GAPS-1:0] rxs_gap_hits;
  wire [             GAPS-1:0] rxs_gap_nears;

  assign rxs_count_chain[STEPS-1:0]    = STEP_ONE;
  assign rxs_source_chain[ANCHORS-1:0] = ANCHOR_ONE;
  assign rxs_since_chain[STEPS-1:0]    = STEP_ONE;
  assign rxs_gap_chain[GAPS-1:0]       = GAP_ONE;

  // L+1 against E for every gap. The register distance less each count of
  // repeats comes from the table, and a distance known to be below the
  // span is 0 only in its first bit.
  generate
    for (shift = 0; shift < LEADS; shift = shift + 1) begin : g_lead
      assign rxs_gap_hits[shift]  = rxs_base_hit[SHIFT_ZERO-1-shift];
      assign rxs_gap_nears[shift] = rxs_base_near[SHIFT_ZERO-1-shift];
    end
  endgenerate

  assign rxs_gap_hits[GAPS-1:LEADS]  = {{(SMALLS - 1) {1'b0}}, 1'b1};
  assign rxs_gap_nears[GAPS-1:LEADS] = {{(SMALLS - 1) {1'b1}}, 1'b0};

  // An implicit flit in lane 0 follows the registered L
  assign rxs_ihit_chain[0]           = rxs_known_chain[0] && rxs_gap_hits[0];
  assign rxs_inear_chain[0]          = rxs_known_chain[0] && rxs_gap_nears[0];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [       STEPS-1:0] rxs_seq_hits;
      wire [       STEPS-1:0] rxs_seq_nears;
      wire [STEPS*SMALLS-1:0] rxs_seq_gaps;

      // Header number against E advanced by each count. E is never 0, so a
      // header number of 0 never matches. No lane sees LANES accepts ahead.
      for (step = 0; step < STEPS; step = step + 1) begin : g_step
        if (step < LANES) begin : g_used
          assign rxs_seq_hits[step]  = rxs_base_hit[SHIFTS*(lane+1)+SHIFT_ZERO+step] &&
                                       (rxs_seq_of[8*lane+:8] != 8'd0);
          assign rxs_seq_nears[step] = rxs_base_near[SHIFTS*(lane+1)+SHIFT_ZERO+step];

          // Distance left after a repeat of this flit
          for (shift = 0; shift < LEADS; shift = shift + 1) begin : g_small
            assign rxs_seq_gaps[SMALLS*step+shift] =
                rxs_base_hit[SHIFTS*(lane+1)+SHIFT_ZERO+step-1-shift];
          end
          assign rxs_seq_gaps[SMALLS*step+LEADS] = ~|rxs_seq_gaps[SMALLS*step+:LEADS];
        end else begin : g_unused
          assign rxs_seq_hits[step]                = 1'b0;
          assign rxs_seq_nears[step]               = 1'b0;
          assign rxs_seq_gaps[SMALLS*step+:SMALLS] = {SMALLS{1'b0}};
        end
      end

      assign rxs_lane_live[lane] = rxs_fmt_flit && rxu_lanes_u3[lane] &&
                                   (rxs_fmt_f2_q || (lane % BKD_FLIT_BLOCKS == 0));
      assign rxs_lane_valid[lane] = rxs_group && rxs_lane_live[lane];

      if ((SLOTS > 1) && (lane == BKD_FLIT_BLOCKS)) begin : g_slot_resync
        assign rxs_known_into[lane] = rxs_known_chain[lane] && (rxs_fmt_f2_q || !rxu_resync_u3);
        assign rxs_ihit_into[lane]  = rxs_ihit_chain[lane] && (rxs_fmt_f2_q || !rxu_resync_u3);
        assign rxs_inear_into[lane] = rxs_inear_chain[lane] && (rxs_fmt_f2_q || !rxu_resync_u3);
      end else begin : g_slot_chain
        assign rxs_known_into[lane] = rxs_known_chain[lane];
        assign rxs_ihit_into[lane]  = rxs_ihit_chain[lane];
        assign rxs_inear_into[lane] = rxs_inear_chain[lane];
      end

      bkd_rxseq_lane #(
          .STACKS (STACKS),
          .LANE   (lane),
          .STEPS  (STEPS),
          .LEADS  (LEADS),
          .ANCHORS(ANCHORS)
      ) u_lane (
          .rxs_valid       (rxs_lane_live[lane]),
          .rxs_retry       (rxs_retry),
          .rxs_hdr         (rxu_hdr_u3[16*lane+:16]),
          .rxs_crc_ok      (rxu_crc_ok_u3[lane]),
          .rxs_cand        (rxs_fmt_f2_q && rxu_pds_u3[lane]),
          .rxs_keep_pair   (rxs_keep_pair),
          .rxs_session_pair(rxs_session_pair),
          .rxs_room_pair   (rxs_room_pair),
          .rxs_seq_hits    (rxs_seq_hits),
          .rxs_seq_nears   (rxs_seq_nears),
          .rxs_seq_gaps    (rxs_seq_gaps),
          .rxs_next_hits   (rxs_gap_hits),
          .rxs_next_nears  (rxs_gap_nears),
          .rxs_count_in    (rxs_count_chain[STEPS*lane+:STEPS]),
          .rxs_source_in   (rxs_source_chain[ANCHORS*lane+:ANCHORS]),
          .rxs_since_in    (rxs_since_chain[STEPS*lane+:STEPS]),
          .rxs_gap_in      (rxs_gap_chain[GAPS*lane+:GAPS]),
          .rxs_known_in    (rxs_known_into[lane]),
          .rxs_ihit_in     (rxs_ihit_into[lane]),
          .rxs_inear_in    (rxs_inear_into[lane]),
          .rxs_nak_in      (rxs_nak_chain[lane]),
          .rxs_count_out   (rxs_count_chain[STEPS*(lane+1)+:STEPS]),
          .rxs_source_out  (rxs_source_chain[ANCHORS*(lane+1)+:ANCHORS]),
          .rxs_since_out   (rxs_since_chain[STEPS*(lane+1)+:STEPS]),
          .rxs_gap_out     (rxs_gap_chain[GAPS*(lane+1)+:GAPS]),
          .rxs_known_out   (rxs_known_chain[lane+1]),
          .rxs_ihit_out    (rxs_ihit_chain[lane+1]),
          .rxs_inear_out   (rxs_inear_chain[lane+1]),
          .rxs_nak_out     (rxs_nak_chain[lane+1]),
          .rxs_step        (rxs_step_of[lane]),
          .rxs_ack_set     (rxs_ack_set[lane]),
          .rxs_stack       (rxs_stack_of[lane]),
          .rxs_protid      (rxs_protid_of[2*lane+:2]),
          .rxs_crc_good    (rxs_crc_good_of[lane]),
          .rxs_crc_bad     (rxs_crc_bad_of[lane]),
          .rxs_marked_nop  (rxs_marked_of[lane]),
          .rxs_explicit    (rxs_explicit_of[lane]),
          .rxs_accept      (rxs_accept_of[lane]),
          .rxs_dup         (rxs_dup_of[lane]),
          .rxs_stray       (rxs_stray_of[lane]),
          .rxs_overflow    (rxs_overflow_of[lane]),
          .rxs_deliver     (rxs_deliver_of[lane]),
          .rxs_pds_drop    (rxs_pds_of[lane]),
          .rxs_carries_ack (rxs_acks_of[lane])
      );
    end
  endgenerate

  // ==========================================================================
  // State update
  // ==========================================================================
  // E and G are selected from the state ahead of the last lane, and that
  // lane only picks between the results, which keeps its decision off the
  // wide selects.
  wire [STEPS-1:0] rxs_count_last;
  wire             rxs_step_last;
  reg  [      7:0] rxs_expect_hold;
  reg  [      7:0] rxs_expect_up;
  reg  [      7:0] rxs_good_hold;
  wire [      7:0] rxs_expect_next;
  wire [      7:0] rxs_good_next;
  wire             rxs_ack_any;
  wire             rxs_ack_done;

  assign rxs_count_last = rxs_count_chain[STEPS*(LANES-1)+:STEPS];
  assign rxs_step_last  = rxs_step_of[LANES-1];

  // G is the E that the last accepted flit matched
  always @(*) begin
    rxs_expect_hold = 8'd0;
    rxs_expect_up   = 8'd0;
    rxs_good_hold   = {8{rxs_count_last[0]}} & rxs_good_q;
    for (pick = 0; pick < STEPS - 1; pick = pick + 1) begin
      rxs_expect_hold = rxs_expect_hold | ({8{rxs_count_last[pick]}} & rxs_expect_step[8*pick+:8]);
      rxs_expect_up   = rxs_expect_up | ({8{rxs_count_last[pick]}} & rxs_expect_step[8*pick+8+:8]);
      if (pick > 0) begin
        rxs_good_hold = rxs_good_hold | ({8{rxs_count_last[pick]}} & rxs_expect_step[8*pick-8+:8]);
      end
    end
  end

  // L is kept as the anchor and count that make it up, and is formed from
  // those registers in the next cycle, which keeps the wide select of L off
  // the end of the lane chain. It then feeds only the compares of anchor 0.
  always @(*) begin
    rxs_last_now = 8'd0;
    for (pick = 0; pick < POINTS; pick = pick + 1) begin
      rxs_last_now = rxs_last_now |
          ({8{rxs_source_q[pick/STEPS] && rxs_since_q[pick%STEPS]}} & rxs_last_step[8*pick+:8]);
    end
  end

  assign rxs_last_q = rxs_last_now;

  assign rxs_expect_next = !rxs_group ? rxs_expect_q :
                           rxs_step_last ? rxs_expect_up : rxs_expect_hold;
  assign rxs_good_next = !rxs_group ? rxs_good_q : rxs_step_last ? rxs_expect_hold : rxs_good_hold;

  assign rxs_ack_any = rxs_group && (|rxs_ack_set);

  // The formatter takes G one cycle before txf_ack_sent. An Ack sent with an
  // older G leaves ACK_PENDING set, so a flit accepted in between is still
  // acknowledged.
  assign rxs_ack_done = txf_ack_sent && (rxs_good_sent_q == rxs_good_q);

  // Windows of the E before this group, and the distance moved
  generate
    for (window = 0; window < WINDOWS; window = window + 1) begin : g_window_q
      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          {rxs_wrap_q[window], rxs_low_q[8*window+:8]} <=
              seq_window(BKD_SEQ_FIRST, window - SHIFT_ZERO);
        end else if (lsm_clear) begin
          {rxs_wrap_q[window], rxs_low_q[8*window+:8]} <=
              seq_window(BKD_SEQ_FIRST, window - SHIFT_ZERO);
        end else begin
          {rxs_wrap_q[window], rxs_low_q[8*window+:8]} <=
              seq_window(rxs_expect_q, window - SHIFT_ZERO);
        end
      end
    end

    for (window = 0; window <= WINDOWS; window = window + 1) begin : g_mark_q
      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rxs_mark_q[8*window+:8] <= seq_mark(BKD_SEQ_FIRST, window - SHIFT_ZERO - 1);
        end else if (lsm_clear) begin
          rxs_mark_q[8*window+:8] <= seq_mark(BKD_SEQ_FIRST, window - SHIFT_ZERO - 1);
        end else begin
          rxs_mark_q[8*window+:8] <= seq_mark(rxs_expect_q, window - SHIFT_ZERO - 1);
        end
      end
    end
  endgenerate

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_delta_q <= STEP_ONE;
    end else if (lsm_clear) begin
      rxs_delta_q <= STEP_ONE;
    end else begin
      rxs_delta_q <= !rxs_group ? STEP_ONE :
                     rxs_step_last ? {rxs_count_last[STEPS-2:0], 1'b0} : rxs_count_last;
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_expect_q    <= BKD_SEQ_FIRST;
      rxs_good_q      <= 8'd0;
      rxs_source_q    <= ANCHOR_ONE;
      rxs_since_q     <= STEP_ONE;
      rxs_anchor_q    <= {8 * ANCHORS{1'b0}};
      rxs_known_q     <= 1'b0;
      rxs_nak_sched_q <= 1'b0;
      rxs_ack_pend_q  <= 1'b0;
      rxs_good_sent_q <= 8'd0;
    end else if (lsm_clear) begin
      rxs_expect_q    <= BKD_SEQ_FIRST;
      rxs_good_q      <= 8'd0;
      rxs_source_q    <= ANCHOR_ONE;
      rxs_since_q     <= STEP_ONE;
      rxs_anchor_q    <= {8 * ANCHORS{1'b0}};
      rxs_known_q     <= 1'b0;
      rxs_nak_sched_q <= 1'b0;
      rxs_ack_pend_q  <= 1'b0;
      rxs_good_sent_q <= 8'd0;
    end else begin
      rxs_good_sent_q <= rxs_good_q;
      rxs_expect_q <= rxs_expect_next;
      rxs_good_q <= rxs_good_next;
      rxs_source_q <= rxs_group ? rxs_source_chain[ANCHORS*LANES+:ANCHORS] : ANCHOR_ONE;
      rxs_since_q <= rxs_group ? rxs_since_chain[STEPS*LANES+:STEPS] : STEP_ONE;
      rxs_anchor_q <= rxs_anchor;
      rxs_known_q     <= (rxs_group ? rxs_known_chain[LANES] : rxs_known_idle) &&
                         !(rxs_fmt_f2_q && rxu_resync_u3);
      rxs_nak_sched_q <= rxs_group ? rxs_nak_chain[LANES] : rxs_nak_sched_q;

      if (rxs_ack_any) begin
        rxs_ack_pend_q <= 1'b1;
      end else if (rxs_ack_done) begin
        rxs_ack_pend_q <= 1'b0;
      end
    end
  end

  // The state words after the last lane have no reader
  wire rxs_unused_state;
  assign rxs_unused_state = ^{rxs_count_chain[STEPS*LANES+:STEPS],
                              rxs_gap_chain[GAPS*LANES+:GAPS],
                              rxs_ihit_chain[LANES],
                              rxs_inear_chain[LANES]};

  // ==========================================================================
  // Sequence steps
  // ==========================================================================
  // A number advanced by count steps of the 1..255 cycle, where 255 + 1 = 1
  // and 0 + 1 = 1
  function automatic [7:0] seq_step;
    input [7:0] value;
    input integer count;
    reg [8:0] sum;
    begin
      sum = {1'b0, value} + count[8:0];
      if (count == 0) seq_step = value;
      else if (value == 8'd0) seq_step = count[7:0];
      else if (sum > 9'd255) seq_step = sum[7:0] + 8'd1;
      else seq_step = sum[7:0];
    end
  endfunction

  // E + offset modulo 255, as 0 to 254
  function automatic [7:0] seq_mark;
    input [7:0] value;
    input integer offset;
    integer sum;
    begin
      sum = offset + 255;
      if (value != 8'd255) sum = sum + $signed({24'd0, value});
      if (sum >= 510) sum = sum - 510;
      else if (sum >= 255) sum = sum - 255;
      seq_mark = sum[7:0];
    end
  endfunction

  // First number of the duplicate span behind E + offset, and whether the
  // span runs through 0
  function automatic [8:0] seq_window;
    input [7:0] value;
    input integer offset;
    reg [7:0] low;
    reg [7:0] high;
    begin
      low        = seq_mark(value, offset - BKD_SEQ_DUP_SPAN);
      high       = seq_mark(value, offset - 1);
      seq_window = {(low > high), low};
    end
  endfunction

  // a >= b as a tree of bit pairs, kept free of a carry chain
  function automatic at_least;
    input [7:0] a;
    input [7:0] b;
    reg     [7:0] more;
    reg     [7:0] same;
    reg     [3:0] more_pair;
    reg     [3:0] same_pair;
    reg     [1:0] more_quad;
    reg     [1:0] same_quad;
    integer       bit_index;
    begin
      more = a & ~b;
      same = ~(a ^ b);
      for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
        more_pair[bit_index] = more[2*bit_index+1] || (same[2*bit_index+1] && more[2*bit_index]);
        same_pair[bit_index] = same[2*bit_index+1] && same[2*bit_index];
      end
      for (bit_index = 0; bit_index < 2; bit_index = bit_index + 1) begin
        more_quad[bit_index] = more_pair[2*bit_index+1] ||
                               (same_pair[2*bit_index+1] && more_pair[2*bit_index]);
        same_quad[bit_index] = same_pair[2*bit_index+1] && same_pair[2*bit_index];
      end
      at_least = more_quad[1] || (same_quad[1] && (more_quad[0] || same_quad[0]));
    end
  endfunction

endmodule
