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
    input logic           rxs_ack_valid,
    input logic           rtx_replay,
    input logic           rtx_empty,
    input logic [    2:0] txp_credit,
    input logic           rdi_lp_valid,
    input logic           rdi_pl_trdy,
    input logic           arb_valid_a1,
    input logic           arb_sof_a1,
    input logic [2*S-1:0] arb_kind_a1
);

  localparam int F = 4 / S;

  localparam logic [1:0] KIND_REPLAY = 2'b10;

  // A throttled stack adds one flit time. Cycles without credit, and cycles
  // that follow an RDI beat held by rdi_pl_trdy within the credit's two-cycle
  // lag, are not counted, as the interface specification leaves out cycles
  // with rdi_pl_trdy low
  logic       replay_q;
  logic       credit_q;
  logic [2:0] held_q;
  logic       pending_q;
  logic [7:0] wait_q;
  logic       start;
  logic       replay_beat;
  logic       settled;
  int         bound;

  assign bound       = (cfg_throttle != 2'b00) ? 3 * F + 1 : 2 * F + 1;
  assign start       = cfg_run && cfg_fmt != 3'd2 && rxs_ack_valid && rtx_replay && !replay_q;
  assign replay_beat = arb_valid_a1 && arb_sof_a1 && arb_kind_a1[1:0] == KIND_REPLAY;
  assign settled     = replay_beat || (!rtx_replay && rtx_empty);

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q  <= 1'b0;
      credit_q  <= 1'b0;
      held_q    <= '0;
      pending_q <= 1'b0;
      wait_q    <= '0;
    end else begin
      replay_q <= rtx_replay;
      credit_q <= txp_credit == 3'(S);
      held_q   <= {held_q[1:0], rdi_lp_valid && !rdi_pl_trdy};
      if (!cfg_run) begin
        pending_q <= 1'b0;
      end else if (start || (pending_q && rxs_ack_valid)) begin
        pending_q <= 1'b1;
        wait_q    <= '0;
      end else if (pending_q) begin
        if (credit_q && held_q == 3'b000) wait_q <= wait_q + 8'd1;
        if (settled) pending_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Bound
  // ==========================================================================
  a_prop_replay_start :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_run && pending_q && !settled |-> int'(wait_q) < bound - 1);

  c_prop_replay_start :
  cover property (@(posedge lclk) disable iff (!rst_n) cfg_run && pending_q && replay_beat);

endmodule
