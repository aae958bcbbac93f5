// ============================================================================
// bkd_walk_equiv.sv : eight-lane arbiter walk equals the serial walk
// ============================================================================

module bkd_walk_equiv (
    input logic [1:0] cfg_throttle,
    input logic [3:0] walk_room,
    input logic       walk_last_vld,
    input logic       walk_last_stack,
    input logic       walk_rr_last,
    input logic       walk_force_expl,
    input logic [3:0] src_n,
    input logic [7:0] src_stack,
    input logic       src_first,
    input logic [1:0] stack_ok,
    input logic [3:0] queued_0,
    input logic [3:0] queued_1
);

  localparam int LANES = 8;
  localparam int CNT_W = 4;

  logic [  7:0] fast_rp_mask;
  logic [ 15:0] fast_rp_kind;
  logic [  7:0] fast_rp_stack;
  logic [  7:0] fast_rp_explicit;
  logic [ 23:0] fast_rp_index;
  logic [  3:0] fast_rp_used;
  logic         fast_rp_last_vld;
  logic         fast_rp_last_stack;
  logic [ 63:0] fast_rp_sel;
  logic [  7:0] fast_new_mask;
  logic [ 15:0] fast_new_kind;
  logic [  7:0] fast_new_stack;
  logic [  7:0] fast_new_explicit;
  logic [ 23:0] fast_new_index;
  logic [ 31:0] fast_new_before;
  logic [  3:0] fast_new_taken_0;
  logic [  3:0] fast_new_taken_1;
  logic [  3:0] fast_new_total;
  logic         fast_new_last_vld;
  logic         fast_new_last_stack;
  logic         fast_new_rr_last;
  logic [127:0] fast_new_sel;

  logic [  7:0] slow_rp_mask;
  logic [ 15:0] slow_rp_kind;
  logic [  7:0] slow_rp_stack;
  logic [  7:0] slow_rp_explicit;
  logic [ 23:0] slow_rp_index;
  logic [  3:0] slow_rp_used;
  logic         slow_rp_last_vld;
  logic         slow_rp_last_stack;
  logic [ 63:0] slow_rp_sel;
  logic [  7:0] slow_new_mask;
  logic [ 15:0] slow_new_kind;
  logic [  7:0] slow_new_stack;
  logic [  7:0] slow_new_explicit;
  logic [ 23:0] slow_new_index;
  logic [ 31:0] slow_new_before;
  logic [  3:0] slow_new_taken_0;
  logic [  3:0] slow_new_taken_1;
  logic [  3:0] slow_new_total;
  logic         slow_new_last_vld;
  logic         slow_new_last_stack;
  logic         slow_new_rr_last;
  logic [127:0] slow_new_sel;

  // The eight-lane form of the RTL, and the walk of fewer lanes built at
  // eight by the script
  bkd_arb_walk #(
      .LANES(LANES),
      .CNT_W(CNT_W),
      .IDX_W(3)
  ) u_fast (
      .cfg_throttle   (cfg_throttle),
      .walk_room      (walk_room),
      .walk_last_vld  (walk_last_vld),
      .walk_last_stack(walk_last_stack),
      .walk_rr_last   (walk_rr_last),
      .walk_force_expl(walk_force_expl),
      .src_n          (src_n),
      .src_stack      (src_stack),
      .src_first      (src_first),
      .stack_ok       (stack_ok),
      .queued_0       (queued_0),
      .queued_1       (queued_1),
      .rp_mask        (fast_rp_mask),
      .rp_kind        (fast_rp_kind),
      .rp_stack       (fast_rp_stack),
      .rp_explicit    (fast_rp_explicit),
      .rp_index       (fast_rp_index),
      .rp_used        (fast_rp_used),
      .rp_last_vld    (fast_rp_last_vld),
      .rp_last_stack  (fast_rp_last_stack),
      .rp_sel         (fast_rp_sel),
      .new_mask       (fast_new_mask),
      .new_kind       (fast_new_kind),
      .new_stack      (fast_new_stack),
      .new_explicit   (fast_new_explicit),
      .new_index      (fast_new_index),
      .new_before     (fast_new_before),
      .new_taken_0    (fast_new_taken_0),
      .new_taken_1    (fast_new_taken_1),
      .new_total      (fast_new_total),
      .new_last_vld   (fast_new_last_vld),
      .new_last_stack (fast_new_last_stack),
      .new_rr_last    (fast_new_rr_last),
      .new_sel        (fast_new_sel)
  );

  bkd_arb_walk_serial #(
      .LANES(LANES),
      .CNT_W(CNT_W),
      .IDX_W(3)
  ) u_slow (
      .cfg_throttle   (cfg_throttle),
      .walk_room      (walk_room),
      .walk_last_vld  (walk_last_vld),
      .walk_last_stack(walk_last_stack),
      .walk_rr_last   (walk_rr_last),
      .walk_force_expl(walk_force_expl),
      .src_n          (src_n),
      .src_stack      (src_stack),
      .src_first      (src_first),
      .stack_ok       (stack_ok),
      .queued_0       (queued_0),
      .queued_1       (queued_1),
      .rp_mask        (slow_rp_mask),
      .rp_kind        (slow_rp_kind),
      .rp_stack       (slow_rp_stack),
      .rp_explicit    (slow_rp_explicit),
      .rp_index       (slow_rp_index),
      .rp_used        (slow_rp_used),
      .rp_last_vld    (slow_rp_last_vld),
      .rp_last_stack  (slow_rp_last_stack),
      .rp_sel         (slow_rp_sel),
      .new_mask       (slow_new_mask),
      .new_kind       (slow_new_kind),
      .new_stack      (slow_new_stack),
      .new_explicit   (slow_new_explicit),
      .new_index      (slow_new_index),
      .new_before     (slow_new_before),
      .new_taken_0    (slow_new_taken_0),
      .new_taken_1    (slow_new_taken_1),
      .new_total      (slow_new_total),
      .new_last_vld   (slow_new_last_vld),
      .new_last_stack (slow_new_last_stack),
      .new_rr_last    (slow_new_rr_last),
      .new_sel        (slow_new_sel)
  );

  // Every output of the two walks, for every input
  always_comb begin
    a_rp_mask : assert (fast_rp_mask == slow_rp_mask);
    a_rp_kind : assert (fast_rp_kind == slow_rp_kind);
    a_rp_stack : assert (fast_rp_stack == slow_rp_stack);
    a_rp_explicit : assert (fast_rp_explicit == slow_rp_explicit);
    a_rp_index : assert (fast_rp_index == slow_rp_index);
    a_rp_used : assert (fast_rp_used == slow_rp_used);
    a_rp_last_vld : assert (fast_rp_last_vld == slow_rp_last_vld);
    a_rp_last_stack : assert (fast_rp_last_stack == slow_rp_last_stack);
    a_rp_sel : assert (fast_rp_sel == slow_rp_sel);
    a_new_mask : assert (fast_new_mask == slow_new_mask);
    a_new_kind : assert (fast_new_kind == slow_new_kind);
    a_new_stack : assert (fast_new_stack == slow_new_stack);
    a_new_explicit : assert (fast_new_explicit == slow_new_explicit);
    a_new_index : assert (fast_new_index == slow_new_index);
    a_new_before : assert (fast_new_before == slow_new_before);
    a_new_taken_0 : assert (fast_new_taken_0 == slow_new_taken_0);
    a_new_taken_1 : assert (fast_new_taken_1 == slow_new_taken_1);
    a_new_total : assert (fast_new_total == slow_new_total);
    a_new_last_vld : assert (fast_new_last_vld == slow_new_last_vld);
    a_new_last_stack : assert (fast_new_last_stack == slow_new_last_stack);
    a_new_rr_last : assert (fast_new_rr_last == slow_new_rr_last);
    a_new_sel : assert (fast_new_sel == slow_new_sel);
  end

endmodule
