// ============================================================================
// bkd_prop_throttle.sv : throttled stack never sends back to back
// ============================================================================

module bkd_prop_throttle #(
    parameter int RDI_BYTES = 256,
    parameter int S         = RDI_BYTES / 64
) (
    input logic           lclk,
    input logic           rst_n,
    input logic [    2:0] cfg_fmt,
    input logic           cfg_run,
    input logic [    1:0] cfg_throttle,
    input logic           arb_valid_a1,
    input logic [  S-1:0] arb_lanes_a1,
    input logic [2*S-1:0] arb_kind_a1,
    input logic [  S-1:0] arb_stack_a1,
    input logic           arb_sof_a1
);

  localparam logic [1:0] KIND_NEW = 2'b01;
  localparam logic [1:0] KIND_REPLAY = 2'b10;

  // ==========================================================================
  // Flit positions on a1
  // ==========================================================================
  // Every Format 2 lane is a flit position, and a 256-byte flit takes one at
  // its first beat. At 512 bytes the two flit slots of a beat are positions,
  // read in lanes 0 and 4. The last stack is kept across pauses until the
  // datapath stops.
  logic last_payload_q;
  logic last_stack_q;
  logic last_payload_n;
  logic last_stack_n;
  logic back_to_back;
  logic gap_sent;

  always_comb begin
    last_payload_n = last_payload_q;
    last_stack_n   = last_stack_q;
    back_to_back   = 1'b0;
    gap_sent       = 1'b0;
    for (int lane = 0; lane < S; lane++) begin
      if (arb_valid_a1 && (cfg_fmt == 3'd2 ? arb_lanes_a1[lane] :
                           (S == 8) ? (lane % 4 == 0) && arb_lanes_a1[lane] :
                           (lane == 0) && arb_sof_a1)) begin
        if (arb_kind_a1[2*lane+:2] inside {KIND_NEW, KIND_REPLAY}) begin
          if (cfg_throttle[arb_stack_a1[lane]] && last_payload_n &&
              arb_stack_a1[lane] == last_stack_n)
            back_to_back = 1'b1;
          last_payload_n = 1'b1;
        end else begin
          if (last_payload_n && cfg_throttle[last_stack_n]) gap_sent = 1'b1;
          last_payload_n = 1'b0;
        end
        last_stack_n = arb_stack_a1[lane];
      end
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      last_payload_q <= 1'b0;
      last_stack_q   <= 1'b0;
    end else if (!cfg_run) begin
      last_payload_q <= 1'b0;
      last_stack_q   <= 1'b0;
    end else begin
      last_payload_q <= last_payload_n;
      last_stack_q   <= last_stack_n;
    end
  end

  // ==========================================================================
  // Throttle rule
  // ==========================================================================
  a_prop_throttle :
  assert property (@(posedge lclk) disable iff (!rst_n) cfg_run |-> !back_to_back);

  // ==========================================================================
  // Arbiter state behind the rule
  // ==========================================================================
  // The invariants that close the proof by induction. The arbiter's memory
  // of the last position is read through the instance this checker is bound
  // into.
  logic settled_q;
  logic known_format;
  logic lane_mode;
  logic arb_last_vld;
  logic arb_last_stack;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  logic flit_last_vld;
  logic flit_last_stack;
  logic fmt_slot;

  assign known_format = cfg_fmt >= 3'd2 && cfg_fmt <= 3'd6;
  assign lane_mode    = cfg_fmt == 3'd2;

  // The flit slots of the 512-byte build are lanes of a second lane block
  if (S == 8) begin : g_slot_state
    assign flit_last_vld   = bkd_arb.g_slots.u_slots.lane_last_vld_q;
    assign flit_last_stack = bkd_arb.g_slots.u_slots.lane_last_stack_q;
    assign fmt_slot        = bkd_arb.arb_fmt_slot;
  end else begin : g_flit_state
    assign flit_last_vld   = bkd_arb.arb_last_vld;
    assign flit_last_stack = bkd_arb.arb_last_stack;
    assign fmt_slot        = 1'b0;
  end

  assign arb_last_vld   = lane_mode ? bkd_arb.u_lanes.lane_last_vld_q : flit_last_vld;
  assign arb_last_stack = lane_mode ? bkd_arb.u_lanes.lane_last_stack_q : flit_last_stack;

  a_prop_throttle_format :
  assert property (@(posedge lclk) disable iff (!rst_n)
                   settled_q && cfg_run && known_format |->
                   bkd_arb.arb_fmt_flit == (!lane_mode && S <= 4) &&
                   fmt_slot == (!lane_mode && S == 8) && bkd_arb.arb_fmt_lane == lane_mode &&
                   !bkd_arb.arb_fmt_raw);

  a_prop_throttle_lane_path :
  assert property (@(posedge lclk) disable iff (!rst_n) lane_mode || S == 8 |-> !bkd_arb.arb_busy);

  a_prop_throttle_lane_order :
  assert property (@(posedge lclk) disable iff (!rst_n)
                   (lane_mode || S == 8) && arb_valid_a1 |->
                   (arb_lanes_a1 & (arb_lanes_a1 + 1'b1)) == '0);

  a_prop_throttle_last :
  assert property (@(posedge lclk) disable iff (!rst_n)
                   cfg_run && known_format |->
                   arb_last_vld == last_payload_n && (!arb_last_vld || arb_last_stack == last_stack_n));

  c_prop_throttle_gap :
  cover property (@(posedge lclk) disable iff (!rst_n) cfg_run && gap_sent);

endmodule
