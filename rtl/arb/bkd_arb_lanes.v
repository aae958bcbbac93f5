// ============================================================================
// bkd_arb_lanes.v : Format 2 lane and flit slot selection of the arbiter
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
    txp_need_fill,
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
  // Blocks per lane: 1 for Format 2, 4 for the flit slots of the 512-byte
  // build in the 256-byte formats
  parameter integer LANE_BLOCKS = 1;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer BEAT_BITS = S * BKD_BLOCK_BITS;
  localparam integer N = S / LANE_BLOCKS;
  localparam integer SLOTS = (LANE_BLOCKS > 1) ? 1 : 0;
  localparam integer LANE_SHIFT = (LANE_BLOCKS == 4) ? 2 : 0;
  localparam integer IDX_W = 3;
  localparam integer CNT_W = (N >= 8) ? 4 : 3;
  localparam integer CREDIT_W = (S == 8) ? 4 : 3;
  localparam integer LEVEL_W = (S == 8) ? 6 : 5;
  localparam integer AHEAD_W = LEVEL_W + 2;
  localparam integer HOLD_W = 2;
  localparam [HOLD_W-1:0] ACK_HOLD = 2'd2;
  localparam [CNT_W-1:0] LANES = N[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};

  input wire lclk;
  input wire rst_n;
  input wire lane_mode;
  input wire cfg_run;
  input wire [1:0] cfg_stack_en;
  input wire [1:0] cfg_throttle;
  input wire [STACKS-1:0] lsm_tx_en;
  input wire [5*STACKS-1:0] txq_count;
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
  input wire [CREDIT_W-1:0] txp_credit;
  input wire txp_need_fill;
  input wire txp_pause_req;
  input wire [LEVEL_W-1:0] txp_level;
  output wire lane_send;
  output reg [S-1:0] lane_mask;
  output wire [BEAT_BITS-1:0] lane_data;
  output reg [2*S-1:0] lane_kind;
  output reg [S-1:0] lane_stack;
  output reg [2*S-1:0] lane_protid;
  output reg [8*S-1:0] lane_seq;
  output reg [S-1:0] lane_explicit;
  output reg [S-1:0] lane_hs;
  output wire lane_pds;
  output wire [7:0] lane_pds_seq;
  output wire lane_restart;
  output wire [4*STACKS-1:0] lane_pop;
  output wire lane_rp_take;

  // Eight lanes are summed as a tree
  function automatic [CNT_W-1:0] ones;
    input [N-1:0] bits;
    reg     [CNT_W-1:0] sums     [0:N-1];
    integer             position;
    integer             span;
    begin
      if (N == 8) begin
        for (position = 0; position < N; position = position + 1) begin
          sums[position] = {{(CNT_W - 1) {1'b0}}, bits[position]};
        end
        for (span = 1; span < N; span = span * 2) begin
          for (position = 0; position + span < N; position = position + 2 * span) begin
            sums[position] = sums[position] + sums[position+span];
          end
        end
        ones = sums[0];
      end else begin
        ones = CNT_ZERO;
        for (position = 0; position < N; position = position + 1) begin
          ones = ones + {{(CNT_W - 1) {1'b0}}, bits[position]};
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Lanes of the replay source
  // --------------------------------------------------------------------------
  // A flit slot takes the fields of its first block
  wire [  N-1:0] rp_lanes;
  wire [  N-1:0] rp_stack_in;
  wire [2*N-1:0] rp_protid_in;
  wire [8*N-1:0] rp_seq_in;

  genvar lane;
  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_source
      localparam integer FIRST = lane * LANE_BLOCKS;
      assign rp_lanes[lane]          = rtx_rp_lanes[FIRST];
      assign rp_stack_in[lane]       = rtx_rp_stack[FIRST];
      assign rp_protid_in[2*lane+:2] = rtx_rp_protid[2*FIRST+:2];
      assign rp_seq_in[8*lane+:8]    = rtx_rp_seq[8*FIRST+:8];
    end
  endgenerate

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

  // Replay flits taken from bkd_retx but not yet sent
  wire [    IDX_W-1:0] lane_left_n_q;
  wire                 lane_left_any;
  wire                 lane_left_ctl;
  wire [BEAT_BITS-1:0] lane_left_data_view;
  wire [        N-1:0] lane_left_stack_view;
  wire [      2*N-1:0] lane_left_protid_view;
  wire [      8*N-1:0] lane_left_seq_view;

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------
  localparam [4:0] LANES_WIDE = N[4:0];
  wire [4:0] lane_credit_in = {{(5 - CREDIT_W) {1'b0}}, txp_credit} >> LANE_SHIFT;
  wire [CNT_W-1:0] lane_credit = (lane_credit_in > LANES_WIDE) ? LANES : lane_credit_in[CNT_W-1:0];
  // The packer asks for a pause in Format 2 only
  wire lane_open = lane_mode & cfg_run & (SLOTS != 0 || ~txp_pause_req);
  wire [CNT_W-1:0] lane_room = lane_open ? lane_credit : CNT_ZERO;
  wire [CNT_W-1:0] lane_rp_count = ones(rp_lanes);

  // The replay walk assumes that a replay source is there, and the mode is
  // chosen late, because rtx_replay comes from the replay decision of this
  // cycle. Only the last selection waits for it.
  wire [CNT_W-1:0] lane_src_n = lane_left_ctl ? {{(CNT_W - IDX_W) {1'b0}}, lane_left_n_q} :
      lane_rp_count;
  wire [BEAT_BITS-1:0] lane_src_data = lane_left_any ? lane_left_data_view : rtx_rp_data;
  wire [N-1:0] lane_src_stack = lane_left_ctl ? lane_left_stack_view : rp_stack_in;
  wire [2*N-1:0] lane_src_protid = lane_left_any ? lane_left_protid_view : rp_protid_in;
  wire [8*N-1:0] lane_src_seq = lane_left_any ? lane_left_seq_view : rp_seq_in;
  wire lane_src_first = ~lane_left_ctl & rtx_rp_first;

  wire [CNT_W-1:0] lane_queued[0:1];
  wire [1:0] lane_stack_ok;
  wire [4*N-1:0] lane_head_pid;

  genvar stack;
  generate
    for (stack = 0; stack < 2; stack = stack + 1) begin : g_queue
      if (stack < STACKS) begin : g_present
        wire [4:0] lane_count = txq_count[5*stack+:5] >> LANE_SHIFT;
        assign lane_stack_ok[stack] = cfg_stack_en[stack] & lsm_tx_en[stack];
        assign lane_queued[stack]   = (lane_count > LANES_WIDE) ? LANES : lane_count[CNT_W-1:0];
        for (lane = 0; lane < N; lane = lane + 1) begin : g_pid
          assign lane_head_pid[2*N*stack+2*lane+:2] = txq_protid[stack*2*S+2*lane*LANE_BLOCKS+:2];
        end
      end else begin : g_absent
        assign lane_stack_ok[stack]          = 1'b0;
        assign lane_queued[stack]            = CNT_ZERO;
        assign lane_head_pid[2*N*stack+:2*N] = {2 * N{1'b0}};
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
  // Counting a flit as one block keeps the estimate on the safe side. Flit
  // slots follow txp_need_fill instead.
  localparam integer LOW_BLOCKS = 3 * S;
  localparam [AHEAD_W-1:0] LOW_SIZED = LOW_BLOCKS[AHEAD_W-1:0];

  wire [CNT_W-1:0] lane_sent_a1;
  reg [CNT_W-1:0] lane_sent_f1_q;
  wire [AHEAD_W-1:0] lane_level = {2'b00, txp_level};
  wire [AHEAD_W-1:0] lane_behind = {{(AHEAD_W - CNT_W) {1'b0}}, lane_sent_a1} +
      {{(AHEAD_W - CNT_W) {1'b0}}, lane_sent_f1_q} + {{(AHEAD_W - 1) {1'b0}}, 1'b1};
  wire lane_low;
  wire lane_dry;

  // Without a beat of its own the stream is dry, and it is kept running by a
  // fill NOP while a replay is read, or closed when there is no credit
  generate
    if (N == 8) begin : g_level_bound
      // At 500 MHz the level, which arrives late, meets a bound made from
      // registers alone
      wire [AHEAD_W-1:0] lane_bound = LOW_SIZED - lane_behind;
      assign lane_low = (lane_behind < LOW_SIZED) & (lane_level < lane_bound);
      assign lane_dry = (lane_behind <= LOW_SIZED) & (lane_level <= lane_bound);
    end else begin : g_level_sum
      wire [AHEAD_W-1:0] lane_ahead = lane_level + lane_behind;
      assign lane_low = lane_ahead < LOW_SIZED;
      assign lane_dry = lane_ahead <= LOW_SIZED;
    end
  endgenerate

  // A 512-byte slot beat always fills its credit with NOP slots, because the
  // packer keeps 256-byte flits on the beat grid only with whole beats
  wire lane_short = (SLOTS == 0) ? lane_low : 1'b1;

  // --------------------------------------------------------------------------
  // Mode of the beat
  // --------------------------------------------------------------------------
  wire lane_hs_want = rtx_hs & (lane_hs_pend_q | rtx_hs_nop);
  wire lane_new_any = (lane_stack_ok[0] & (lane_queued[0] != CNT_ZERO)) |
      (lane_stack_ok[1] & (lane_queued[1] != CNT_ZERO));
  wire lane_ack_nop = ~rtx_hs & rxs_ack_pend & (lane_ack_hold_q == {HOLD_W{1'b0}});
  wire lane_fill_want = (SLOTS != 0) ? txp_need_fill : rtx_replay & lane_stream_q & lane_dry;

  wire lane_do_replay = lane_left_ctl | (rtx_replay & rtx_rp_valid & (lane_rp_count != CNT_ZERO));
  wire lane_do_hs = ~lane_do_replay & lane_hs_want;
  wire lane_do_new = ~lane_do_replay & ~lane_do_hs & ~rtx_replay & ~rtx_hs & rtx_room &
      lane_new_any;
  wire lane_do_ack = ~lane_do_replay & ~lane_do_hs & ~lane_do_new & lane_ack_nop;
  wire lane_do_fill = ~lane_do_replay & ~lane_do_hs & ~lane_do_new & ~lane_do_ack & lane_fill_want;
  wire lane_nop_one = (lane_do_hs | lane_do_ack | lane_do_fill) & (lane_room != CNT_ZERO);

  // --------------------------------------------------------------------------
  // Replay and stack walks
  // --------------------------------------------------------------------------
  wire [N-1:0] rp_mask;
  wire [2*N-1:0] rp_kind;
  wire [N-1:0] rp_stack;
  wire [N-1:0] rp_explicit;
  wire [IDX_W*N-1:0] rp_index;
  wire [CNT_W-1:0] rp_used;
  wire rp_last_vld;
  wire rp_last_stack;
  wire [N*N-1:0] rp_sel;
  wire [2*N*N-1:0] new_sel;
  wire [N-1:0] new_mask;
  wire [2*N-1:0] new_kind;
  wire [N-1:0] new_stack;
  wire [N-1:0] new_explicit;
  wire [IDX_W*N-1:0] new_index;
  wire [CNT_W*N-1:0] new_before;
  wire [CNT_W-1:0] new_taken_0;
  wire [CNT_W-1:0] new_taken_1;
  wire [CNT_W-1:0] new_total;
  wire new_last_vld;
  wire new_last_stack;
  wire new_rr_last;

  bkd_arb_walk #(
      .LANES(N),
      .CNT_W(CNT_W),
      .IDX_W(IDX_W)
  ) u_walk (
      .cfg_throttle   (cfg_throttle),
      .walk_room      (lane_room),
      .walk_last_vld  (lane_last_vld_q),
      .walk_last_stack(lane_last_stack_q),
      .walk_rr_last   (lane_rr_state),
      .walk_force_expl(lane_force_expl_q),
      .src_n          (lane_src_n),
      .src_stack      (lane_src_stack),
      .src_first      (lane_src_first),
      .stack_ok       (lane_stack_ok),
      .queued_0       (lane_queued[0]),
      .queued_1       (lane_queued[1]),
      .rp_mask        (rp_mask),
      .rp_kind        (rp_kind),
      .rp_stack       (rp_stack),
      .rp_explicit    (rp_explicit),
      .rp_index       (rp_index),
      .rp_used        (rp_used),
      .rp_last_vld    (rp_last_vld),
      .rp_last_stack  (rp_last_stack),
      .rp_sel         (rp_sel),
      .new_mask       (new_mask),
      .new_kind       (new_kind),
      .new_stack      (new_stack),
      .new_explicit   (new_explicit),
      .new_index      (new_index),
      .new_before     (new_before),
      .new_taken_0    (new_taken_0),
      .new_taken_1    (new_taken_1),
      .new_total      (new_total),
      .new_last_vld   (new_last_vld),
      .new_last_stack (new_last_stack),
      .new_rr_last    (new_rr_last),
      .new_sel        (new_sel)
  );

  // --------------------------------------------------------------------------
  // Lane fields
  // --------------------------------------------------------------------------
  wire    [  N-1:0] lane_nop_mask = {{(N - 1) {1'b0}}, lane_nop_one};
  reg     [  N-1:0] lane_core_mask;
  reg     [  N-1:0] lane_pad;
  reg     [  N-1:0] lane_mask_n;
  reg     [2*N-1:0] lane_kind_n;
  reg     [  N-1:0] lane_stack_n;
  reg     [  N-1:0] lane_explicit_n;
  reg     [  N-1:0] lane_hs_n;
  wire    [2*N-1:0] lane_protid_n;
  wire    [8*N-1:0] lane_seq_n;

  integer           pad_lane;

  always @(*) begin
    lane_core_mask = lane_do_replay ? rp_mask : lane_do_new ? new_mask : lane_nop_mask;
    for (pad_lane = 0; pad_lane < N; pad_lane = pad_lane + 1) begin
      lane_pad[pad_lane] = lane_short && lane_core_mask[0] &&
          (pad_lane[CNT_W-1:0] < lane_room) && !lane_core_mask[pad_lane];
    end
  end

  always @(*) begin
    lane_mask_n = lane_core_mask | lane_pad;
    lane_kind_n = lane_do_replay ? rp_kind : lane_do_new ? new_kind :
        {{(2 * N - 2) {1'b0}}, lane_nop_one ? BKD_KIND_NOP : BKD_KIND_NONE};
    for (pad_lane = 0; pad_lane < N; pad_lane = pad_lane + 1) begin
      if (lane_pad[pad_lane]) begin
        lane_kind_n[2*pad_lane+:2] = BKD_KIND_NOP;
      end
    end
    lane_stack_n    = lane_do_replay ? rp_stack : lane_do_new ? new_stack : {N{1'b0}};
    lane_explicit_n = lane_do_replay ? rp_explicit : lane_do_new ? new_explicit : {N{1'b0}};
    lane_hs_n       = lane_do_hs ? lane_nop_mask : {N{1'b0}};
  end

  wire lane_counted = lane_mode & cfg_run;

  // Eight lanes are counted after the register that holds them
  generate
    if (N == 8) begin : g_sent_mask
      reg [N-1:0] lane_mask_a1_q;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          lane_mask_a1_q <= {N{1'b0}};
        end else begin
          lane_mask_a1_q <= lane_counted ? lane_mask_n : {N{1'b0}};
        end
      end

      assign lane_sent_a1 = ones(lane_mask_a1_q);
    end else begin : g_sent_count
      reg [CNT_W-1:0] lane_sent_a1_q;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          lane_sent_a1_q <= CNT_ZERO;
        end else begin
          lane_sent_a1_q <= lane_counted ? ones(lane_mask_n) : CNT_ZERO;
        end
      end

      assign lane_sent_a1 = lane_sent_a1_q;
    end
  endgenerate

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sent_f1_q <= CNT_ZERO;
    end else begin
      lane_sent_f1_q <= lane_sent_a1;
    end
  end

  wire lane_any = lane_core_mask[0];
  wire lane_last_vld = (lane_pad != {N{1'b0}}) ? 1'b0 :
      lane_do_replay ? rp_last_vld : lane_do_new ? new_last_vld : ~lane_nop_one & lane_last_vld_q;
  wire lane_last_stack = lane_do_replay ? rp_last_stack : lane_do_new ? new_last_stack :
      lane_last_stack_q;
  wire lane_payload_seen = (lane_do_replay & (rp_used != CNT_ZERO)) |
      (lane_do_new & (new_total != CNT_ZERO));

  bkd_arb_fields #(
      .RDI_BYTES  (RDI_BYTES),
      .STACKS     (STACKS),
      .LANE_BLOCKS(LANE_BLOCKS)
  ) u_fields (
      .do_replay   (lane_do_replay),
      .do_new      (lane_do_new),
      .rp_kind     (rp_kind),
      .rp_index    (rp_index),
      .rp_sel      (rp_sel),
      .new_kind    (new_kind),
      .new_stack   (new_stack),
      .new_index   (new_index),
      .new_before  (new_before),
      .new_sel     (new_sel),
      .src_data    (lane_src_data),
      .src_protid  (lane_src_protid),
      .src_seq     (lane_src_seq),
      .txq_data    (txq_data),
      .head_pid    (lane_head_pid),
      .rtx_next_seq(rtx_next_seq),
      .field_data  (lane_data),
      .field_protid(lane_protid_n),
      .field_seq   (lane_seq_n)
  );

  // Each block of a flit slot carries the fields of its slot
  integer block;

  always @(*) begin
    for (block = 0; block < S; block = block + 1) begin
      lane_mask[block]        = lane_mask_n[block/LANE_BLOCKS];
      lane_kind[2*block+:2]   = lane_kind_n[2*(block/LANE_BLOCKS)+:2];
      lane_stack[block]       = lane_stack_n[block/LANE_BLOCKS];
      lane_protid[2*block+:2] = lane_protid_n[2*(block/LANE_BLOCKS)+:2];
      lane_seq[8*block+:8]    = lane_seq_n[8*(block/LANE_BLOCKS)+:8];
      lane_explicit[block]    = lane_explicit_n[block/LANE_BLOCKS];
      lane_hs[block]          = lane_hs_n[block/LANE_BLOCKS];
    end
  end

  // --------------------------------------------------------------------------
  // Stream control
  // --------------------------------------------------------------------------
  // A cycle with credit and nothing to send closes a running stream with a
  // PDS, and so does a pause request. The PDS carries the next new number.
  // The packer withholds credit while closed streams owe more than one fill,
  // so a dry stream is closed without credit too, like on a pause request.
  // While a replay is pending or read, the restart closes the stream instead.
  // Flit slots have no PDS and no restart.
  wire lane_credit_cycle = lane_mode & cfg_run & (txp_credit != {CREDIT_W{1'b0}});
  assign lane_pds = (SLOTS == 0) & lane_mode & cfg_run & lane_stream_q & ~lane_any &
      ((lane_credit_cycle & ~rtx_replay) | txp_pause_req | lane_dry);
  assign lane_pds_seq = rtx_next_seq;
  assign lane_send = lane_any | lane_pds;

  assign lane_rp_take = lane_do_replay & ~lane_left_ctl & (rp_used != CNT_ZERO);
  assign lane_restart = (SLOTS == 0) & lane_rp_take & lane_src_first;

  wire [CNT_W-1:0] new_taken[0:1];
  assign new_taken[0] = new_taken_0;
  assign new_taken[1] = new_taken_1;

  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_pop
      wire [3:0] lane_taken = {{(4 - CNT_W) {1'b0}}, new_taken[stack]};
      assign lane_pop[4*stack+:4] = lane_do_new ? (lane_taken << LANE_SHIFT) : 4'd0;
    end
  endgenerate

  // Held flits. A beat is copied in every cycle that holds none, so the copy
  // waits for nothing late, and only the count and base follow the walk.
  wire             lane_left_load = lane_do_replay & (rp_used != CNT_ZERO);
  wire [CNT_W-1:0] lane_left_next = lane_src_n - rp_used;

  // Flit slots read the fields of the first block of each slot only, and a
  // beat always leaves fewer flits than it held
  wire             lane_unused_fields;
  assign lane_unused_fields = ^{txq_protid, rtx_rp_protid, rtx_rp_seq, lane_left_next};

  bkd_arb_held #(
      .RDI_BYTES  (RDI_BYTES),
      .LANE_BLOCKS(LANE_BLOCKS)
  ) u_held (
      .lclk       (lclk),
      .rst_n      (rst_n),
      .held_clear (~cfg_run | ~lane_mode),
      .held_load  (lane_left_load),
      .held_next  (lane_left_next[IDX_W-1:0]),
      .held_used  (rp_used[IDX_W-1:0]),
      .beat_data  (rtx_rp_data),
      .beat_stack (rp_stack_in),
      .beat_protid(rp_protid_in),
      .beat_seq   (rp_seq_in),
      .held_n     (lane_left_n_q),
      .held_any   (lane_left_any),
      .held_ctl   (lane_left_ctl),
      .view_data  (lane_left_data_view),
      .view_stack (lane_left_stack_view),
      .view_protid(lane_left_protid_view),
      .view_seq   (lane_left_seq_view)
  );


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
      wire lane_unused_rr;
      assign lane_unused_rr = new_rr_last;
      assign lane_rr_state  = 1'b0;
    end
  endgenerate

endmodule
