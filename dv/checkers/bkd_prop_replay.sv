// ============================================================================
// bkd_prop_replay.sv : replay-start bound at the arbiter stage
// ============================================================================

module bkd_prop_replay #(
    parameter int RDI_BYTES = 256,
    parameter int S         = RDI_BYTES / 64
) (
    input logic           lclk,
    input logic           rst_n,
    input logic [    2:0] cfg_fmt,
    input logic           cfg_run,
    input logic [    1:0] cfg_throttle,
    input logic           cfg_par_tx,
    input logic [    2:0] cfg_par_n,
    input logic           rxs_ack_valid,
    input logic           rtx_decide,
    input logic           rtx_replay,
    input logic           rtx_empty,
    input logic           rtx_rp_valid,
    input logic           rtx_rp_first,
    input logic           rtx_rp_sof,
    input logic           arb_rp_take,
    input logic           rdi_lp_valid,
    input logic           rdi_pl_trdy,
    input logic           rdi_pl_stallreq,
    input logic           arb_valid_a1,
    input logic           arb_sof_a1,
    input logic [2*S-1:0] arb_kind_a1
);

  localparam int F = 4 / S;

  localparam logic [1:0] KIND_REPLAY = 2'b10;

  // ==========================================================================
  // Replay start and first beat
  // ==========================================================================
  // Only a replay decided at the Ack/Nak port starts or restarts the count. A
  // repeated Nak and every Ack leave a pending count alone, because they start
  // no replay.
  logic start;
  logic first_take_q;
  logic first_beat;
  logic ended;

  assign start = cfg_run && cfg_fmt != 3'd2 && rxs_ack_valid && rtx_decide;

  // A first flit taken in the decision cycle still belongs to the replay being
  // replaced
  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) first_take_q <= 1'b0;
    else first_take_q <= arb_rp_take && rtx_rp_valid && rtx_rp_first && rtx_rp_sof && !rtx_decide;
  end

  assign first_beat = first_take_q && arb_valid_a1 && arb_sof_a1 && arb_kind_a1[1:0] == KIND_REPLAY;
  assign ended = !rtx_replay && rtx_empty;

  // ==========================================================================
  // Counted cycles
  // ==========================================================================
  // A held RDI beat or a stall request reaches the arbiter through the
  // packer's credit up to three cycles later, so a cycle is not counted when
  // either was seen in the three cycles before it.
  logic [2:0] held_q;
  logic [2:0] stall_q;
  logic       pending_q;
  logic [7:0] wait_q;
  int         parity_wait;
  int         throttle_wait;
  int         bound;

  assign parity_wait   = cfg_par_tx ? (int'(cfg_par_n) + S - 1) / S : 0;
  assign throttle_wait = (cfg_throttle != 2'b00) ? F : 0;
  assign bound         = 2 * F + 1 + parity_wait + throttle_wait;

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
        if (first_beat || ended) pending_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Bound
  // ==========================================================================
  a_prop_replay_start :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_run && pending_q && !first_beat && !ended |-> int'(wait_q) < bound - 1);

  c_prop_replay_start :
  cover property (@(posedge lclk) disable iff (!rst_n) cfg_run && pending_q && first_beat);

  c_prop_replay_restart :
  cover property (@(posedge lclk) disable iff (!rst_n) pending_q && start);

endmodule
