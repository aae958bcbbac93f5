// ============================================================================
// bkd_throttle_prop.sv : throttled stack never sends back to back
// ============================================================================

module bkd_throttle_prop #(
    parameter int RDI_BYTES = 256,
    parameter int S         = RDI_BYTES / 64,
    parameter int CREDIT_W  = (S == 8) ? 4 : 3,
    parameter int LEVEL_W   = (S == 8) ? 6 : 5
) (
    input logic                lclk,
    input logic                rst_n,
    input logic [         2:0] cfg_fmt,
    input logic                cfg_run,
    input logic [         1:0] cfg_stack_en,
    input logic [         1:0] cfg_throttle,
    input logic [         1:0] lsm_tx_en,
    input logic [         9:0] txq_count,
    input logic [ 2*S*512-1:0] txq_data,
    input logic [     4*S-1:0] txq_protid,
    input logic [         7:0] rtx_next_seq,
    input logic                rtx_room,
    input logic                rtx_replay,
    input logic                rtx_hs,
    input logic                rtx_hs_nop,
    input logic                rtx_rp_valid,
    input logic [       S-1:0] rtx_rp_lanes,
    input logic [   S*512-1:0] rtx_rp_data,
    input logic [       S-1:0] rtx_rp_stack,
    input logic [     2*S-1:0] rtx_rp_protid,
    input logic [     8*S-1:0] rtx_rp_seq,
    input logic                rtx_rp_sof,
    input logic                rtx_rp_eof,
    input logic                rtx_rp_first,
    input logic                rxs_ack_pend,
    input logic [CREDIT_W-1:0] txp_credit,
    input logic                txp_need_fill,
    input logic                txp_pause_req,
    input logic [ LEVEL_W-1:0] txp_level
);

  // Blocks a transmit queue can offer: 8, or 24 at 512 bytes
  localparam logic [4:0] QUEUE_MAX = (S == 8) ? 5'd24 : 5'd8;
  localparam logic [1:0] KIND_NEW = 2'b01;
  localparam logic [1:0] KIND_REPLAY = 2'b10;

  logic [      7:0] txq_pop;
  logic             arb_rp_take;
  logic             arb_valid_a1;
  logic [    S-1:0] arb_lanes_a1;
  logic [S*512-1:0] arb_data_a1;
  logic [  2*S-1:0] arb_kind_a1;
  logic [    S-1:0] arb_stack_a1;
  logic [  2*S-1:0] arb_protid_a1;
  logic [  8*S-1:0] arb_seq_a1;
  logic             arb_sof_a1;
  logic             arb_eof_a1;
  logic [    S-1:0] arb_explicit_a1;
  logic [    S-1:0] arb_hs_a1;
  logic             arb_pds_a1;
  logic [      7:0] arb_pds_seq_a1;
  logic             arb_restart_a1;

  // Unit under proof
  bkd_arb #(
      .RDI_BYTES(RDI_BYTES),
      .STACKS   (2)
  ) u_arb (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_run        (cfg_run),
      .cfg_stack_en   (cfg_stack_en),
      .cfg_throttle   (cfg_throttle),
      .lsm_tx_en      (lsm_tx_en),
      .txq_count      (txq_count),
      .txq_data       (txq_data),
      .txq_protid     (txq_protid),
      .txq_pop        (txq_pop),
      .rtx_next_seq   (rtx_next_seq),
      .rtx_room       (rtx_room),
      .rtx_replay     (rtx_replay),
      .rtx_hs         (rtx_hs),
      .rtx_hs_nop     (rtx_hs_nop),
      .rtx_rp_valid   (rtx_rp_valid),
      .rtx_rp_lanes   (rtx_rp_lanes),
      .rtx_rp_data    (rtx_rp_data),
      .rtx_rp_stack   (rtx_rp_stack),
      .rtx_rp_protid  (rtx_rp_protid),
      .rtx_rp_seq     (rtx_rp_seq),
      .rtx_rp_sof     (rtx_rp_sof),
      .rtx_rp_eof     (rtx_rp_eof),
      .rtx_rp_first   (rtx_rp_first),
      .arb_rp_take    (arb_rp_take),
      .rxs_ack_pend   (rxs_ack_pend),
      .txp_credit     (txp_credit),
      .txp_need_fill  (txp_need_fill),
      .txp_pause_req  (txp_pause_req),
      .txp_level      (txp_level),
      .arb_valid_a1   (arb_valid_a1),
      .arb_lanes_a1   (arb_lanes_a1),
      .arb_data_a1    (arb_data_a1),
      .arb_kind_a1    (arb_kind_a1),
      .arb_stack_a1   (arb_stack_a1),
      .arb_protid_a1  (arb_protid_a1),
      .arb_seq_a1     (arb_seq_a1),
      .arb_sof_a1     (arb_sof_a1),
      .arb_eof_a1     (arb_eof_a1),
      .arb_explicit_a1(arb_explicit_a1),
      .arb_hs_a1      (arb_hs_a1),
      .arb_pds_a1     (arb_pds_a1),
      .arb_pds_seq_a1 (arb_pds_seq_a1),
      .arb_restart_a1 (arb_restart_a1)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic       first_q = 1'b1;
  logic [2:0] fmt_q;
  logic [1:0] stack_en_q;
  logic [1:0] throttle_q;

  always_ff @(posedge lclk) begin
    first_q    <= 1'b0;
    fmt_q      <= cfg_fmt;
    stack_en_q <= cfg_stack_en;
    throttle_q <= cfg_throttle;
  end

  // Reset first, and a configuration that changes only while the datapath is
  // stopped
  always_comb begin
    if (first_q) assume (!rst_n);
    if (!first_q && cfg_run) begin
      assume (cfg_fmt == fmt_q);
      assume (cfg_stack_en == stack_en_q);
      assume (cfg_throttle == throttle_q);
    end
`ifdef BKD_FMT2
    assume (cfg_fmt == 3'd2);
`else
    assume (cfg_fmt >= 3'd3 && cfg_fmt <= 3'd6);
`endif
    assume (txp_credit <= CREDIT_W'(S));
    assume (txq_count[4:0] <= QUEUE_MAX && txq_count[9:5] <= QUEUE_MAX);
  end

  // ==========================================================================
  // Flit positions on a1
  // ==========================================================================
  // Each lane of a Format 2 beat is one flit position, and a 256-byte flit
  // takes its position at its first beat. At 512 bytes the two flit slots of
  // a beat are positions, read in lanes 0 and 4. The stack of the last
  // position is kept across pauses and dropped when the datapath stops.
  logic [S-1:0] position;
  logic [S-1:0] payload;
  logic         last_payload_q;
  logic         last_stack_q;
  logic         last_payload_n;
  logic         last_stack_n;
  logic         back_to_back;
  logic         throttled_sent;
  logic         throttled_replay;
  logic         gap_sent;

  always_comb begin
    for (int lane = 0; lane < S; lane++) begin
      position[lane] = arb_valid_a1 && (cfg_fmt == 3'd2 ? arb_lanes_a1[lane] :
                                        (S == 8) ? (lane % 4 == 0) && arb_lanes_a1[lane] :
                                        (lane == 0) && arb_sof_a1);
      payload[lane] = arb_kind_a1[2*lane+:2] == KIND_NEW || arb_kind_a1[2*lane+:2] == KIND_REPLAY;
    end
  end

  always_comb begin
    last_payload_n   = last_payload_q;
    last_stack_n     = last_stack_q;
    back_to_back     = 1'b0;
    throttled_sent   = 1'b0;
    throttled_replay = 1'b0;
    gap_sent         = 1'b0;
    for (int lane = 0; lane < S; lane++) begin
      if (position[lane]) begin
        if (payload[lane] && cfg_throttle[arb_stack_a1[lane]]) begin
          throttled_sent = 1'b1;
          if (arb_kind_a1[2*lane+:2] == KIND_REPLAY) throttled_replay = 1'b1;
          if (last_payload_n && arb_stack_a1[lane] == last_stack_n) back_to_back = 1'b1;
        end
        if (!payload[lane] && last_payload_n && cfg_throttle[last_stack_n]) gap_sent = 1'b1;
        last_payload_n = payload[lane];
        last_stack_n   = arb_stack_a1[lane];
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

  // Throttle rule
  ap_throttle :
  assert property (@(posedge lclk) !rst_n || !cfg_run || !back_to_back);

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The arbiter's memory of the last flit position must match the last
  // position seen on a1, the current beat included, whenever the datapath
  // runs. The format flops follow cfg_fmt one cycle after reset.
  logic settled_q;
  logic flit_mode;
  logic arb_last_vld;
  logic arb_last_stack;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  logic flit_last_vld;
  logic flit_last_stack;
  logic fmt_slot;

  // The flit slots of the 512-byte build are lanes of a second lane block
  if (S == 8) begin : g_slot_state
    assign flit_last_vld   = u_arb.g_slots.u_slots.lane_last_vld_q;
    assign flit_last_stack = u_arb.g_slots.u_slots.lane_last_stack_q;
    assign fmt_slot        = u_arb.arb_fmt_slot;
  end else begin : g_flit_state
    assign flit_last_vld   = u_arb.arb_last_vld;
    assign flit_last_stack = u_arb.arb_last_stack;
    assign fmt_slot        = 1'b0;
  end

  assign flit_mode      = cfg_fmt != 3'd2;
  assign arb_last_vld   = flit_mode ? flit_last_vld : u_arb.u_lanes.lane_last_vld_q;
  assign arb_last_stack = flit_mode ? flit_last_stack : u_arb.u_lanes.lane_last_stack_q;

  ai_format :
  assert property (@(posedge lclk) !rst_n || !settled_q || !cfg_run ||
                   (u_arb.arb_fmt_flit == (flit_mode && S <= 4) &&
                    fmt_slot == (flit_mode && S == 8) && u_arb.arb_fmt_lane == !flit_mode &&
                    !u_arb.arb_fmt_raw));

  // Format 2 beats and flit slots never use the flit path, and their lanes
  // run from lane 0
  ai_lane_path :
  assert property (@(posedge lclk) !rst_n || (flit_mode && S <= 4) || !u_arb.arb_busy);

  ai_lane_order :
  assert property (@(posedge lclk) !rst_n || (flit_mode && S <= 4) || !arb_valid_a1 ||
                   (arb_lanes_a1 & (arb_lanes_a1 + 1'b1)) == '0);

  ai_last :
  assert property (@(posedge lclk) !rst_n || !cfg_run || (arb_last_vld == last_payload_n &&
                   (!arb_last_vld || arb_last_stack == last_stack_n)));

  // Reachability
  cp_throttled :
  cover property (@(posedge lclk) rst_n && cfg_run && throttled_sent && last_payload_q);

  cp_throttled_replay :
  cover property (@(posedge lclk) rst_n && cfg_run && throttled_replay && last_payload_q);

  cp_gap :
  cover property (@(posedge lclk) rst_n && cfg_run && gap_sent);

  // At 512 bytes: a throttled flit in slot 1 behind the other stack in slot
  // 0, a replayed pair split by a NOP in slot 1, and a flit held from that
  // pair sent in slot 0 of a later beat. In Format 2 a full beat of eight
  // lanes with a throttled stack in it.
  if (S == 8) begin : g_wide_cover
    logic slot_pair;
    logic slot_split;
    logic held_sent;
    logic full_throttled;

    assign slot_pair = position[4] && payload[4] && cfg_throttle[arb_stack_a1[4]] &&
        payload[0] && arb_stack_a1[0] != arb_stack_a1[4];
    assign slot_split = position[4] && arb_kind_a1[1:0] == KIND_REPLAY &&
        !payload[4] && cfg_throttle[arb_stack_a1[0]];
    assign held_sent = flit_mode && u_arb.g_slots.u_slots.lane_left_any &&
        u_arb.g_slots.u_slots.lane_any;
    assign full_throttled = !flit_mode && arb_valid_a1 && arb_lanes_a1 == '1 && throttled_sent;

`ifdef BKD_FMT2
    cp_full_throttled :
    cover property (@(posedge lclk) rst_n && cfg_run && full_throttled);
`else
    cp_slot_pair :
    cover property (@(posedge lclk) rst_n && cfg_run && slot_pair);

    cp_slot_split :
    cover property (@(posedge lclk) rst_n && cfg_run && slot_split);

    cp_held_sent :
    cover property (@(posedge lclk) rst_n && cfg_run && held_sent);
`endif
  end

endmodule
