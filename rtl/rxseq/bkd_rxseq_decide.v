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
  wire [   STEPS*(LANES+1)-1:0] rxs_count_chain;
  wire [ ANCHORS*(LANES+1)-1:0] rxs_source_chain;
  wire [   STEPS*(LANES+1)-1:0] rxs_since_chain;
  wire [    GAPS*(LANES+1)-1:0] rxs_gap_chain;
  wire [              GAPS-1:0] rxs_gap_hits;
  wire [              GAPS-1:0] rxs_gap_nears;
  wire [       STEPS*LANES-1:0] rxs_count_into;
  wire [             STEPS-1:0] rxs_count_after;
  wire [             LANES-1:0] rxs_ihit_reach;
  wire [             LANES-1:0] rxs_inear_reach;
  wire [       STEPS*LANES-1:0] rxs_seq_hits_of;
  wire [       STEPS*LANES-1:0] rxs_seq_nears_of;
  wire [SMALLS*STEPS*LANES-1:0] rxs_seq_gaps_of;
  wire [             LANES-1:0] rxs_gate_explicit_of;
  wire [             LANES-1:0] rxs_gate_implicit_of;
  wire [             LANES-1:0] rxs_clear_of;
  wire [             LANES-1:0] rxs_take_explicit_of;
  wire [             LANES-1:0] rxs_take_implicit_of;
  wire [             LANES-1:0] rxs_lose_of;

  assign rxs_count_chain[STEPS-1:0]    = STEP_ONE;
  assign rxs_source_chain[ANCHORS-1:0] = ANCHOR_ONE;
  assign rxs_since_chain[STEPS-1:0]    = STEP_ONE;
  assign rxs_gap_chain[GAPS-1:0]       = GAP_ONE;

  // L+1 against E for every gap. The register distance less each count of
  // repeats comes from the table, and a distance known to be below the
  // span is 0 only in its first bit.
  generate
    if (S > BKD_GROUP_LANES) begin : g_lead_wide
      // At eight lanes the anchor of L and the count behind it are only
      // known at the end of the lane chain, and forming L and then its
      // compares in the next cycle is too long. Each anchor candidate is
      // compared instead in the cycle it arrives, against E of that cycle at
      // every offset the next cycle may need (REACH of them), and the
      // registered results are selected by the anchor, the implicit flits
      // since and the distance E has moved.
      //
      // The compares are read only while KNOWN is set. A header anchor then
      // took its number in the group, so D lies below the span, and D is
      // beyond a count exactly when it equals none of the counts up to it.
      // Its compares are the header compares, with DEEP more offsets behind
      // E from windows of their own. The registered L may lie anywhere, and
      // it is compared through its distance ahead of E, modulo 255 as the
      // window compares take it.
      localparam integer REACH = 3 * LANES;
      localparam integer DEEP = LANES;

      reg     [            8*DEEP-1:0] rxs_deep_q;
      reg     [            8*DEEP-1:0] rxs_deep_now;
      wire    [8*(WINDOWS+DEEP+1)-1:0] rxs_deep_all;
      reg     [     ANCHORS*REACH-1:0] rxs_reach_hit_q;
      reg     [             REACH-1:0] rxs_reach_near_q;
      wire    [     ANCHORS*REACH-1:0] rxs_reach_hit;
      wire    [             REACH-1:0] rxs_reach_near;
      wire    [                   7:0] rxs_rise;
      reg     [             2*LANES:0] rxs_moved;
      reg     [             LEADS-1:0] rxs_lead_hits;
      reg     [             LEADS-1:0] rxs_lead_nears;
      reg                              rxs_lead_met;
      integer                          moved;
      integer                          since;
      integer                          gap;
      integer                          candidate;

      // Windows further behind E, below the first mark window
      for (window = 0; window < DEEP; window = window + 1) begin : g_deep_q
        always @(posedge lclk or negedge rst_n) begin
          if (!rst_n) begin
            rxs_deep_q[8*window+:8] <= seq_mark(BKD_SEQ_FIRST, window - DEEP - SHIFT_ZERO - 1);
          end else if (lsm_clear) begin
            rxs_deep_q[8*window+:8] <= seq_mark(BKD_SEQ_FIRST, window - DEEP - SHIFT_ZERO - 1);
          end else begin
            rxs_deep_q[8*window+:8] <= seq_mark(rxs_expect_q, window - DEEP - SHIFT_ZERO - 1);
          end
        end
      end

      assign rxs_deep_all = {rxs_mark_q, rxs_deep_q};

      always @(*) begin
        rxs_deep_now = {8 * DEEP{1'b0}};
        for (moved = 0; moved < STEPS; moved = moved + 1) begin
          rxs_deep_now = rxs_deep_now |
              ({8 * DEEP{rxs_delta_q[moved]}} & rxs_deep_all[8*moved+8+:8*DEEP]);
        end
      end

      // Header anchors, the DEEP offsets behind the header compares first
      for (anchor = 1; anchor < ANCHORS; anchor = anchor + 1) begin : g_candidate
        for (shift = 0; shift < DEEP; shift = shift + 1) begin : g_deep
          wire [7:0] rxs_mark;

          assign rxs_mark = rxs_deep_now[8*shift+:8];
          assign rxs_reach_hit[REACH*anchor+shift] =
              (rxs_anchor[8*anchor+:8] == rxs_mark) ||
              ((&rxs_anchor[8*anchor+:8]) && (rxs_mark == 8'd0));
        end
        assign rxs_reach_hit[REACH*anchor+DEEP+:SHIFTS] = rxs_base_hit[SHIFTS*anchor+:SHIFTS];
      end

      // Registered L
      assign rxs_rise = seq_rise(rxs_anchor[7:0], rxs_expect_q);

      for (shift = 0; shift < REACH; shift = shift + 1) begin : g_offset
        assign rxs_reach_hit[shift] = (rxs_rise == seq_mark(8'd0, shift - DEEP - SHIFT_ZERO));
        assign rxs_reach_near[shift] = seq_within(
            rxs_rise, seq_mark(8'd0, shift - DEEP - SHIFT_ZERO - 1)
        );
      end

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rxs_reach_hit_q  <= {ANCHORS * REACH{1'b0}};
          rxs_reach_near_q <= {REACH{1'b0}};
        end else begin
          rxs_reach_hit_q  <= rxs_reach_hit;
          rxs_reach_near_q <= rxs_reach_near;
        end
      end

      // D against each count of implicit repeats, as in the quad form
      always @(*) begin
        rxs_moved = {(2 * LANES + 1) {1'b0}};
        for (moved = 0; moved < STEPS; moved = moved + 1) begin
          for (since = 0; since < STEPS; since = since + 1) begin
            rxs_moved[moved-since+LANES] = rxs_moved[moved-since+LANES] ||
                                           (rxs_delta_q[moved] && rxs_since_q[since]);
          end
        end

        rxs_lead_met = 1'b0;
        for (gap = 0; gap < LEADS; gap = gap + 1) begin
          rxs_lead_hits[gap]  = 1'b0;
          rxs_lead_nears[gap] = 1'b0;
          for (moved = 0; moved <= 2 * LANES; moved = moved + 1) begin
            for (candidate = 0; candidate < ANCHORS; candidate = candidate + 1) begin
              rxs_lead_hits[gap] = rxs_lead_hits[gap] ||
                  (rxs_source_q[candidate] && rxs_moved[moved] &&
                   rxs_reach_hit_q[REACH*candidate+moved+LANES-1-gap]);
            end
            rxs_lead_nears[gap] = rxs_lead_nears[gap] ||
                (rxs_moved[moved] && rxs_reach_near_q[moved+LANES-1-gap]);
          end
          rxs_lead_met        = rxs_lead_met || rxs_lead_hits[gap];
          rxs_lead_nears[gap] = rxs_source_q[0] ? rxs_lead_nears[gap] : !rxs_lead_met;
        end
      end

      assign rxs_gap_hits[LEADS-1:0]  = rxs_lead_hits;
      assign rxs_gap_nears[LEADS-1:0] = rxs_lead_nears;
    end else begin : g_lead_quad
      for (shift = 0; shift < LEADS; shift = shift + 1) begin : g_lead
        assign rxs_gap_hits[shift]  = rxs_base_hit[SHIFT_ZERO-1-shift];
        assign rxs_gap_nears[shift] = rxs_base_near[SHIFT_ZERO-1-shift];
      end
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

      assign rxs_seq_hits_of[STEPS*lane+:STEPS] = rxs_seq_hits;
      assign rxs_seq_nears_of[STEPS*lane+:STEPS] = rxs_seq_nears;
      assign rxs_seq_gaps_of[SMALLS*STEPS*lane+:SMALLS*STEPS] = rxs_seq_gaps;

      assign rxs_lane_live[lane] = rxs_fmt_flit && rxu_lanes_u3[lane] &&
                                   (rxs_fmt_f2_q || (lane % BKD_FLIT_BLOCKS == 0));
      assign rxs_lane_valid[lane] = rxs_group && rxs_lane_live[lane];

      // The implicit compares of the eight-lane group pass the resync in
      // rxs_ihit_reach
      if ((SLOTS > 1) && (lane == BKD_FLIT_BLOCKS)) begin : g_slot_resync
        assign rxs_known_into[lane] = rxs_known_chain[lane] && (rxs_fmt_f2_q || !rxu_resync_u3);
      end else begin : g_slot_chain
        assign rxs_known_into[lane] = rxs_known_chain[lane];
      end
      assign rxs_ihit_into[lane]  = rxs_ihit_reach[lane];
      assign rxs_inear_into[lane] = rxs_inear_reach[lane];

      bkd_rxseq_lane #(
          .STACKS (STACKS),
          .LANE   (lane),
          .STEPS  (STEPS),
          .LEADS  (LEADS),
          .ANCHORS(ANCHORS)
      ) u_lane (
          .rxs_valid        (rxs_lane_live[lane]),
          .rxs_retry        (rxs_retry),
          .rxs_hdr          (rxu_hdr_u3[16*lane+:16]),
          .rxs_crc_ok       (rxu_crc_ok_u3[lane]),
          .rxs_cand         (rxs_fmt_f2_q && rxu_pds_u3[lane]),
          .rxs_keep_pair    (rxs_keep_pair),
          .rxs_session_pair (rxs_session_pair),
          .rxs_room_pair    (rxs_room_pair),
          .rxs_seq_hits     (rxs_seq_hits),
          .rxs_seq_nears    (rxs_seq_nears),
          .rxs_seq_gaps     (rxs_seq_gaps),
          .rxs_next_hits    (rxs_gap_hits),
          .rxs_next_nears   (rxs_gap_nears),
          .rxs_count_in     (rxs_count_into[STEPS*lane+:STEPS]),
          .rxs_source_in    (rxs_source_chain[ANCHORS*lane+:ANCHORS]),
          .rxs_since_in     (rxs_since_chain[STEPS*lane+:STEPS]),
          .rxs_gap_in       (rxs_gap_chain[GAPS*lane+:GAPS]),
          .rxs_known_in     (rxs_known_into[lane]),
          .rxs_ihit_in      (rxs_ihit_into[lane]),
          .rxs_inear_in     (rxs_inear_into[lane]),
          .rxs_nak_in       (rxs_nak_chain[lane]),
          .rxs_count_out    (rxs_count_chain[STEPS*(lane+1)+:STEPS]),
          .rxs_source_out   (rxs_source_chain[ANCHORS*(lane+1)+:ANCHORS]),
          .rxs_since_out    (rxs_since_chain[STEPS*(lane+1)+:STEPS]),
          .rxs_gap_out      (rxs_gap_chain[GAPS*(lane+1)+:GAPS]),
          .rxs_known_out    (rxs_known_chain[lane+1]),
          .rxs_ihit_out     (rxs_ihit_chain[lane+1]),
          .rxs_inear_out    (rxs_inear_chain[lane+1]),
          .rxs_nak_out      (rxs_nak_chain[lane+1]),
          .rxs_gate_explicit(rxs_gate_explicit_of[lane]),
          .rxs_gate_implicit(rxs_gate_implicit_of[lane]),
          .rxs_clear        (rxs_clear_of[lane]),
          .rxs_take_explicit(rxs_take_explicit_of[lane]),
          .rxs_take_implicit(rxs_take_implicit_of[lane]),
          .rxs_lose         (rxs_lose_of[lane]),
          .rxs_step         (rxs_step_of[lane]),
          .rxs_ack_set      (rxs_ack_set[lane]),
          .rxs_stack        (rxs_stack_of[lane]),
          .rxs_protid       (rxs_protid_of[2*lane+:2]),
          .rxs_crc_good     (rxs_crc_good_of[lane]),
          .rxs_crc_bad      (rxs_crc_bad_of[lane]),
          .rxs_marked_nop   (rxs_marked_of[lane]),
          .rxs_explicit     (rxs_explicit_of[lane]),
          .rxs_accept       (rxs_accept_of[lane]),
          .rxs_dup          (rxs_dup_of[lane]),
          .rxs_stray        (rxs_stray_of[lane]),
          .rxs_overflow     (rxs_overflow_of[lane]),
          .rxs_deliver      (rxs_deliver_of[lane]),
          .rxs_pds_drop     (rxs_pds_of[lane]),
          .rxs_carries_ack  (rxs_acks_of[lane])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Count and implicit compares into each lane
  // --------------------------------------------------------------------------
  // Up to four lanes hand them on from lane to lane. At eight lanes that
  // ripple is too slow for 500 MHz, so each lane takes them from the lane
  // that last took an explicit number, once for every count that lane may
  // have seen, or from the registers when no lane ahead took one. What the
  // lanes between add is known from the headers alone.
  //
  // After an explicit lane D is below the span (rxs_seq_gaps, D of LEADS and
  // more in the last bit). An implicit flit is then accepted once as many
  // implicit flits lie between as D (rxs_seen, bit s set for s or more), and
  // repeated while fewer do. From the registers D is the registered
  // distance, whose compares against each count of implicit flits are in
  // rxs_gap_hits and rxs_gap_nears. A cleared lane or the resync ahead of
  // the second slot ends the compares, and an explicit lane ends the term.
  //
  // The count is kept as a thermometer (rxs_above, bit v set for v accepts
  // or more). Every accept takes the count to the number of the flit it
  // accepts, so each lane only ORs the counts its own flit reaches into it
  // and the lanes do not pass a one-hot word along.
  generate
    if (S > BKD_GROUP_LANES) begin : g_wide
      wire    [STEPS*(LANES+1)-1:0] rxs_above;
      wire    [    STEPS*LANES-1:0] rxs_count_wide;
      wire    [          LANES-1:0] rxs_ihit_wide;
      wire    [          LANES-1:0] rxs_inear_wide;
      reg     [          LEADS-1:0] rxs_lead_hit;
      reg     [          LEADS-1:0] rxs_lead_run;
      wire                          rxs_slot_keep;
      wire                          rxs_unused_chain;
      integer                       gap;

      assign rxs_slot_keep = rxs_fmt_f2_q || !rxu_resync_u3;

      // Registered D against each count of implicit repeats, accepted at the
      // first count it meets
      always @(*) begin
        rxs_lead_run[0] = 1'b1;
        for (gap = 1; gap < LEADS; gap = gap + 1) begin
          rxs_lead_run[gap] = rxs_lead_run[gap-1] && rxs_gap_nears[gap-1] && !rxs_gap_hits[gap-1];
        end
        rxs_lead_hit = rxs_lead_run & rxs_gap_hits[LEADS-1:0];
      end

      assign rxs_above[STEPS-1:0] = STEP_ONE;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_place
        // Terms 0 and 1 are the lane's own explicit accept and the
        // registers, then one for each explicit lane ahead and count
        localparam integer TERMS = 2 + lane * (lane + 1) / 2;

        wire    [      STEPS-1:0] rxs_now;
        wire    [STEPS*TERMS-1:0] rxs_reached;
        wire    [      TERMS-1:0] rxs_ihit_terms;
        wire    [      TERMS-1:0] rxs_inear_terms;
        reg     [      STEPS-1:0] rxs_next;
        reg     [      STEPS-1:0] rxs_lead_upto;
        reg                       rxs_open;
        reg     [        LEADS:0] rxs_seen;
        reg                       rxs_hit;
        reg                       rxs_near;
        reg                       rxs_reach;
        integer                   level;
        integer                   between;
        integer                   term;
        integer                   lead;
        integer                   need;

        assign rxs_now = rxs_above[STEPS*lane+:STEPS];
        assign rxs_count_wide[STEPS*lane+:STEPS] = rxs_now & ~{1'b0, rxs_now[STEPS-1:1]};

        // Explicit accept
        assign rxs_reached[STEPS-1:0] = {STEPS{rxs_gate_explicit_of[lane]}} &
            {rxs_seq_hits_of[STEPS*lane+:STEPS-1] & rxs_now[STEPS-2:0], 1'b0};
        assign rxs_ihit_terms[0] = 1'b0;
        assign rxs_inear_terms[0] = 1'b0;

        // From the registers
        always @(*) begin
          rxs_open = rxs_known_chain[0] && ((lane < BKD_FLIT_BLOCKS) || rxs_slot_keep);
          rxs_seen = {{LEADS{1'b0}}, 1'b1};
          for (between = 0; between < lane; between = between + 1) begin
            if (rxs_gate_implicit_of[between]) begin
              rxs_seen = {rxs_seen[LEADS-1:0], 1'b1};
            end
            rxs_open = rxs_open && !rxs_gate_explicit_of[between] && !rxs_clear_of[between];
          end

          rxs_hit  = 1'b0;
          rxs_near = 1'b1;
          for (lead = 0; lead < LEADS; lead = lead + 1) begin
            rxs_hit = rxs_hit || (rxs_seen[lead] && rxs_lead_hit[lead]);
            rxs_near = rxs_near && (!rxs_seen[lead] || rxs_gap_nears[lead]) &&
                       (!rxs_seen[lead+1] || !rxs_gap_hits[lead]);
          end

          rxs_lead_upto = {STEPS{1'b0}};
          for (level = 1; level < STEPS; level = level + 1) begin
            rxs_reach = 1'b0;
            for (lead = 0; lead < LEADS; lead = lead + 1) begin
              need = level + lead - 1;
              if (need <= 0) begin
                rxs_reach = rxs_reach || rxs_lead_hit[lead];
              end else if (need <= LEADS) begin
                rxs_reach = rxs_reach || (rxs_lead_hit[lead] && rxs_seen[need]);
              end
            end
            rxs_lead_upto[level] = rxs_open && rxs_reach;
          end
        end

        assign rxs_ihit_terms[1]         = rxs_open && rxs_hit;
        assign rxs_inear_terms[1]        = rxs_open && rxs_near;
        assign rxs_reached[STEPS+:STEPS] = rxs_lead_upto;

        // From each explicit lane ahead and the count it saw
        for (anchor = 0; anchor < lane; anchor = anchor + 1) begin : g_origin
          reg               rxs_from;
          reg     [LEADS:0] rxs_since_ahead;
          integer           past;

          always @(*) begin
            rxs_from = rxs_gate_explicit_of[anchor] &&
                       ((anchor >= BKD_FLIT_BLOCKS) || (lane < BKD_FLIT_BLOCKS) || rxs_slot_keep);
            rxs_since_ahead = {{LEADS{1'b0}}, 1'b1};
            for (past = anchor + 1; past < lane; past = past + 1) begin
              if (rxs_gate_implicit_of[past]) begin
                rxs_since_ahead = {rxs_since_ahead[LEADS-1:0], 1'b1};
              end
              rxs_from = rxs_from && !rxs_gate_explicit_of[past] && !rxs_clear_of[past];
            end
          end

          for (step = 0; step <= anchor; step = step + 1) begin : g_count
            localparam integer TERM = 2 + anchor * (anchor + 1) / 2 + step;

            wire                 rxs_seq_count;
            wire                 rxs_seq_hit;
            wire                 rxs_seq_near;
            wire    [SMALLS-1:0] rxs_gaps;
            reg                  rxs_gap_met;
            reg                  rxs_short;
            reg                  rxs_long;
            reg                  rxs_count_met;
            reg     [ STEPS-1:0] rxs_upto;
            integer              height;
            integer              back;
            integer              needed;

            assign rxs_seq_count = rxs_count_wide[STEPS*anchor+step];
            assign rxs_seq_hit   = rxs_seq_hits_of[STEPS*anchor+step];
            assign rxs_seq_near  = rxs_seq_nears_of[STEPS*anchor+step] && !rxs_seq_hit;
            assign rxs_gaps      = rxs_seq_gaps_of[SMALLS*(STEPS*anchor+step)+:SMALLS];

            always @(*) begin
              rxs_gap_met = 1'b0;
              rxs_short   = 1'b1;
              rxs_long    = 1'b0;
              for (back = 0; back < SMALLS; back = back + 1) begin
                rxs_gap_met = rxs_gap_met || (rxs_gaps[back] && rxs_since_ahead[back]);
                if (back < LEADS) begin
                  rxs_short = rxs_short && (!rxs_gaps[back] || !rxs_since_ahead[back+1]);
                end
                if (back > 0) begin
                  rxs_long = rxs_long || (rxs_gaps[back] && !rxs_since_ahead[back]);
                end
              end

              // Implicit accept, up to the count this flit reaches
              rxs_upto = {STEPS{1'b0}};
              for (height = 1; height < STEPS; height = height + 1) begin
                needed = height - step - 2;
                rxs_count_met = rxs_seq_hit && ((needed <= 0) || ((needed <= LEADS) && rxs_since_ahead[needed]));
                for (back = 0; back < LEADS; back = back + 1) begin
                  needed = height - step + back - 1;
                  if (needed <= 0) begin
                    rxs_count_met = rxs_count_met || rxs_gaps[back];
                  end else if (needed <= LEADS) begin
                    rxs_count_met = rxs_count_met || (rxs_gaps[back] && rxs_since_ahead[needed]);
                  end
                end
                rxs_upto[height] = rxs_count_met;
              end
            end

            assign rxs_ihit_terms[TERM] = rxs_seq_count && rxs_from && (rxs_seq_hit || rxs_gap_met);
            assign rxs_inear_terms[TERM] = rxs_seq_count && rxs_from && rxs_seq_near && rxs_short &&
                                           rxs_long;
            assign rxs_reached[STEPS*TERM+:STEPS] = {STEPS{rxs_seq_count && rxs_from}} & rxs_upto;
          end
        end

        always @(*) begin
          rxs_next = {STEPS{1'b0}};
          for (term = 1; term < TERMS; term = term + 1) begin
            rxs_next = rxs_next | rxs_reached[STEPS*term+:STEPS];
          end
          rxs_next = rxs_now | rxs_reached[STEPS-1:0] | ({STEPS{rxs_gate_implicit_of[lane]}} & rxs_next);
        end

        assign rxs_above[STEPS*(lane+1)+:STEPS] = rxs_next;
        assign rxs_ihit_wide[lane]              = |rxs_ihit_terms;
        assign rxs_inear_wide[lane]             = |rxs_inear_terms;
      end

      assign rxs_count_into = rxs_count_wide;
      assign rxs_count_after  = rxs_above[STEPS*LANES+:STEPS] &
                                ~{1'b0, rxs_above[STEPS*LANES+1+:STEPS-1]};
      assign rxs_ihit_reach = rxs_ihit_wide;
      assign rxs_inear_reach = rxs_inear_wide;
      assign rxs_unused_chain = ^{rxs_count_chain, rxs_ihit_chain[LANES-1:1],
                                  rxs_inear_chain[LANES-1:1], rxs_seq_gaps_of};
    end else begin : g_quad
      wire rxs_unused_wide;

      assign rxs_count_into = rxs_count_chain[STEPS*LANES-1:0];
      assign rxs_count_after = rxs_count_chain[STEPS*LANES+:STEPS];
      assign rxs_ihit_reach = rxs_ihit_chain[LANES-1:0];
      assign rxs_inear_reach = rxs_inear_chain[LANES-1:0];
      assign rxs_unused_wide = ^{rxs_seq_hits_of, rxs_seq_nears_of, rxs_seq_gaps_of,
                                 rxs_gate_explicit_of, rxs_gate_implicit_of, rxs_clear_of,
                                 rxs_take_explicit_of, rxs_take_implicit_of, rxs_lose_of,
                                 rxs_count_after};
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

  assign rxs_count_last = rxs_count_into[STEPS*(LANES-1)+:STEPS];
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
      rxs_anchor_q    <= {8 * ANCHORS{1'b0}};
      rxs_good_sent_q <= 8'd0;
    end else if (lsm_clear) begin
      rxs_anchor_q    <= {8 * ANCHORS{1'b0}};
      rxs_good_sent_q <= 8'd0;
    end else begin
      rxs_good_sent_q <= rxs_good_q;
      rxs_anchor_q    <= rxs_anchor;
    end
  end

  generate
    if (S > BKD_GROUP_LANES) begin : g_wide_state
      // At eight lanes the group is folded into E, G, the anchor of L and
      // the count behind it, KNOWN, the Nak state and ACK_PENDING only in
      // the next cycle. The registers hold the lane results and the state
      // before the group, and the fold sits in front of their readers,
      // which have time to spare, instead of behind the lane chain. Every
      // value is the one the registers held before.
      reg     [  LANES-1:0] rxs_sets_q;
      reg     [  LANES-1:0] rxs_explicit_q;
      reg     [  LANES-1:0] rxs_implicit_q;
      reg     [  LANES-1:0] rxs_clears_q;
      reg     [  LANES-1:0] rxs_steps_q;
      reg     [  LANES-1:0] rxs_loses_q;
      reg     [  LANES-1:0] rxs_acks_q;
      reg                   rxs_group_q;
      reg                   rxs_slot_keep_q;
      reg                   rxs_keep_q;
      reg                   rxs_done_q;
      reg                   rxs_known_base_q;
      reg                   rxs_nak_base_q;
      reg                   rxs_pend_base_q;
      reg     [8*STEPS-1:0] rxs_good_ahead_q;
      reg     [8*STEPS-1:0] rxs_good_ahead;
      reg                   rxs_known_fold;
      reg                   rxs_nak_fold;
      wire    [        7:0] rxs_expect_mark;
      wire                  rxs_unused_fold;
      integer               place;
      integer               moved;

      // E from the windows that delta selects. G goes to the formatter's
      // header CRC, so it is registered for every distance E may move and
      // delta only selects it.
      assign rxs_expect_mark = rxs_mark_now[8*SHIFT_ZERO+8+:8];

      always @(*) begin
        rxs_expect_q = (rxs_expect_mark == 8'd0) ? 8'd255 : rxs_expect_mark;
        rxs_good_q   = 8'd0;
        for (place = 0; place < STEPS; place = place + 1) begin
          rxs_good_q = rxs_good_q | ({8{rxs_delta_q[place]}} & rxs_good_ahead_q[8*place+:8]);
        end
      end

      always @(*) begin
        rxs_good_ahead = {rxs_mark_now[8*SHIFT_ZERO+8+:8*(STEPS-1)], rxs_good_q};
        for (moved = 1; moved < STEPS; moved = moved + 1) begin
          if (rxs_good_ahead[8*moved+:8] == 8'd0) begin
            rxs_good_ahead[8*moved+:8] = 8'd255;
          end
        end
      end

      // L, KNOWN and the Nak state through the lanes of the last group
      always @(*) begin
        rxs_source_q   = ANCHOR_ONE;
        rxs_since_q    = STEP_ONE;
        rxs_known_fold = rxs_known_base_q;
        rxs_nak_fold   = rxs_nak_base_q;
        for (place = 0; place < LANES; place = place + 1) begin
          if (rxs_group_q && rxs_explicit_q[place]) begin
            rxs_source_q = ANCHOR_ONE << (place + 1);
            rxs_since_q  = STEP_ONE;
          end else if (rxs_group_q && rxs_implicit_q[place]) begin
            rxs_since_q = {rxs_since_q[STEPS-2:0], 1'b0};
          end

          if (place == BKD_FLIT_BLOCKS) begin
            rxs_known_fold = rxs_known_fold && rxs_slot_keep_q;
          end
          rxs_known_fold = rxs_sets_q[place] ? (rxs_explicit_q[place] || rxs_implicit_q[place]) :
                                               (rxs_known_fold && !rxs_clears_q[place]);
          rxs_nak_fold = rxs_steps_q[place] ? 1'b0 : rxs_loses_q[place] ? 1'b1 : rxs_nak_fold;
        end

        rxs_known_q = rxs_keep_q &&
                      (rxs_group_q ? rxs_known_fold : (rxs_known_base_q && rxs_slot_keep_q));
        rxs_nak_sched_q = rxs_group_q ? rxs_nak_fold : rxs_nak_base_q;
        rxs_ack_pend_q = (rxs_group_q && (|rxs_acks_q)) || (!rxs_done_q && rxs_pend_base_q);
      end

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rxs_sets_q       <= {LANES{1'b0}};
          rxs_explicit_q   <= {LANES{1'b0}};
          rxs_implicit_q   <= {LANES{1'b0}};
          rxs_clears_q     <= {LANES{1'b0}};
          rxs_steps_q      <= {LANES{1'b0}};
          rxs_loses_q      <= {LANES{1'b0}};
          rxs_acks_q       <= {LANES{1'b0}};
          rxs_group_q      <= 1'b0;
          rxs_slot_keep_q  <= 1'b1;
          rxs_keep_q       <= 1'b1;
          rxs_done_q       <= 1'b0;
          rxs_known_base_q <= 1'b0;
          rxs_nak_base_q   <= 1'b0;
          rxs_pend_base_q  <= 1'b0;
          rxs_good_ahead_q <= {8 * STEPS{1'b0}};
          rxs_delta_q      <= STEP_ONE;
        end else if (lsm_clear) begin
          rxs_group_q      <= 1'b0;
          rxs_slot_keep_q  <= 1'b1;
          rxs_keep_q       <= 1'b1;
          rxs_done_q       <= 1'b0;
          rxs_known_base_q <= 1'b0;
          rxs_nak_base_q   <= 1'b0;
          rxs_pend_base_q  <= 1'b0;
          rxs_good_ahead_q <= {8 * STEPS{1'b0}};
          rxs_delta_q      <= STEP_ONE;
        end else begin
          rxs_sets_q       <= rxs_gate_explicit_of | rxs_gate_implicit_of;
          rxs_explicit_q   <= rxs_take_explicit_of;
          rxs_implicit_q   <= rxs_take_implicit_of;
          rxs_clears_q     <= rxs_clear_of;
          rxs_steps_q      <= rxs_step_of;
          rxs_loses_q      <= rxs_lose_of;
          rxs_acks_q       <= rxs_ack_set;
          rxs_group_q      <= rxs_group;
          rxs_slot_keep_q  <= rxs_fmt_f2_q || !rxu_resync_u3;
          rxs_keep_q       <= !(rxs_fmt_f2_q && rxu_resync_u3);
          rxs_done_q       <= rxs_ack_done;
          rxs_known_base_q <= rxs_known_q;
          rxs_nak_base_q   <= rxs_nak_sched_q;
          rxs_pend_base_q  <= rxs_ack_pend_q;
          rxs_good_ahead_q <= rxs_good_ahead;
          rxs_delta_q      <= !rxs_group ? STEP_ONE : rxs_count_after;
        end
      end

      assign rxs_unused_fold = ^{rxs_expect_next, rxs_good_next, rxs_ack_any, rxs_known_idle,
                                 rxs_known_chain[LANES:1], rxs_nak_chain[LANES:1],
                                 rxs_source_chain, rxs_since_chain};
    end else begin : g_quad_state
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
          rxs_known_q     <= 1'b0;
          rxs_nak_sched_q <= 1'b0;
          rxs_ack_pend_q  <= 1'b0;
        end else if (lsm_clear) begin
          rxs_expect_q    <= BKD_SEQ_FIRST;
          rxs_good_q      <= 8'd0;
          rxs_source_q    <= ANCHOR_ONE;
          rxs_since_q     <= STEP_ONE;
          rxs_known_q     <= 1'b0;
          rxs_nak_sched_q <= 1'b0;
          rxs_ack_pend_q  <= 1'b0;
        end else begin
          rxs_expect_q <= rxs_expect_next;
          rxs_good_q <= rxs_good_next;
          rxs_source_q <= rxs_group ? rxs_source_chain[ANCHORS*LANES+:ANCHORS] : ANCHOR_ONE;
          rxs_since_q <= rxs_group ? rxs_since_chain[STEPS*LANES+:STEPS] : STEP_ONE;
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
    end
  endgenerate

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

  // How far a number lies ahead of E, modulo 255, as 0 to 254
  function automatic [7:0] seq_rise;
    input [7:0] value;
    input [7:0] expected;
    reg [8:0] sum;
    begin
      sum = {1'b0, (value == 8'd255) ? 8'd0 : value} + 9'd255 -
            {1'b0, (expected == 8'd255) ? 8'd0 : expected};
      if (sum >= 9'd255) sum = sum - 9'd255;
      seq_rise = sum[7:0];
    end
  endfunction

  // Whether a distance ahead of E, modulo 255, lies in the duplicate span
  // that ends at last
  function automatic seq_within;
    input [7:0] rise;
    input [7:0] last;
    integer behind;
    begin
      behind = $signed({24'd0, last}) - $signed({24'd0, rise});
      if (behind < 0) behind = behind + 255;
      seq_within = (behind < BKD_SEQ_DUP_SPAN);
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
