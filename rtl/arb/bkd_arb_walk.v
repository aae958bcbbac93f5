// ============================================================================
// bkd_arb_walk.v : per-lane replay and stack walks of the arbiter
// ============================================================================

module bkd_arb_walk (
    cfg_throttle,
    walk_room,
    walk_last_vld,
    walk_last_stack,
    walk_rr_last,
    walk_force_expl,
    src_n,
    src_stack,
    src_first,
    stack_ok,
    queued_0,
    queued_1,
    rp_mask,
    rp_kind,
    rp_stack,
    rp_explicit,
    rp_index,
    rp_used,
    rp_last_vld,
    rp_last_stack,
    rp_sel,
    new_mask,
    new_kind,
    new_stack,
    new_explicit,
    new_index,
    new_before,
    new_taken_0,
    new_taken_1,
    new_total,
    new_last_vld,
    new_last_stack,
    new_rr_last,
    new_sel
);

  parameter integer LANES = 4;
  parameter integer CNT_W = 3;
  parameter integer IDX_W = 3;

  localparam [CNT_W-1:0] LANES_SIZED = LANES[CNT_W-1:0];

  `include "bkd_defs.vh"

  input wire [1:0] cfg_throttle;
  input wire [CNT_W-1:0] walk_room;
  input wire walk_last_vld;
  input wire walk_last_stack;
  input wire walk_rr_last;
  input wire walk_force_expl;
  input wire [CNT_W-1:0] src_n;
  input wire [LANES-1:0] src_stack;
  input wire src_first;
  input wire [1:0] stack_ok;
  input wire [CNT_W-1:0] queued_0;
  input wire [CNT_W-1:0] queued_1;
  output reg [LANES-1:0] rp_mask;
  output reg [2*LANES-1:0] rp_kind;
  output reg [LANES-1:0] rp_stack;
  output reg [LANES-1:0] rp_explicit;
  output reg [IDX_W*LANES-1:0] rp_index;
  output reg [CNT_W-1:0] rp_used;
  output reg rp_last_vld;
  output reg rp_last_stack;
  // Lane l takes source flit j where bit LANES*l+j is set
  output reg [LANES*LANES-1:0] rp_sel;
  output reg [LANES-1:0] new_mask;
  output reg [2*LANES-1:0] new_kind;
  output reg [LANES-1:0] new_stack;
  output reg [LANES-1:0] new_explicit;
  output reg [IDX_W*LANES-1:0] new_index;
  output reg [CNT_W*LANES-1:0] new_before;
  output reg [CNT_W-1:0] new_taken_0;
  output reg [CNT_W-1:0] new_taken_1;
  output reg [CNT_W-1:0] new_total;
  output reg new_last_vld;
  output reg new_last_stack;
  output reg new_rr_last;
  // Lane l takes block i of stack k where bit 2*LANES*l+LANES*k+i is set
  output reg [2*LANES*LANES-1:0] new_sel;

  // Bit of a lane vector at a lane index
  function automatic bit_at;
    input [LANES-1:0] bits;
    input [CNT_W-1:0] index;
    integer position;
    begin
      bit_at = 1'b0;
      for (position = 0; position < LANES; position = position + 1) begin
        if (index == position[CNT_W-1:0]) begin
          bit_at = bits[position];
        end
      end
    end
  endfunction

  // Set bits of a lane vector, summed as a tree
  function automatic [CNT_W-1:0] count_of;
    input [LANES-1:0] bits;
    reg     [CNT_W-1:0] sums     [0:LANES-1];
    integer             position;
    integer             span;
    begin
      for (position = 0; position < LANES; position = position + 1) begin
        sums[position] = {{(CNT_W - 1) {1'b0}}, bits[position]};
      end
      for (span = 1; span < LANES; span = span * 2) begin
        for (position = 0; position + span < LANES; position = position + 2 * span) begin
          sums[position] = sums[position] + sums[position+span];
        end
      end
      count_of = sums[0];
    end
  endfunction

  // Set bits of a vector that is set from bit 0 up, found from its last one
  function automatic [CNT_W-1:0] count_prefix;
    input [LANES-1:0] bits;
    integer position;
    begin
      count_prefix = {CNT_W{1'b0}};
      for (position = 0; position < LANES; position = position + 1) begin
        if (bits[position] && (position == LANES - 1 || !bits[(position+1)%LANES])) begin
          count_prefix = count_prefix | (position[CNT_W-1:0] + 1'b1);
        end
      end
    end
  endfunction

  generate
    if (LANES != 8) begin : g_serial
      // --------------------------------------------------------------------------
      // Replay walk
      // --------------------------------------------------------------------------
      // Each lane takes the next flit of the source, or a NOP where the flit
      // would follow its own throttled stack. The walk stops when the credit or
      // the source runs out, so the lanes stay contiguous.
      integer rp_walk;
      reg     rp_src_stack;

      always @(*) begin
        rp_mask       = {LANES{1'b0}};
        rp_kind       = {2 * LANES{1'b0}};
        rp_stack      = {LANES{1'b0}};
        rp_explicit   = {LANES{1'b0}};
        rp_index      = {IDX_W * LANES{1'b0}};
        rp_used       = {CNT_W{1'b0}};
        rp_last_vld   = walk_last_vld;
        rp_last_stack = walk_last_stack;
        rp_src_stack  = 1'b0;
        for (rp_walk = 0; rp_walk < LANES; rp_walk = rp_walk + 1) begin
          if ((rp_walk[CNT_W-1:0] < walk_room) && (rp_used < src_n)) begin
            rp_src_stack     = bit_at(src_stack, rp_used);
            rp_mask[rp_walk] = 1'b1;
            if (cfg_throttle[rp_src_stack] && rp_last_vld && (rp_last_stack == rp_src_stack)) begin
              rp_kind[2*rp_walk+:2] = BKD_KIND_NOP;
              rp_last_vld           = 1'b0;
            end else begin
              rp_kind[2*rp_walk+:2]          = BKD_KIND_REPLAY;
              rp_stack[rp_walk]              = rp_src_stack;
              rp_explicit[rp_walk]           = src_first & (rp_used == {CNT_W{1'b0}});
              rp_index[IDX_W*rp_walk+:IDX_W] = rp_used[IDX_W-1:0];
              rp_used                        = rp_used + 1'b1;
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
      integer       new_walk;
      reg     [1:0] new_have;
      reg     [1:0] new_block;
      reg     [1:0] new_elig;
      reg           new_pick;

      always @(*) begin
        new_mask       = {LANES{1'b0}};
        new_kind       = {2 * LANES{1'b0}};
        new_stack      = {LANES{1'b0}};
        new_explicit   = {LANES{1'b0}};
        new_index      = {IDX_W * LANES{1'b0}};
        new_before     = {CNT_W * LANES{1'b0}};
        new_taken_0    = {CNT_W{1'b0}};
        new_taken_1    = {CNT_W{1'b0}};
        new_total      = {CNT_W{1'b0}};
        new_last_vld   = walk_last_vld;
        new_last_stack = walk_last_stack;
        new_rr_last    = walk_rr_last;
        new_have       = 2'b00;
        new_block      = 2'b00;
        new_elig       = 2'b00;
        new_pick       = 1'b0;
        for (new_walk = 0; new_walk < LANES; new_walk = new_walk + 1) begin
          new_before[CNT_W*new_walk+:CNT_W] = new_total;
          new_have[0]                       = stack_ok[0] & (new_taken_0 < queued_0);
          new_have[1]                       = stack_ok[1] & (new_taken_1 < queued_1);
          new_block[0]                      = cfg_throttle[0] & new_last_vld & ~new_last_stack;
          new_block[1]                      = cfg_throttle[1] & new_last_vld & new_last_stack;
          new_elig                          = new_have & ~new_block;
          new_pick                          = (new_elig == 2'b11) ? ~new_rr_last : new_elig[1];
          if ((new_walk[CNT_W-1:0] < walk_room) && (new_have != 2'b00)) begin
            new_mask[new_walk] = 1'b1;
            if (new_elig == 2'b00) begin
              new_kind[2*new_walk+:2] = BKD_KIND_NOP;
              new_last_vld            = 1'b0;
            end else begin
              new_kind[2*new_walk+:2] = BKD_KIND_NEW;
              new_stack[new_walk]     = new_pick;
              new_explicit[new_walk]  = walk_force_expl & (new_total == {CNT_W{1'b0}});
              if (new_pick) begin
                new_index[IDX_W*new_walk+:IDX_W] = new_taken_1[IDX_W-1:0];
                new_taken_1                      = new_taken_1 + 1'b1;
              end else begin
                new_index[IDX_W*new_walk+:IDX_W] = new_taken_0[IDX_W-1:0];
                new_taken_0                      = new_taken_0 + 1'b1;
              end
              new_total      = new_total + 1'b1;
              new_last_vld   = 1'b1;
              new_last_stack = new_pick;
              new_rr_last    = new_pick;
            end
          end
        end
      end


      // One-hot source of each lane
      integer sel_lane;
      integer sel_from;

      always @(*) begin
        rp_sel  = {LANES * LANES{1'b0}};
        new_sel = {2 * LANES * LANES{1'b0}};
        for (sel_lane = 0; sel_lane < LANES; sel_lane = sel_lane + 1) begin
          for (sel_from = 0; sel_from < LANES; sel_from = sel_from + 1) begin
            rp_sel[LANES*sel_lane+sel_from] = (rp_kind[2*sel_lane+:2] == BKD_KIND_REPLAY) &&
                (rp_index[IDX_W*sel_lane+:IDX_W] == sel_from[IDX_W-1:0]);
            new_sel[2*LANES*sel_lane+sel_from] = (new_kind[2*sel_lane+:2] == BKD_KIND_NEW) &&
                !new_stack[sel_lane] && (new_index[IDX_W*sel_lane+:IDX_W] == sel_from[IDX_W-1:0]);
            new_sel[2*LANES*sel_lane+LANES+sel_from] =
                (new_kind[2*sel_lane+:2] == BKD_KIND_NEW) && new_stack[sel_lane] &&
                (new_index[IDX_W*sel_lane+:IDX_W] == sel_from[IDX_W-1:0]);
          end
        end
      end
    end else begin : g_prefix
      // --------------------------------------------------------------------------
      // Replay walk by prefix counts
      // --------------------------------------------------------------------------
      // Eight lanes are too many for a walk in one cycle at 500 MHz. A replayed
      // flit is preceded by a NOP exactly when it follows its own throttled
      // stack, which the source order alone decides, so the lane of each flit
      // is its index plus the NOPs up to it. The carried stack enters through
      // the first flit only. Counts are summed as trees.
      integer             flit;
      integer             lane_at;
      integer             level;
      integer             block_at_lane;
      reg     [LANES-1:0] rp_valid;
      reg     [LANES-1:0] rp_gap;
      reg     [LANES-1:0] rp_sent;
      reg     [LANES-1:0] rp_nop;
      reg     [  CNT_W:0] rp_gaps       [0:LANES-1];
      reg     [  CNT_W:0] rp_pos        [0:LANES-1];
      reg     [  CNT_W:0] rp_room_wide;
      reg     [LANES-1:0] rp_last_sent;

      always @(*) begin
        // The lanes bound the walk as the credit does
        rp_room_wide = (walk_room > LANES_SIZED) ? {1'b0, LANES_SIZED} : {1'b0, walk_room};
        for (flit = 0; flit < LANES; flit = flit + 1) begin
          rp_valid[flit] = (flit[CNT_W-1:0] < src_n);
          if (flit == 0) begin
            rp_gap[flit] = cfg_throttle[src_stack[0]] & walk_last_vld &
                (walk_last_stack == src_stack[0]);
          end else begin
            rp_gap[flit] = cfg_throttle[src_stack[flit]] & (src_stack[flit-1] == src_stack[flit]);
          end
          rp_gaps[flit] = {{CNT_W{1'b0}}, rp_gap[flit]};
        end

        // Prefix sums of the NOPs, doubling the span at each level
        for (level = 1; level < LANES; level = level * 2) begin
          for (flit = LANES - 1; flit >= level; flit = flit - 1) begin
            rp_gaps[flit] = rp_gaps[flit] + rp_gaps[flit-level];
          end
        end

        for (flit = 0; flit < LANES; flit = flit + 1) begin
          rp_pos[flit]  = flit[CNT_W:0] + rp_gaps[flit];
          rp_sent[flit] = rp_valid[flit] & (rp_pos[flit] < rp_room_wide);
          rp_nop[flit]  = rp_valid[flit] & rp_gap[flit] & (rp_pos[flit] <= rp_room_wide);
        end

        rp_mask     = {LANES{1'b0}};
        rp_kind     = {2 * LANES{1'b0}};
        rp_stack    = {LANES{1'b0}};
        rp_explicit = {LANES{1'b0}};
        rp_index    = {IDX_W * LANES{1'b0}};
        rp_sel      = {LANES * LANES{1'b0}};
        for (flit = 0; flit < LANES; flit = flit + 1) begin
          for (lane_at = 0; lane_at < LANES; lane_at = lane_at + 1) begin
            // The data select compares the NOPs ahead with a constant, and the
            // room check is its last gate
            rp_sel[LANES*lane_at+flit] = (lane_at >= flit) && rp_valid[flit] &&
                (rp_gaps[flit] == lane_at[CNT_W:0] - flit[CNT_W:0]) &&
                (lane_at[CNT_W:0] < rp_room_wide);
            if (rp_sel[LANES*lane_at+flit]) begin
              rp_mask[lane_at]               = 1'b1;
              rp_kind[2*lane_at+:2]          = BKD_KIND_REPLAY;
              rp_stack[lane_at]              = src_stack[flit];
              rp_explicit[lane_at]           = src_first & (flit == 0);
              rp_index[IDX_W*lane_at+:IDX_W] = flit[IDX_W-1:0];
            end
            if ((lane_at + 1 >= flit) && rp_valid[flit] && rp_gap[flit] &&
                (rp_gaps[flit] == lane_at[CNT_W:0] + 1'b1 - flit[CNT_W:0]) &&
                (lane_at[CNT_W:0] < rp_room_wide)) begin
              rp_mask[lane_at]      = 1'b1;
              rp_kind[2*lane_at+:2] = BKD_KIND_NOP;
            end
          end
          rp_last_sent[flit] = rp_sent[flit] & ((flit == LANES - 1) || !rp_sent[(flit+1)%LANES]);
        end

        // A NOP ends the walk when the flit behind it finds no lane
        rp_used = count_prefix(rp_sent);
        rp_last_vld = ((rp_nop & ~rp_sent) != {LANES{1'b0}}) ? 1'b0 : (rp_sent[0] | walk_last_vld);
        rp_last_stack = rp_sent[0] ? ((rp_last_sent & src_stack) != {LANES{1'b0}}) : walk_last_stack;
      end

      // --------------------------------------------------------------------------
      // Stack walk by lane
      // --------------------------------------------------------------------------
      // While both stacks hold flits they alternate from the first pick, so the
      // lanes hold a run of alternating flits followed by the flits of the
      // stack with more, which alternate with NOPs when that stack is
      // throttled. Each lane is decided by comparing its own number with a few
      // sums of the two queue counts. The first pick and the NOP ahead of a
      // lone stack's first flit are the only decisions that read the carried
      // state.
      localparam integer TOTAL_W = CNT_W + 1;

      reg  [TOTAL_W-1:0] new_count_0;
      reg  [TOTAL_W-1:0] new_count_1;
      reg  [TOTAL_W-1:0] new_least;
      reg  [TOTAL_W-1:0] new_most;
      reg  [TOTAL_W-1:0] new_run_least;
      reg  [TOTAL_W-1:0] new_all;
      reg  [TOTAL_W-1:0] new_half;
      reg                new_more_0;
      reg                new_more_1;
      reg                new_extra;
      reg  [TOTAL_W-1:0] new_lane_num;
      reg  [TOTAL_W-1:0] new_order;
      reg  [TOTAL_W-1:0] new_index_at;
      reg  [  LANES-1:0] new_lane_new;
      reg  [  LANES-1:0] new_lane_nop;
      reg  [  LANES-1:0] new_lane_stack;
      reg  [  LANES-1:0] new_later_new;
      reg  [  LANES-1:0] new_last_new;
      reg  [  LANES-1:0] new_last_lane;
      reg                new_both;
      reg                new_first;
      reg                new_rest_stack;
      reg                new_rest_gap;
      reg                new_nop_first;
      reg                new_lone_gap;
      reg                new_flit_late;
      reg                new_in_run;
      reg                new_rest_flit;
      reg                new_taken;
      reg  [        1:0] new_has;

      // A stack offers at most LANES blocks
      wire               new_unused_index;
      assign new_unused_index = ^new_index_at[TOTAL_W-1:IDX_W];

      always @(*) begin
        new_count_0 = stack_ok[0] ? {1'b0, queued_0} : {TOTAL_W{1'b0}};
        new_count_1 = stack_ok[1] ? {1'b0, queued_1} : {TOTAL_W{1'b0}};
        new_has     = {new_count_1 != {TOTAL_W{1'b0}}, new_count_0 != {TOTAL_W{1'b0}}};
        new_both    = (new_has == 2'b11);

        // First pick with both stacks holding flits
        if (cfg_throttle[0] && walk_last_vld && !walk_last_stack) begin
          new_first = 1'b1;
        end else if (cfg_throttle[1] && walk_last_vld && walk_last_stack) begin
          new_first = 1'b0;
        end else begin
          new_first = ~walk_rr_last;
        end

        // The run holds the smaller count from each stack, and one more of the
        // first pick when it has more. Its length is 2*least+extra.
        new_more_0 = (new_count_0 > new_count_1);
        new_more_1 = (new_count_1 > new_count_0);
        new_least = new_more_0 ? new_count_1 : new_count_0;
        new_most = new_more_0 ? new_count_0 : new_count_1;
        new_extra = new_both & (new_first ? new_more_1 : new_more_0);
        new_run_least = new_both ? new_least : {TOTAL_W{1'b0}};
        new_rest_stack = new_both ? (new_extra ? new_first : ~new_first) : new_has[1];
        new_rest_gap = cfg_throttle[new_rest_stack];
        new_lone_gap = ~new_both & new_rest_gap & walk_last_vld &
            (walk_last_stack == new_rest_stack);
        // Behind the run the rest follows its own stack, so a throttled rest
        // starts with a NOP, and so does a lone stack that was sent last. With
        // the rest throttled, a rest flit is late by one lane unless it leads.
        new_nop_first = new_both ? new_rest_gap : new_lone_gap;
        new_flit_late = ~new_nop_first;
        new_all = new_count_0 + new_count_1;

        new_mask = {LANES{1'b0}};
        new_kind = {2 * LANES{1'b0}};
        new_stack = {LANES{1'b0}};
        new_explicit = {LANES{1'b0}};
        new_index = {IDX_W * LANES{1'b0}};
        new_sel = {2 * LANES * LANES{1'b0}};
        new_before = {CNT_W * LANES{1'b0}};
        for (lane_at = 0; lane_at < LANES; lane_at = lane_at + 1) begin
          // Each comparison below sets a count against a number fixed by the
          // lane and two bits
          new_lane_num = lane_at[TOTAL_W-1:0];
          new_in_run = new_both & (new_extra ? (((new_lane_num + 1'b1) >> 1) <= new_least) :
              ((new_lane_num >> 1) < new_least));
          new_rest_flit = ~new_rest_gap | ((new_lane_num[0] ^ new_extra) == new_nop_first);
          new_half = (new_lane_num + {{(TOTAL_W - 1) {1'b0}}, new_extra} +
              {{(TOTAL_W - 1) {1'b0}}, new_flit_late}) >> 1;
          new_order = (new_in_run || !new_rest_gap) ? new_lane_num : new_run_least + new_half;
          new_taken = (new_lane_num < rp_room_wide) &
              (new_in_run | (new_rest_gap ? (new_half < new_most) : (new_lane_num < new_all)));
          new_lane_new[lane_at] = new_taken & (new_in_run | new_rest_flit);
          new_lane_nop[lane_at] = new_taken & ~new_in_run & ~new_rest_flit;
          new_lane_stack[lane_at] = new_in_run ? (new_lane_num[0] ^ new_first) : new_rest_stack;
          if (new_in_run) begin
            new_index_at = new_lane_num >> 1;
          end else if (new_rest_gap) begin
            new_index_at = new_half;
          end else begin
            new_index_at = new_lane_num - new_run_least;
          end
          if (new_taken) begin
            new_mask[lane_at]                = 1'b1;
            new_kind[2*lane_at+:2]           = new_lane_new[lane_at] ? BKD_KIND_NEW : BKD_KIND_NOP;
            new_before[CNT_W*lane_at+:CNT_W] = new_order[CNT_W-1:0];
          end
          if (new_lane_new[lane_at]) begin
            new_stack[lane_at]              = new_lane_stack[lane_at];
            new_explicit[lane_at]           = walk_force_expl & (new_order == {TOTAL_W{1'b0}});
            new_index[IDX_W*lane_at+:IDX_W] = new_index_at[IDX_W-1:0];
            for (block_at_lane = 0; block_at_lane < LANES; block_at_lane = block_at_lane + 1) begin
              if (new_index_at[IDX_W-1:0] == block_at_lane[IDX_W-1:0]) begin
                new_sel[2*LANES*lane_at+block_at_lane]       = ~new_lane_stack[lane_at];
                new_sel[2*LANES*lane_at+LANES+block_at_lane] = new_lane_stack[lane_at];
              end
            end
          end
        end

        new_total   = count_of(new_lane_new);
        new_taken_0 = count_of(new_lane_new & ~new_lane_stack);
        new_taken_1 = count_of(new_lane_new & new_lane_stack);

        // Lanes past the last one taken count every flit sent as ahead of them
        for (lane_at = 0; lane_at < LANES; lane_at = lane_at + 1) begin
          if (!new_mask[lane_at]) begin
            new_before[CNT_W*lane_at+:CNT_W] = new_total;
          end
        end

        // The last lane taken decides the state handed to the next beat
        new_later_new = {LANES{1'b0}};
        for (lane_at = LANES - 2; lane_at >= 0; lane_at = lane_at - 1) begin
          new_later_new[lane_at] = new_later_new[lane_at+1] | new_lane_new[lane_at+1];
        end
        new_last_new = new_lane_new & ~new_later_new;
        new_last_lane = new_mask & ~(new_mask >> 1);
        new_last_vld  = (new_mask == {LANES{1'b0}}) ? walk_last_vld :
            ((new_last_lane & new_lane_nop) == {LANES{1'b0}});
        new_last_stack = (new_lane_new == {LANES{1'b0}}) ? walk_last_stack :
            ((new_last_new & new_lane_stack) != {LANES{1'b0}});
        new_rr_last = (new_lane_new == {LANES{1'b0}}) ? walk_rr_last : new_last_stack;
      end
    end
  endgenerate

endmodule
