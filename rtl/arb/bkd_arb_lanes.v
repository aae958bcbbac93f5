// ============================================================================
// bkd_arb_lanes.v : Format 2 lane selection of the arbiter
// ============================================================================

module bkd_arb_lanes (
    lclk,
    rst_n,
    lane_mode,
    cfg_run,
    cfg_stack_en,
    cfg_throttle,
    lsm_tx_en,
    txq_count,
    txq_data,
    txq_protid,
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
    rtx_rp_first,
    rxs_ack_pend,
    txp_credit,
    txp_pause_req,
    txp_level,
    lane_send,
    lane_mask,
    lane_data,
    lane_kind,
    lane_stack,
    lane_protid,
    lane_seq,
    lane_explicit,
    lane_hs,
    lane_pds,
    lane_pds_seq,
    lane_restart,
    lane_pop,
    lane_rp_take
);

  parameter integer RDI_BYTES = 256;
  parameter integer STACKS = 2;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer BEAT_BITS = S * BKD_BLOCK_BITS;
  localparam integer IDX_W = 3;
  localparam integer HOLD_W = 2;
  localparam [HOLD_W-1:0] ACK_HOLD = 2'd2;
  localparam [2:0] LANES = S[2:0];

  input wire lclk;
  input wire rst_n;
  input wire lane_mode;
  input wire cfg_run;
  input wire [1:0] cfg_stack_en;
  input wire [1:0] cfg_throttle;
  input wire [STACKS-1:0] lsm_tx_en;
  input wire [4*STACKS-1:0] txq_count;
  input wire [STACKS*BEAT_BITS-1:0] txq_data;
  input wire [STACKS*2*S-1:0] txq_protid;
  input wire [7:0] rtx_next_seq;
  input wire rtx_room;
  input wire rtx_replay;
  input wire rtx_hs;
  input wire rtx_hs_nop;
  input wire rtx_rp_valid;
  input wire [S-1:0] rtx_rp_lanes;
  input wire [BEAT_BITS-1:0] rtx_rp_data;
  input wire [S-1:0] rtx_rp_stack;
  input wire [2*S-1:0] rtx_rp_protid;
  input wire [8*S-1:0] rtx_rp_seq;
  input wire rtx_rp_first;
  input wire rxs_ack_pend;
  input wire [2:0] txp_credit;
  input wire txp_pause_req;
  input wire [4:0] txp_level;
  output wire lane_send;
  output reg [S-1:0] lane_mask;
  output wire [BEAT_BITS-1:0] lane_data;
  output reg [2*S-1:0] lane_kind;
  output reg [S-1:0] lane_stack;
  output wire [2*S-1:0] lane_protid;
  output wire [8*S-1:0] lane_seq;
  output reg [S-1:0] lane_explicit;
  output reg [S-1:0] lane_hs;
  output wire lane_pds;
  output wire [7:0] lane_pds_seq;
  output wire lane_restart;
  output wire [3*STACKS-1:0] lane_pop;
  output wire lane_rp_take;

  // Number after base in the 1 to 255 cycle, 0 staying 0 (retry off)
  function automatic [7:0] seq_add;
    input [7:0] base;
    input [2:0] step;
    reg [8:0] sum;
    begin
      sum = {1'b0, base} + {6'd0, step};
      if (base == 8'd0) begin
        seq_add = 8'd0;
      end else if (sum > {1'b0, BKD_SEQ_LAST}) begin
        seq_add = sum[7:0] + 8'd1;
      end else begin
        seq_add = sum[7:0];
      end
    end
  endfunction

  // Block, number and identifier of a lane picked by index
  function automatic [BKD_BLOCK_BITS-1:0] block_at;
    input [S*BKD_BLOCK_BITS-1:0] blocks;
    input [IDX_W-1:0] index;
    integer position;
    begin
      block_at = {BKD_BLOCK_BITS{1'b0}};
      for (position = 0; position < S; position = position + 1) begin
        if (index == position[IDX_W-1:0]) begin
          block_at = blocks[position*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
        end
      end
    end
  endfunction

  function automatic [7:0] seq_at;
    input [8*S-1:0] seqs;
    input [IDX_W-1:0] index;
    integer position;
    begin
      seq_at = 8'd0;
      for (position = 0; position < S; position = position + 1) begin
        if (index == position[IDX_W-1:0]) begin
          seq_at = seqs[8*position+:8];
        end
      end
    end
  endfunction

  function automatic [1:0] pid_at;
    input [2*S-1:0] pids;
    input [IDX_W-1:0] index;
    integer position;
    begin
      pid_at = 2'b00;
      for (position = 0; position < S; position = position + 1) begin
        if (index == position[IDX_W-1:0]) begin
          pid_at = pids[2*position+:2];
        end
      end
    end
  endfunction

  // Bit of a lane vector at a lane index
  function automatic bit_at;
    input [S-1:0] bits;
    input [IDX_W-1:0] index;
    integer position;
    begin
      bit_at = 1'b0;
      for (position = 0; position < S; position = position + 1) begin
        if (index == position[IDX_W-1:0]) begin
          bit_at = bits[position];
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg                  lane_stream_q;
  reg                  lane_last_vld_q;
  reg                  lane_last_stack_q;
  wire                 lane_rr_state;
  reg                  lane_hs_pend_q;
  reg                  lane_force_expl_q;
  reg  [   HOLD_W-1:0] lane_ack_hold_q;

  // Replay flits taken from bkd_retx but not yet sent. They keep their lanes
  // in the taken beat, and the base is the lane of the oldest.
  reg  [    IDX_W-1:0] lane_left_n_q;
  reg  [    IDX_W-1:0] lane_left_base_q;
  reg  [BEAT_BITS-1:0] lane_left_data_q;
  reg  [        S-1:0] lane_left_stack_q;
  reg  [      2*S-1:0] lane_left_protid_q;
  reg  [      8*S-1:0] lane_left_seq_q;

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------
  wire [          2:0] lane_credit = (txp_credit > LANES) ? LANES : txp_credit;
  wire                 lane_open = lane_mode & cfg_run & ~txp_pause_req;
  wire [          2:0] lane_room = lane_open ? lane_credit : 3'd0;

  wire [          2:0] lane_rp_count;

  bkd_popcount #(
      .WIDTH(S)
  ) u_rp_count (
      .bits (rtx_rp_lanes),
      .count(lane_rp_count)
  );

  // The replay walk assumes that a replay source is there, and the mode is
  // chosen late, because rtx_replay comes from the replay decision of this
  // cycle. Only the last selection waits for it.
  wire                    lane_left_any = (lane_left_n_q != {IDX_W{1'b0}});
  wire    [          2:0] lane_src_n = lane_left_any ? lane_left_n_q : lane_rp_count;
  reg     [BEAT_BITS-1:0] lane_left_data_view;
  reg     [        S-1:0] lane_left_stack_view;
  reg     [      2*S-1:0] lane_left_protid_view;
  reg     [      8*S-1:0] lane_left_seq_view;

  integer                 view;
  reg     [    IDX_W-1:0] view_from;

  // The base is a register, so this shift is early
  always @(*) begin
    view_from             = {IDX_W{1'b0}};
    lane_left_data_view   = {BEAT_BITS{1'b0}};
    lane_left_stack_view  = {S{1'b0}};
    lane_left_protid_view = {2 * S{1'b0}};
    lane_left_seq_view    = {8 * S{1'b0}};
    for (view = 0; view < S; view = view + 1) begin
      view_from = lane_left_base_q + view[IDX_W-1:0];
      lane_left_data_view[view*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
          block_at(lane_left_data_q, view_from);
      lane_left_stack_view[view] = bit_at(lane_left_stack_q, view_from);
      lane_left_protid_view[2*view+:2] = pid_at(lane_left_protid_q, view_from);
      lane_left_seq_view[8*view+:8] = seq_at(lane_left_seq_q, view_from);
    end
  end

  wire [BEAT_BITS-1:0] lane_src_data = lane_left_any ? lane_left_data_view : rtx_rp_data;
  wire [S-1:0] lane_src_stack = lane_left_any ? lane_left_stack_view : rtx_rp_stack;
  wire [2*S-1:0] lane_src_protid = lane_left_any ? lane_left_protid_view : rtx_rp_protid;
  wire [8*S-1:0] lane_src_seq = lane_left_any ? lane_left_seq_view : rtx_rp_seq;
  wire lane_src_first = ~lane_left_any & rtx_rp_first;

  wire [2:0] lane_queued[0:1];
  wire [1:0] lane_stack_ok;

  genvar stack;
  generate
    for (stack = 0; stack < 2; stack = stack + 1) begin : g_queue
      if (stack < STACKS) begin : g_present
        wire [3:0] lane_count = txq_count[4*stack+:4];
        assign lane_stack_ok[stack] = cfg_stack_en[stack] & lsm_tx_en[stack];
        assign lane_queued[stack]   = (lane_count > {1'b0, LANES}) ? LANES : lane_count[2:0];
      end else begin : g_absent
        assign lane_stack_ok[stack] = 1'b0;
        assign lane_queued[stack]   = 3'd0;
      end
    end
  endgenerate

  // The single-stack build leaves the stack 1 enable unread
  wire lane_unused_enable;
  assign lane_unused_enable = cfg_stack_en[STACKS-1];

  // --------------------------------------------------------------------------
  // Fill level
  // --------------------------------------------------------------------------
  // The packer cannot present a partial beat, and a running stream may stop
  // only behind a PDS. When the packer's residue, the lanes on a1 and f1 and
  // one lane of this beat could fall short of the three beats that leave
  // before this beat arrives, the beat is filled to its credit with NOPs.
  // Counting a flit as one block keeps the estimate on the safe side.
  localparam integer LOW_BLOCKS = 3 * S;
  localparam [5:0] LOW_SIZED = LOW_BLOCKS[5:0];

  reg [2:0] lane_sent_a1_q;
  reg [2:0] lane_sent_f1_q;
  wire [5:0] lane_ahead = {1'b0, txp_level} + {3'b000, lane_sent_a1_q} +
      {3'b000, lane_sent_f1_q} + 6'd1;
  wire lane_short = lane_ahead < LOW_SIZED;

  // Without a beat of its own the stream is dry, and it is kept running by a
  // fill NOP while a replay is read, or closed when there is no credit
  wire lane_dry = lane_ahead <= LOW_SIZED;

  // --------------------------------------------------------------------------
  // Mode of the beat
  // --------------------------------------------------------------------------
  wire lane_hs_want = rtx_hs & (lane_hs_pend_q | rtx_hs_nop);
  wire lane_new_any = (lane_stack_ok[0] & (lane_queued[0] != 3'd0)) |
      (lane_stack_ok[1] & (lane_queued[1] != 3'd0));
  wire lane_ack_nop = ~rtx_hs & rxs_ack_pend & (lane_ack_hold_q == {HOLD_W{1'b0}});

  wire lane_do_replay = lane_left_any | (rtx_replay & rtx_rp_valid & (lane_rp_count != 3'd0));
  wire lane_do_hs = ~lane_do_replay & lane_hs_want;
  wire lane_do_new = ~lane_do_replay & ~lane_do_hs & ~rtx_replay & ~rtx_hs & rtx_room &
      lane_new_any;
  wire lane_do_ack = ~lane_do_replay & ~lane_do_hs & ~lane_do_new & lane_ack_nop;
  wire lane_do_fill = ~lane_do_replay & ~lane_do_hs & ~lane_do_new & ~lane_do_ack & rtx_replay &
      lane_stream_q & lane_dry;
  wire lane_nop_one = (lane_do_hs | lane_do_ack | lane_do_fill) & (lane_room != 3'd0);

  // --------------------------------------------------------------------------
  // Replay walk
  // --------------------------------------------------------------------------
  // Each lane takes the next flit of the source, or a NOP where the flit
  // would follow its own throttled stack. The walk stops when the credit or
  // the source runs out, so the lanes stay contiguous.
  reg [S-1:0] rp_mask;
  reg [2*S-1:0] rp_kind;
  reg [S-1:0] rp_stack;
  reg [S-1:0] rp_explicit;
  reg [IDX_W*S-1:0] rp_index;
  reg [2:0] rp_used;
  reg rp_last_vld;
  reg rp_last_stack;

  integer rp_walk;
  reg rp_src_stack;

  always @(*) begin
    rp_mask       = {S{1'b0}};
    rp_kind       = {2 * S{1'b0}};
    rp_stack      = {S{1'b0}};
    rp_explicit   = {S{1'b0}};
    rp_index      = {IDX_W * S{1'b0}};
    rp_used       = 3'd0;
    rp_last_vld   = lane_last_vld_q;
    rp_last_stack = lane_last_stack_q;
    rp_src_stack  = 1'b0;
    for (rp_walk = 0; rp_walk < S; rp_walk = rp_walk + 1) begin
      if ((rp_walk[2:0] < lane_room) && (rp_used < lane_src_n)) begin
        rp_src_stack     = bit_at(lane_src_stack, rp_used);
        rp_mask[rp_walk] = 1'b1;
        if (cfg_throttle[rp_src_stack] && rp_last_vld && (rp_last_stack == rp_src_stack)) begin
          rp_kind[2*rp_walk+:2] = BKD_KIND_NOP;
          rp_last_vld           = 1'b0;
        end else begin
          rp_kind[2*rp_walk+:2]          = BKD_KIND_REPLAY;
          rp_stack[rp_walk]              = rp_src_stack;
          rp_explicit[rp_walk]           = lane_src_first & (rp_used == 3'd0);
          rp_index[IDX_W*rp_walk+:IDX_W] = rp_used;
          rp_used                        = rp_used + 3'd1;
          rp_last_vld                    = 1'b1;
          rp_last_stack                  = rp_src_stack;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stack walk
  // --------------------------------------------------------------------------
  // Stack flits by round robin per flit, with a NOP where the only stack with
  // a flit waiting is throttled and was the last one sent.
  reg     [      S-1:0] new_mask;
  reg     [    2*S-1:0] new_kind;
  reg     [      S-1:0] new_stack;
  reg     [      S-1:0] new_explicit;
  reg     [IDX_W*S-1:0] new_index;
  reg     [        2:0] new_before     [0:S-1];
  reg     [        2:0] new_taken      [  0:1];
  reg     [        2:0] new_total;
  reg                   new_last_vld;
  reg                   new_last_stack;
  reg                   new_rr_last;

  integer               new_walk;
  reg     [        1:0] new_have;
  reg     [        1:0] new_block;
  reg     [        1:0] new_elig;
  reg                   new_pick;

  always @(*) begin
    new_mask       = {S{1'b0}};
    new_kind       = {2 * S{1'b0}};
    new_stack      = {S{1'b0}};
    new_explicit   = {S{1'b0}};
    new_index      = {IDX_W * S{1'b0}};
    new_taken[0]   = 3'd0;
    new_taken[1]   = 3'd0;
    new_total      = 3'd0;
    new_last_vld   = lane_last_vld_q;
    new_last_stack = lane_last_stack_q;
    new_rr_last    = lane_rr_state;
    new_have       = 2'b00;
    new_block      = 2'b00;
    new_elig       = 2'b00;
    new_pick       = 1'b0;
    for (new_walk = 0; new_walk < S; new_walk = new_walk + 1) begin
      new_before[new_walk] = new_total;
      new_have[0]          = lane_stack_ok[0] & (new_taken[0] < lane_queued[0]);
      new_have[1]          = lane_stack_ok[1] & (new_taken[1] < lane_queued[1]);
      new_block[0]         = cfg_throttle[0] & new_last_vld & ~new_last_stack;
      new_block[1]         = cfg_throttle[1] & new_last_vld & new_last_stack;
      new_elig             = new_have & ~new_block;
      new_pick             = (new_elig == 2'b11) ? ~new_rr_last : new_elig[1];
      if ((new_walk[2:0] < lane_room) && (new_have != 2'b00)) begin
        new_mask[new_walk] = 1'b1;
        if (new_elig == 2'b00) begin
          new_kind[2*new_walk+:2] = BKD_KIND_NOP;
          new_last_vld            = 1'b0;
        end else begin
          new_kind[2*new_walk+:2]          = BKD_KIND_NEW;
          new_stack[new_walk]              = new_pick;
          new_explicit[new_walk]           = lane_force_expl_q & (new_total == 3'd0);
          new_index[IDX_W*new_walk+:IDX_W] = new_taken[new_pick];
          new_taken[new_pick]              = new_taken[new_pick] + 3'd1;
          new_total                        = new_total + 3'd1;
          new_last_vld                     = 1'b1;
          new_last_stack                   = new_pick;
          new_rr_last                      = new_pick;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane fields
  // --------------------------------------------------------------------------
  wire    [S-1:0] lane_nop_mask = {{(S - 1) {1'b0}}, lane_nop_one};
  reg     [S-1:0] lane_core_mask;
  reg     [S-1:0] lane_pad;

  wire    [  2:0] lane_sent_count;

  integer         pad_lane;

  always @(*) begin
    lane_core_mask = lane_do_replay ? rp_mask : lane_do_new ? new_mask : lane_nop_mask;
    for (pad_lane = 0; pad_lane < S; pad_lane = pad_lane + 1) begin
      lane_pad[pad_lane] = lane_short && lane_core_mask[0] && (pad_lane[2:0] < lane_room) &&
          !lane_core_mask[pad_lane];
    end
  end

  always @(*) begin
    lane_mask = lane_core_mask | lane_pad;
    lane_kind     = lane_do_replay ? rp_kind : lane_do_new ? new_kind :
        {{(2 * S - 2) {1'b0}}, lane_nop_one ? BKD_KIND_NOP : BKD_KIND_NONE};
    for (pad_lane = 0; pad_lane < S; pad_lane = pad_lane + 1) begin
      if (lane_pad[pad_lane]) begin
        lane_kind[2*pad_lane+:2] = BKD_KIND_NOP;
      end
    end
    lane_stack    = lane_do_replay ? rp_stack : lane_do_new ? new_stack : {S{1'b0}};
    lane_explicit = lane_do_replay ? rp_explicit : lane_do_new ? new_explicit : {S{1'b0}};
    lane_hs       = lane_do_hs ? lane_nop_mask : {S{1'b0}};
  end

  bkd_popcount #(
      .WIDTH(S)
  ) u_sent_count (
      .bits (lane_mask),
      .count(lane_sent_count)
  );

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sent_a1_q <= 3'd0;
      lane_sent_f1_q <= 3'd0;
    end else begin
      lane_sent_a1_q <= (lane_mode && cfg_run) ? lane_sent_count : 3'd0;
      lane_sent_f1_q <= lane_sent_a1_q;
    end
  end

  wire lane_any = lane_core_mask[0];
  wire lane_last_vld = (lane_pad != {S{1'b0}}) ? 1'b0 :
      lane_do_replay ? rp_last_vld : lane_do_new ? new_last_vld : ~lane_nop_one & lane_last_vld_q;
  wire lane_last_stack = lane_do_replay ? rp_last_stack : lane_do_new ? new_last_stack :
      lane_last_stack_q;
  wire lane_payload_seen = (lane_do_replay & (rp_used != 3'd0)) |
      (lane_do_new & (new_total != 3'd0));

  genvar lane;
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_field
      wire [IDX_W-1:0] rp_at = rp_index[IDX_W*lane+:IDX_W];
      wire [IDX_W-1:0] new_at = new_index[IDX_W*lane+:IDX_W];
      wire rp_is_replay = lane_do_replay & (rp_kind[2*lane+:2] == BKD_KIND_REPLAY);
      wire new_is_new = lane_do_new & (new_kind[2*lane+:2] == BKD_KIND_NEW);
      // Stack 1 is read through a constant index, so the single-stack build
      // never indexes past its one queue
      wire new_hi = (STACKS == 2) & new_stack[lane];
      wire [BEAT_BITS-1:0] new_beat = new_hi ? txq_data[(STACKS-1)*BEAT_BITS+:BEAT_BITS] :
          txq_data[0+:BEAT_BITS];
      wire [2*S-1:0] new_pids = new_hi ? txq_protid[(STACKS-1)*2*S+:2*S] : txq_protid[0+:2*S];

      assign lane_data[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
          ({BKD_BLOCK_BITS{rp_is_replay}} & block_at(
          lane_src_data, rp_at
      )) | ({BKD_BLOCK_BITS{new_is_new}} & block_at(
          new_beat, new_at
      ));
      assign lane_protid[2*lane+:2] = ({2{rp_is_replay}} & pid_at(
          lane_src_protid, rp_at
      )) | ({2{new_is_new}} & pid_at(
          new_pids, new_at
      ));
      assign lane_seq[8*lane+:8] = ({8{rp_is_replay}} & seq_at(
          lane_src_seq, rp_at
      )) | ({8{new_is_new}} & seq_add(
          rtx_next_seq, new_before[lane]
      ));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stream control
  // --------------------------------------------------------------------------
  // A cycle with credit and nothing to send closes a running stream with a
  // PDS, and so does a pause request. The PDS carries the next new number.
  // The packer withholds credit while closed streams owe more than one fill,
  // so a dry stream is closed without credit too, like on a pause request.
  // While a replay is pending or read, the restart closes the stream instead.
  wire lane_credit_cycle = lane_mode & cfg_run & (txp_credit != 3'd0);
  assign lane_pds = lane_mode & cfg_run & lane_stream_q & ~lane_any &
      ((lane_credit_cycle & ~rtx_replay) | txp_pause_req | lane_dry);
  assign lane_pds_seq = rtx_next_seq;
  assign lane_send = lane_any | lane_pds;

  assign lane_rp_take = lane_do_replay & ~lane_left_any & (rp_used != 3'd0);
  assign lane_restart = lane_rp_take & lane_src_first;

  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_pop
      assign lane_pop[3*stack+:3] = lane_do_new ? new_taken[stack] : 3'd0;
    end
  endgenerate

  // Held flits. A beat is copied in every cycle that holds none, so the copy
  // waits for nothing late, and only the count and base follow the walk.
  wire lane_left_load = lane_do_replay & (rp_used != 3'd0);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lane_left_n_q    <= {IDX_W{1'b0}};
      lane_left_base_q <= {IDX_W{1'b0}};
    end else if (!cfg_run || !lane_mode) begin
      lane_left_n_q    <= {IDX_W{1'b0}};
      lane_left_base_q <= {IDX_W{1'b0}};
    end else if (lane_left_load) begin
      lane_left_n_q    <= lane_src_n - rp_used;
      lane_left_base_q <= (lane_left_any ? lane_left_base_q : {IDX_W{1'b0}}) + rp_used;
    end
  end

  always @(posedge lclk) begin
    if (!lane_left_any) begin
      lane_left_data_q   <= rtx_rp_data;
      lane_left_stack_q  <= rtx_rp_stack;
      lane_left_protid_q <= rtx_rp_protid;
      lane_left_seq_q    <= rtx_rp_seq;
    end
  end

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lane_stream_q     <= 1'b0;
      lane_last_vld_q   <= 1'b0;
      lane_last_stack_q <= 1'b0;
      lane_hs_pend_q    <= 1'b0;
      lane_force_expl_q <= 1'b1;
      lane_ack_hold_q   <= {HOLD_W{1'b0}};
    end else if (!cfg_run || !lane_mode) begin
      lane_stream_q     <= 1'b0;
      lane_last_vld_q   <= 1'b0;
      lane_hs_pend_q    <= 1'b0;
      lane_force_expl_q <= 1'b1;
      lane_ack_hold_q   <= {HOLD_W{1'b0}};
    end else begin
      if (lane_any) begin
        lane_stream_q <= 1'b1;
      end else if (lane_pds) begin
        lane_stream_q <= 1'b0;
      end
      lane_last_vld_q   <= lane_last_vld;
      lane_last_stack_q <= lane_last_stack;
      if (!rtx_hs || (lane_do_hs && lane_any)) begin
        lane_hs_pend_q <= 1'b0;
      end else if (rtx_hs_nop) begin
        lane_hs_pend_q <= 1'b1;
      end
      if (lane_payload_seen) begin
        lane_force_expl_q <= 1'b0;
      end

      // rxs_ack_pend shows a sent Ack two cycles after the beat, so a NOP for
      // it waits that long
      if (lane_any) begin
        lane_ack_hold_q <= ACK_HOLD;
      end else if (lane_ack_hold_q != {HOLD_W{1'b0}}) begin
        lane_ack_hold_q <= lane_ack_hold_q - 1'b1;
      end
    end
  end

  // Round robin between the two stacks
  generate
    if (STACKS == 2) begin : g_rr
      reg lane_rr_last_q;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          lane_rr_last_q <= 1'b0;
        end else if (lane_do_new && lane_open) begin
          lane_rr_last_q <= new_rr_last;
        end
      end

      assign lane_rr_state = lane_rr_last_q;
    end else begin : g_single
      assign lane_rr_state = 1'b0;
    end
  endgenerate

endmodule
