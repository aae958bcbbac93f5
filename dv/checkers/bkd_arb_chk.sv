// ============================================================================
// bkd_arb_chk.sv : transmit arbiter assertions
// ============================================================================

module bkd_arb_chk #(
    parameter int RDI_BYTES = 256,
    parameter int STACKS    = 2
) (
    input logic                   lclk,
    input logic                   rst_n,
    input logic [            2:0] cfg_fmt,
    input logic                   cfg_run,
    input logic [            1:0] cfg_stack_en,
    input logic [            1:0] cfg_throttle,
    input logic [     STACKS-1:0] lsm_tx_en,
    input logic [   4*STACKS-1:0] txq_count,
    input logic [   3*STACKS-1:0] txq_pop,
    input logic                   rtx_room,
    input logic                   rtx_replay,
    input logic                   rtx_hs,
    input logic                   rtx_rp_valid,
    input logic                   rtx_rp_first,
    input logic                   arb_rp_take,
    input logic [            2:0] txp_credit,
    input logic                   txp_need_fill,
    input logic                   arb_valid_a1,
    input logic [RDI_BYTES*8-1:0] arb_data_a1,
    input logic [            1:0] arb_kind_lane0,
    input logic                   arb_stack_lane0,
    input logic [            7:0] arb_seq_lane0,
    input logic                   arb_sof_a1,
    input logic                   arb_eof_a1,
    input logic                   arb_explicit_lane0,
    input logic                   arb_hs_lane0,
    input logic                   arb_busy,
    input logic                   arb_cut
);

  localparam int S = RDI_BYTES / 64;
  localparam int BEATS = 4 / S;

  wire               fmt_flit = cfg_fmt inside {3'd3, 3'd4, 3'd5, 3'd6};
  wire               payload = arb_kind_lane0 inside {2'b01, 2'b10};
  wire               flit_sof = arb_valid_a1 && arb_sof_a1 && fmt_flit;

  // ==========================================================================
  // Shadow of the flit stream on a1
  // ==========================================================================
  int                beat;
  logic              last_vld;
  logic              last_stack;
  logic              expl_due;
  logic [       1:0] flit_kind;
  logic [       7:0] flit_seq;
  logic              flit_stack;

  // Stacks from which a new flit could have started in the previous cycle
  logic [STACKS-1:0] new_ok;

  always_ff @(posedge lclk) begin
    for (int stack = 0; stack < STACKS; stack++) begin
      new_ok[stack] <= !rtx_replay && !rtx_hs && rtx_room && lsm_tx_en[stack] &&
          cfg_stack_en[stack] && (txq_count[4*stack+:4] >= 4'd4);
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      beat       <= 0;
      last_vld   <= 1'b0;
      last_stack <= 1'b0;
      expl_due   <= 1'b1;
      flit_kind  <= 2'b00;
      flit_seq   <= 8'd0;
      flit_stack <= 1'b0;
    end else begin
      if (arb_valid_a1 && fmt_flit) beat <= arb_eof_a1 ? 0 : (arb_sof_a1 ? 1 : beat + 1);
      if (!cfg_run) beat <= 0;
      if (!cfg_run) begin
        last_vld <= 1'b0;
        expl_due <= 1'b1;
      end else if (flit_sof) begin
        last_vld   <= payload;
        last_stack <= arb_stack_lane0;
        if (payload) expl_due <= 1'b0;
      end
      if (flit_sof) begin
        flit_kind  <= arb_kind_lane0;
        flit_seq   <= arb_seq_lane0;
        flit_stack <= arb_stack_lane0;
      end
    end
  end

  // ==========================================================================
  // Flow control and framing
  // ==========================================================================
  a_credit :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_valid_a1 && arb_sof_a1 |-> $past(
      txp_credit
  ) == 3'(S));

  a_kind :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_valid_a1 |-> arb_kind_lane0 != 2'b00);

  a_sof_first :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && fmt_flit |-> arb_sof_a1 == (beat == 0));

  a_eof_last :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && fmt_flit |-> arb_eof_a1 == ((arb_sof_a1 ? 0 : beat) == BEATS - 1));

  a_beats_back_to_back :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && !arb_eof_a1 && cfg_run |=> !cfg_run || (arb_valid_a1 && !arb_sof_a1));

  a_fields_held :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && !arb_sof_a1 && fmt_flit |->
      arb_kind_lane0 == flit_kind && arb_seq_lane0 == flit_seq && arb_stack_lane0 == flit_stack);

  a_pop_visible :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txq_pop[2:0] <= txq_count[3:0] && txq_pop[3*STACKS-1-:3] <= txq_count[4*STACKS-1-:4]);

  // A fill request with credit always gets a beat, so the packer never
  // runs dry inside a flit
  a_fill_served :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_run && fmt_flit && !rtx_hs && txp_need_fill && txp_credit == 3'(S) |=>
          !cfg_run || arb_valid_a1);

  a_take_valid :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_rp_take |-> rtx_rp_valid && rtx_replay);

  a_cut_busy :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_cut |-> arb_busy);

  // ==========================================================================
  // Selection rules
  // ==========================================================================
  a_new_allowed :
  assert property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && arb_kind_lane0 == 2'b01 |->
      (arb_stack_lane0 ? new_ok[STACKS-1] : new_ok[0]));

  a_hs_nop_only :
  assert property (@(posedge lclk) disable iff (!rst_n) flit_sof && $past(
      rtx_hs && !rtx_replay
  ) |-> arb_kind_lane0 == 2'b11 && arb_hs_lane0);

  a_hs_bit_nop :
  assert property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && arb_hs_lane0 |-> arb_kind_lane0 == 2'b11);

  a_nop_zero :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && arb_kind_lane0 == 2'b11 |-> arb_data_a1 == '0 && arb_seq_lane0 == 8'd0);

  // A throttled stack never has two payload flits in a row, replays included
  a_throttle :
  assert property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && payload && (arb_stack_lane0 ? cfg_throttle[1] : cfg_throttle[0]) |->
      !(last_vld && last_stack == arb_stack_lane0));

  a_explicit_first :
  assert property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && payload && expl_due |-> arb_explicit_lane0);

  a_replay_first :
  assert property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && arb_kind_lane0 == 2'b10 |-> arb_explicit_lane0 == $past(
      rtx_rp_first
  ));

  a_single_stack :
  assert property (@(posedge lclk) disable iff (!rst_n)
      STACKS == 1 && arb_valid_a1 |-> !arb_stack_lane0);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_replay :
  cover property (@(posedge lclk) disable iff (!rst_n) flit_sof && arb_kind_lane0 == 2'b10);

  c_hs_nop :
  cover property (@(posedge lclk) disable iff (!rst_n) flit_sof && arb_hs_lane0);

  c_throttle_gap :
  cover property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && !payload && last_vld && cfg_throttle[last_stack]);

  c_both_stacks :
  cover property (@(posedge lclk) disable iff (!rst_n)
      STACKS == 2 && flit_sof && payload && last_vld && last_stack != arb_stack_lane0);

  c_fill_nop :
  cover property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && arb_kind_lane0 == 2'b11 && !arb_hs_lane0 && $past(
      txp_need_fill
  ));

  c_drain :
  cover property (@(posedge lclk) disable iff (!rst_n) arb_cut);

endmodule
