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
    new_rr_last
);

  parameter integer LANES = 4;
  parameter integer CNT_W = 3;
  parameter integer IDX_W = 3;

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

endmodule
