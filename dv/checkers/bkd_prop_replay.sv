// ============================================================================
// bkd_prop_replay.sv : replay-start bound in every format
// ============================================================================

module bkd_prop_replay #(
    parameter int RDI_BYTES = 256,
    parameter int S         = RDI_BYTES / 64,
    parameter int COUNT_W   = (S > 4) ? 6 : 5,
    parameter int TAKEN_W   = (S > 4) ? 4 : 3
) (
    input logic               lclk,
    input logic               rst_n,
    input logic [        2:0] cfg_fmt,
    input logic               cfg_run,
    input logic [        1:0] cfg_throttle,
    input logic               cfg_par_tx,
    input logic [        2:0] cfg_par_n,
    input logic               rxs_ack_valid,
    input logic               rtx_decide,
    input logic               rtx_replay,
    input logic               rtx_empty,
    input logic               rtx_rp_valid,
    input logic               rtx_rp_first,
    input logic               rtx_rp_sof,
    input logic               arb_rp_take,
    input logic               rdi_lp_valid,
    input logic               rdi_pl_trdy,
    input logic               rdi_pl_stallreq,
    input logic               arb_valid_a1,
    input logic [      S-1:0] arb_lanes_a1,
    input logic               arb_sof_a1,
    input logic [    2*S-1:0] arb_kind_a1,
    input logic               arb_restart_a1,
    input logic               txf_valid_f1,
    input logic               txf_restart_f1,
    input logic [  S*544-1:0] txf_data_f1,
    input logic [COUNT_W-1:0] txp_count,
    input logic               txp_restart_close,
    input logic [TAKEN_W-1:0] txp_taken,
    input logic               txp_load,
    input logic [  S*512-1:0] txp_next_data
);

  localparam int F = (S > 4) ? 1 : 4 / S;

  // Start to the a1 register, 2F+1 lclk. At 512 bytes no flit spans beats,
  // the start takes 3 lclk and the bound allows one more, and a flit
  // position left to the throttle rounds up to 1 lclk.
  localparam int START_BOUND = (S == 8) ? 4 : 2 * F + 1;
  localparam int THROTTLE_WAIT = (S == 8) ? 1 : F;

  // Format 2 bound to the RDI output register, counted from the Ack/Nak
  // register: 5 lclk of pipeline (6 with the packer's rotation stage at 512
  // bytes), the residue drain, the PDS fill and one beat
  localparam int F2_PIPE = (S == 8) ? 6 : 5;
  localparam int F2_DRAIN = (5 * S + 4 + S - 1) / S;
  localparam int F2_FILL = (6 + S - 1) / S;
  localparam int F2_BOUND = F2_PIPE + F2_DRAIN + F2_FILL + 1;

  localparam logic [1:0] KIND_REPLAY = 2'b10;

  logic f2;

  assign f2 = cfg_fmt == 3'd2;

  // ==========================================================================
  // Replay start and first beat on a1
  // ==========================================================================
  // Only a replay decided at the Ack/Nak port starts or restarts the count. A
  // repeated Nak and every Ack leave a pending count alone, because they start
  // no replay.
  logic start;
  logic first_take_q;
  logic first_beat;
  logic restart_beat;
  logic ended;
  logic pending_q;
  logic loaded;

  assign start = cfg_run && rxs_ack_valid && rtx_decide;

  // A first flit taken in the decision cycle still belongs to the replay being
  // replaced
  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) first_take_q <= 1'b0;
    else first_take_q <= arb_rp_take && rtx_rp_valid && rtx_rp_first && rtx_rp_sof && !rtx_decide;
  end

  // At 512 bytes a throttled stack's first replayed flit can come in slot 1
  logic replay_lane;

  always_comb begin
    replay_lane = 1'b0;
    for (int lane = 0; lane < S; lane++)
    if (arb_lanes_a1[lane] && arb_kind_a1[2*lane+:2] == KIND_REPLAY) replay_lane = 1'b1;
  end

  assign first_beat   = !f2 && first_take_q && arb_valid_a1 && arb_sof_a1 && replay_lane;
  assign restart_beat = f2 && first_take_q && arb_valid_a1 && arb_restart_a1;
  assign ended        = !rtx_replay && rtx_empty;

  // ==========================================================================
  // Format 2 first beat in the RDI output register
  // ==========================================================================
  // A throttle NOP can precede the first replayed flit in its beat. Lane k of
  // a restart beat starts in word 17k of a new beat, inside block k, so the
  // packer entry of that block is the restart's closing entry, the residue
  // ahead of it and k more. Each load then consumes txp_taken entries.
  logic [  2:0] restart_lane;
  logic [  2:0] lane_q;
  logic         marked_q;
  logic         track_q;
  logic [  5:0] ahead_q;
  logic [511:0] block_q;
  logic         track_now;
  logic [  5:0] ahead_now;
  logic [511:0] expect_block;
  logic         block_seen;

  always_comb begin
    restart_lane = 3'd0;
    for (int lane = S - 1; lane >= 0; lane--) begin
      if (arb_lanes_a1[lane] && arb_kind_a1[2*lane+:2] == KIND_REPLAY) restart_lane = 3'(lane);
    end
  end

  assign track_now    = marked_q || track_q;
  assign ahead_now    = marked_q ? 6'(txp_count) + 6'(txp_restart_close) + 6'(lane_q) : ahead_q;
  assign loaded       = track_now && (6'(txp_taken) > ahead_now);
  assign expect_block = marked_q ? txf_data_f1[512*lane_q+:512] : block_q;

  always_comb begin
    block_seen = 1'b0;
    for (int lane = 0; lane < S; lane++) begin
      if (txp_next_data[512*lane+:512] == expect_block) block_seen = 1'b1;
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q   <= '0;
      marked_q <= 1'b0;
      track_q  <= 1'b0;
      ahead_q  <= '0;
    end else if (!cfg_run || start) begin
      marked_q <= 1'b0;
      track_q  <= 1'b0;
    end else begin
      lane_q   <= restart_lane;
      marked_q <= pending_q && restart_beat;
      track_q  <= track_now && !loaded;
      if (track_now) ahead_q <= ahead_now - 6'(txp_taken);
    end
  end

  always_ff @(posedge lclk) begin
    if (marked_q) block_q <= txf_data_f1[512*lane_q+:512];
  end

  // ==========================================================================
  // Counted cycles
  // ==========================================================================
  // A held RDI beat or a stall request reaches the arbiter through the
  // packer's credit up to three cycles later, so a cycle is not counted when
  // either was seen in the three cycles before it.
  logic [2:0] held_q;
  logic [2:0] stall_q;
  logic [7:0] wait_q;
  int         parity_wait;
  int         throttle_wait;
  int         bound;

  assign parity_wait   = cfg_par_tx ? (int'(cfg_par_n) + S - 1) / S : 0;
  assign throttle_wait = (cfg_throttle != 2'b00) ? THROTTLE_WAIT : 0;
  assign bound         = START_BOUND + parity_wait + throttle_wait;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      stall_q   <= '0;
      pending_q <= 1'b0;
      wait_q    <= '0;
    end else begin
      held_q  <= {held_q[1:0], rdi_lp_valid && !rdi_pl_trdy};
      stall_q <= {stall_q[1:0], rdi_pl_stallreq};
      if (!cfg_run) begin
        pending_q <= 1'b0;
      end else if (start) begin
        pending_q <= 1'b1;
        wait_q    <= '0;
      end else if (pending_q) begin
        if (held_q == 3'b000 && stall_q == 3'b000 && wait_q != 8'hFF) wait_q <= wait_q + 8'd1;
        if (first_beat || loaded || ended) pending_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Bound
  // ==========================================================================
  // The 256-byte formats are timed to the a1 register, Format 2 to the edge
  // that loads the RDI output register, which ends the cycle of the load. A
  // throttle NOP can reopen a stream that a PDS closed while the replay was
  // read, so the restart then owes a second fill, and the throttle term of
  // the other formats applies in Format 2 too.
  a_prop_replay_start :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_run && !f2 && pending_q && !first_beat && !ended |-> int'(wait_q) < bound - 1);

  a_prop_replay_start_f2 :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_run && f2 && pending_q && !loaded && !ended |->
      int'(wait_q) < F2_BOUND + parity_wait + throttle_wait - 2);

  // The restart beat enters the packer with its mark, and the load found for
  // it carries the block that holds the replayed flit's first word
  a_prop_replay_restart_f2 :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_run && marked_q |-> txf_valid_f1 && txf_restart_f1);

  a_prop_replay_block_f2 :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_run && loaded |-> txp_load && block_seen);

  c_prop_replay_start :
  cover property (@(posedge lclk) disable iff (!rst_n) cfg_run && !f2 && pending_q && first_beat);

  c_prop_replay_start_f2 :
  cover property (@(posedge lclk) disable iff (!rst_n) cfg_run && f2 && pending_q && loaded);

  c_prop_replay_restart :
  cover property (@(posedge lclk) disable iff (!rst_n) pending_q && start);

endmodule
