// ============================================================================
// bkd_rxseq_lane.v : receive sequence rules for one flit
// ============================================================================

module bkd_rxseq_lane (
    rxs_valid,
    rxs_retry,
    rxs_hdr,
    rxs_crc_ok,
    rxs_cand,
    rxs_keep_pair,
    rxs_session_pair,
    rxs_room_pair,
    rxs_seq_hits,
    rxs_seq_nears,
    rxs_seq_gaps,
    rxs_next_hits,
    rxs_next_nears,
    rxs_count_in,
    rxs_source_in,
    rxs_since_in,
    rxs_gap_in,
    rxs_known_in,
    rxs_ihit_in,
    rxs_inear_in,
    rxs_nak_in,
    rxs_count_out,
    rxs_source_out,
    rxs_since_out,
    rxs_gap_out,
    rxs_known_out,
    rxs_ihit_out,
    rxs_inear_out,
    rxs_nak_out,
    rxs_gate_explicit,
    rxs_gate_implicit,
    rxs_clear,
    rxs_take_explicit,
    rxs_take_implicit,
    rxs_lose,
    rxs_step,
    rxs_ack_set,
    rxs_stack,
    rxs_protid,
    rxs_crc_good,
    rxs_crc_bad,
    rxs_marked_nop,
    rxs_explicit,
    rxs_accept,
    rxs_dup,
    rxs_stray,
    rxs_overflow,
    rxs_deliver,
    rxs_pds_drop,
    rxs_carries_ack
);

  parameter integer STACKS = 2;
  parameter integer LANE = 0;
  parameter integer STEPS = 5;
  parameter integer LEADS = 4;
  parameter integer ANCHORS = 5;

  `include "bkd_defs.vh"

  localparam integer SMALLS = LEADS + 1;
  localparam integer GAPS = LEADS + SMALLS;
  localparam [ANCHORS-1:0] SOURCE_HERE = {{(ANCHORS - 1) {1'b0}}, 1'b1} << (LANE + 1);
  localparam [STEPS-1:0] SINCE_ZERO = 1;
  localparam [GAPS-1:0] GAP_ZERO = {{(GAPS - 1) {1'b0}}, 1'b1} << LEADS;

  input wire rxs_valid;
  input wire rxs_retry;
  input wire [15:0] rxs_hdr;
  input wire rxs_crc_ok;
  input wire rxs_cand;
  input wire [1:0] rxs_keep_pair;
  input wire [1:0] rxs_session_pair;
  input wire [1:0] rxs_room_pair;
  input wire [STEPS-1:0] rxs_seq_hits;
  input wire [STEPS-1:0] rxs_seq_nears;
  input wire [STEPS*SMALLS-1:0] rxs_seq_gaps;
  input wire [GAPS-1:0] rxs_next_hits;
  input wire [GAPS-1:0] rxs_next_nears;
  input wire [STEPS-1:0] rxs_count_in;
  input wire [ANCHORS-1:0] rxs_source_in;
  input wire [STEPS-1:0] rxs_since_in;
  input wire [GAPS-1:0] rxs_gap_in;
  input wire rxs_known_in;
  input wire rxs_ihit_in;
  input wire rxs_inear_in;
  input wire rxs_nak_in;
  output wire [STEPS-1:0] rxs_count_out;
  output wire [ANCHORS-1:0] rxs_source_out;
  output wire [STEPS-1:0] rxs_since_out;
  output wire [GAPS-1:0] rxs_gap_out;
  output wire rxs_known_out;
  output wire rxs_ihit_out;
  output wire rxs_inear_out;
  output wire rxs_nak_out;
  output wire rxs_gate_explicit;
  output wire rxs_gate_implicit;
  output wire rxs_clear;
  output wire rxs_take_explicit;
  output wire rxs_take_implicit;
  output wire rxs_lose;
  output wire rxs_step;
  output wire rxs_ack_set;
  output wire rxs_stack;
  output wire [1:0] rxs_protid;
  output wire rxs_crc_good;
  output wire rxs_crc_bad;
  output wire rxs_marked_nop;
  output wire rxs_explicit;
  output wire rxs_accept;
  output wire rxs_dup;
  output wire rxs_stray;
  output wire rxs_overflow;
  output wire rxs_deliver;
  output wire rxs_pds_drop;
  output wire rxs_carries_ack;

  // ==========================================================================
  // Header fields
  // ==========================================================================
  wire [7:0] rxs_b0;
  wire [7:0] rxs_b1;
  wire [1:0] rxs_cmd;
  wire       rxs_nop;

  assign rxs_b0         = rxs_hdr[7:0];
  assign rxs_b1         = rxs_hdr[15:8];
  assign rxs_protid     = rxs_b0[BKD_HB0_PROTID_HI:BKD_HB0_PROTID_LO];
  assign rxs_stack      = rxs_b0[BKD_HB0_STACK];
  assign rxs_cmd        = rxs_b1[BKD_HB1_CMD_HI:BKD_HB1_CMD_LO];
  assign rxs_nop        = (rxs_protid == BKD_PROTID_ADAPTER);
  assign rxs_marked_nop = rxs_nop && rxs_stack;

  // ==========================================================================
  // Compares selected by the state the lanes ahead left
  // ==========================================================================
  // rxs_count_in holds one-hot the accepts ahead. rxs_gap_in holds one-hot
  // the distance D from L+1 back to E. Until a lane ahead is accepted or
  // repeats an explicit number, the first LEADS bits count the implicit
  // repeats ahead, and D is the registered distance less that count. After
  // that D is below the duplicate span, and the other bits give it as 0 to
  // LEADS-1 or as LEADS and more. The lane ahead also hands on whether an
  // implicit flit here would be accepted (rxs_ihit_in) or repeated
  // (rxs_inear_in), both 0 while KNOWN is 0, so that D is decoded off the
  // chain.
  wire rxs_seq_hit;
  wire rxs_seq_near;

  assign rxs_seq_hit  = |(rxs_count_in & rxs_seq_hits);
  assign rxs_seq_near = |(rxs_count_in & rxs_seq_nears);

  // ==========================================================================
  // PDS candidate
  // ==========================================================================
  // With retry on, two of the four PDS conditions make a PDS, the fourth
  // taken against E after the flits ahead of this one. With retry off every
  // candidate is a PDS.
  wire [2:0] rxs_pds_hits;
  wire       rxs_pds_seq;
  wire       rxs_pds;
  wire       rxs_cand_bad;

  // Condition 4 comes last from the lane chain, so it only completes a pair
  assign rxs_pds_seq = (rxs_cmd == BKD_CMD_PDS) && rxs_seq_hit;
  assign rxs_pds_hits = {rxs_b0[BKD_HB0_PDS], rxs_b1[BKD_HB1_PDSMK_HI], rxs_b1[BKD_HB1_PDSMK_LO]};
  assign rxs_pds = rxs_valid && rxs_cand &&
                   (!rxs_retry || (rxs_pds_hits[0] && rxs_pds_hits[1]) ||
                    (rxs_pds_hits[2] && (|rxs_pds_hits[1:0])) || (rxs_pds_seq && (|rxs_pds_hits)));
  assign rxs_cand_bad = rxs_valid && rxs_cand && !rxs_pds;
  assign rxs_pds_drop = rxs_pds;

  // ==========================================================================
  // Flit classes
  // ==========================================================================
  wire rxs_payload;
  wire rxs_in_seq;
  wire rxs_stack_ok;
  wire rxs_session_ok;
  wire rxs_keep;
  wire rxs_room;
  wire rxs_repeat;

  assign rxs_crc_good = rxs_valid && !rxs_cand && rxs_crc_ok;
  assign rxs_crc_bad = (rxs_valid && !rxs_cand && !rxs_crc_ok) || rxs_cand_bad;
  assign rxs_payload = rxs_crc_good && !rxs_nop;
  assign rxs_carries_ack = rxs_crc_good && rxs_retry &&
                           ((rxs_cmd == BKD_CMD_ACK) || (rxs_cmd == BKD_CMD_NAK));

  // An explicit flit is judged by its own number, an implicit one by L+1
  assign rxs_explicit = (rxs_cmd == BKD_CMD_EXPLICIT);

  assign rxs_in_seq = rxs_payload && (rxs_explicit ? rxs_seq_hit : (rxs_carries_ack && rxs_ihit_in));
  assign rxs_dup = rxs_payload && (rxs_explicit ? rxs_seq_near : (rxs_carries_ack && rxs_inear_in));
  assign rxs_stray = rxs_payload && !rxs_in_seq && !rxs_dup;

  // Flits of a stack that is not kept, or not built, are acknowledged and
  // dropped. Any payload flit for a kept stack without room counts as lost,
  // whatever its number. With retry off a flit of an earlier session of its
  // stack is dropped the same way, with no error.
  assign rxs_stack_ok = !rxs_stack || (STACKS > 1);
  assign rxs_session_ok = rxs_retry || (rxs_b1[BKD_HB1_SESSION] == rxs_session_pair[rxs_stack]);
  assign rxs_keep = rxs_stack_ok && rxs_keep_pair[rxs_stack] && rxs_session_ok;
  assign rxs_room = rxs_room_pair[rxs_stack];

  assign rxs_overflow = rxs_payload && rxs_keep && !rxs_room;
  assign rxs_accept = rxs_in_seq && !rxs_overflow;
  assign rxs_repeat = rxs_dup && !rxs_overflow;
  assign rxs_deliver = rxs_keep && !rxs_overflow && (rxs_retry ? rxs_in_seq : rxs_payload);
  assign rxs_lose = rxs_retry && (rxs_crc_bad || rxs_overflow || rxs_stray);

  // ==========================================================================
  // State after this flit
  // ==========================================================================
  // The outcome is worked out for every state ahead from the header alone,
  // and the state only selects it, to keep the path from lane to lane short.
  wire                rxs_gate;
  wire    [STEPS-1:0] rxs_count_step;
  wire    [STEPS-1:0] rxs_count_repeat;
  wire                rxs_implicit_step;
  integer             count;
  integer             gap;

  assign rxs_gate          = rxs_retry && rxs_payload && !rxs_overflow;
  assign rxs_gate_explicit = rxs_gate && rxs_explicit;
  assign rxs_gate_implicit = rxs_gate && !rxs_explicit && rxs_carries_ack;

  assign rxs_count_step    = {STEPS{rxs_gate_explicit}} & rxs_count_in & rxs_seq_hits;
  assign rxs_count_repeat  = {STEPS{rxs_gate_explicit}} & rxs_count_in & rxs_seq_nears;
  assign rxs_take_explicit = |(rxs_count_step | rxs_count_repeat);
  assign rxs_take_implicit = rxs_gate_implicit && (rxs_ihit_in || rxs_inear_in);
  assign rxs_step          = |rxs_count_step || rxs_implicit_step;

  // An accept leaves D at 0. A repeated explicit flit sets D to its
  // distance behind E less one, and a repeated implicit one lowers D by one.
  // D never falls from LEADS or more to 0 within a group.
  //
  // The words below are one-hot, so each output bit is an AND-OR of the
  // input bits with terms known from the header alone, and the lane class
  // only selects among them. A lane that takes nothing leaves KNOWN at 0, so
  // its D is never read and is not kept.
  reg  [ GAPS-1:0] rxs_gap_explicit;
  reg  [ GAPS-1:0] rxs_gap_implicit;
  reg  [STEPS-1:0] rxs_hit_after;
  reg  [STEPS-1:0] rxs_near_after;
  reg  [ GAPS-1:0] rxs_hit_down;
  reg  [ GAPS-1:0] rxs_near_down;
  wire [STEPS-1:0] rxs_advance;

  always @(*) begin
    rxs_gap_explicit = {GAPS{1'b0}};
    rxs_hit_after    = {STEPS{1'b0}};
    rxs_near_after   = {STEPS{1'b0}};
    for (count = 0; count < STEPS; count = count + 1) begin
      if (rxs_seq_hits[count]) begin
        rxs_gap_explicit      = rxs_gap_explicit | ({GAPS{rxs_count_in[count]}} & GAP_ZERO);
        rxs_hit_after[count]  = rxs_next_hits[LEADS];
        rxs_near_after[count] = rxs_next_nears[LEADS];
      end else if (rxs_seq_nears[count]) begin
        rxs_gap_explicit[GAPS-1:LEADS] = rxs_gap_explicit[GAPS-1:LEADS] |
            ({SMALLS{rxs_count_in[count]}} & rxs_seq_gaps[SMALLS*count+:SMALLS]);
        rxs_hit_after[count] = |(rxs_seq_gaps[SMALLS*count+:SMALLS] & rxs_next_hits[GAPS-1:LEADS]);
        rxs_near_after[count] =
            |(rxs_seq_gaps[SMALLS*count+:SMALLS] & rxs_next_nears[GAPS-1:LEADS]);
      end
    end

    // D after an implicit repeat, and the compares that hold there
    rxs_gap_implicit = {GAPS{1'b0}};
    rxs_hit_down     = {GAPS{1'b0}};
    rxs_near_down    = {GAPS{1'b0}};
    for (gap = 0; gap < GAPS; gap = gap + 1) begin
      if (rxs_next_hits[gap]) begin
        rxs_gap_implicit = rxs_gap_implicit | ({GAPS{rxs_gap_in[gap]}} & GAP_ZERO);
      end else if (gap < LEADS - 1) begin
        rxs_gap_implicit[gap+1] = rxs_gap_implicit[gap+1] | rxs_gap_in[gap];
        rxs_hit_down[gap]       = rxs_next_hits[gap+1];
        rxs_near_down[gap]      = rxs_next_nears[gap+1];
      end else if ((gap > LEADS) && (gap < GAPS - 1)) begin
        rxs_gap_implicit[gap-1] = rxs_gap_implicit[gap-1] | rxs_gap_in[gap];
        rxs_hit_down[gap]       = rxs_next_hits[gap-1];
        rxs_near_down[gap]      = rxs_next_nears[gap-1];
      end else if (gap == GAPS - 1) begin
        rxs_gap_implicit[gap] = rxs_gap_implicit[gap] | rxs_gap_in[gap];
        rxs_hit_down[gap]     = rxs_next_hits[gap];
        rxs_near_down[gap]    = rxs_next_nears[gap];
      end
    end
  end

  assign rxs_implicit_step = rxs_gate_implicit && rxs_ihit_in;
  assign rxs_advance = ({STEPS{rxs_gate_explicit}} & rxs_seq_hits) | {STEPS{rxs_implicit_step}};
  assign rxs_count_out = (rxs_count_in & ~rxs_advance) |
                         {rxs_count_in[STEPS-2:0] & rxs_advance[STEPS-2:0], 1'b0};
  assign rxs_source_out = rxs_take_explicit ? SOURCE_HERE : rxs_source_in;
  assign rxs_since_out = rxs_take_explicit ? SINCE_ZERO :
                         rxs_take_implicit ? {rxs_since_in[STEPS-2:0], 1'b0} : rxs_since_in;
  assign rxs_gap_out = rxs_gate_explicit ? rxs_gap_explicit :
                       rxs_gate_implicit ? rxs_gap_implicit : rxs_gap_in;

  // KNOWN falls at a candidate and, with retry on, at any flit that is lost
  // whatever its number
  assign rxs_clear = (rxs_valid && rxs_cand) ||
                     (rxs_retry && ((rxs_valid && !rxs_crc_ok) || rxs_overflow ||
                                    (rxs_payload && !rxs_explicit && !rxs_carries_ack)));
  assign rxs_known_out = rxs_gate_explicit ? rxs_take_explicit :
                         rxs_gate_implicit ? rxs_take_implicit : (rxs_known_in && !rxs_clear);

  // Whether an implicit flit in the next lane would be accepted or repeated
  assign rxs_ihit_out = rxs_gate_explicit ? |(rxs_count_in & rxs_hit_after) :
                        !rxs_gate_implicit ? (rxs_ihit_in && !rxs_clear) :
                        rxs_ihit_in ? rxs_next_hits[LEADS] :
                        (rxs_inear_in && |(rxs_gap_in & rxs_hit_down));
  assign rxs_inear_out = rxs_gate_explicit ? |(rxs_count_in & rxs_near_after) :
                         !rxs_gate_implicit ? (rxs_inear_in && !rxs_clear) :
                         rxs_ihit_in ? rxs_next_nears[LEADS] :
                         (rxs_inear_in && |(rxs_gap_in & rxs_near_down));
  assign rxs_nak_out = rxs_step ? 1'b0 : rxs_lose ? 1'b1 : rxs_nak_in;
  assign rxs_ack_set = rxs_retry && (rxs_accept || rxs_repeat || (rxs_crc_good && rxs_marked_nop));

endmodule
