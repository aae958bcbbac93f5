// ============================================================================
// bkd_parity_chk.sv : parity window assertions
// ============================================================================

module bkd_parity_chk #(
    parameter int RDI_BYTES = 256,
    parameter int MODULES   = 1
) (
    input logic                    lclk,
    input logic                    rst_n,
    input logic                    cfg_run,
    input logic                    cfg_tx_run,
    input logic                    cfg_par_tx,
    input logic                    cfg_par_rx,
    input logic [             2:0] cfg_par_n,
    input logic [RDI_BYTES/64-1:0] par_tx_mask,
    input logic [RDI_BYTES/64-1:0] par_tx_mask_step,
    input logic [RDI_BYTES/64-1:0] par_tx_mask_hold,
    input logic                    par_tx_shift,
    input logic                    txp_load,
    input logic [ RDI_BYTES*8-1:0] par_tx_data,
    input logic                    rxu_beat_valid_u0,
    input logic [RDI_BYTES/64-1:0] par_rx_mask,
    input logic [     MODULES-1:0] par_err_module,
    input logic [             2:0] par_groups,
    input logic [            12:0] tx_pos,
    input logic [            12:0] rx_pos,
    input logic [            12:0] tx_period,
    input logic [            12:0] rx_period,
    input logic [RDI_BYTES/64-1:0] tx_old,
    input logic [RDI_BYTES/64-1:0] tx_new,
    input logic [RDI_BYTES/64-1:0] rx_old,
    input logic [RDI_BYTES/64-1:0] rx_new
);

  `include "bkd_defs.vh"

  localparam int S = RDI_BYTES / 64;

  // Previous cycle, sampled once for the properties below
  logic tx_on_d1;
  logic rx_on_d1;
  logic rx_check_d1;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      tx_on_d1    <= 1'b0;
      rx_on_d1    <= 1'b0;
      rx_check_d1 <= 1'b0;
    end else begin
      tx_on_d1    <= cfg_tx_run && cfg_par_tx;
      rx_on_d1    <= cfg_run && cfg_par_rx;
      rx_check_d1 <= rxu_beat_valid_u0 && (par_rx_mask != 0) && cfg_par_rx;
    end
  end

  // ==========================================================================
  // Window state
  // ==========================================================================
  // The transmit window runs only inside the receive run
  a_tx_run_inside :
  assert property (@(posedge lclk) disable iff (!rst_n) cfg_tx_run |-> cfg_run);

  a_groups_legal :
  assert property (@(posedge lclk) disable iff (!rst_n)
      par_groups inside {3'd1, 3'd2, 3'd4} && par_groups <= MODULES);

  a_tx_pos_bound :
  assert property (@(posedge lclk) disable iff (!rst_n) tx_pos < tx_period);

  a_rx_pos_bound :
  assert property (@(posedge lclk) disable iff (!rst_n) rx_pos < rx_period);

  a_tx_reset :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !tx_on_d1 |-> tx_pos == 0 && par_tx_mask == 0);

  a_rx_reset :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !rx_on_d1 |-> rx_pos == 0 && par_rx_mask == 0);

  // Fewer parity slots than lanes move the flit grid, up to S = 8
  a_tx_shift :
  assert property (@(posedge lclk) disable iff (!rst_n)
      par_tx_shift == (cfg_tx_run && cfg_par_tx && (int'(par_groups) < S)));

  a_tx_hold :
  assert property (@(posedge lclk) disable iff (!rst_n) tx_on_d1 && cfg_tx_run && cfg_par_tx && !$past(
      txp_load
  ) |-> $stable(
      tx_pos
  ));

  // ==========================================================================
  // Slot masks
  // ==========================================================================
  // Parity slots of one beat are adjacent and never more than N
  function automatic bit adjacent(logic [S-1:0] mask);
    logic [S:0] edges;
    edges = {1'b0, mask} ^ {mask, 1'b0};
    return $countones(edges) <= 2;
  endfunction

  a_tx_mask_shape :
  assert property (@(posedge lclk) disable iff (!rst_n) adjacent(
      par_tx_mask
  ) && $countones(
      par_tx_mask
  ) <= par_groups);

  // The registered masks name exactly the lanes of neither window
  a_tx_mask_classes :
  assert property (@(posedge lclk) disable iff (!rst_n) par_tx_mask == (~tx_old & ~tx_new));

  a_rx_mask_classes :
  assert property (@(posedge lclk) disable iff (!rst_n) par_rx_mask == (~rx_old & ~rx_new));

  a_rx_mask_shape :
  assert property (@(posedge lclk) disable iff (!rst_n) adjacent(
      par_rx_mask
  ) && $countones(
      par_rx_mask
  ) <= par_groups);

  // ==========================================================================
  // Parity content and errors
  // ==========================================================================
  for (genvar lane = 0; lane < S; lane++) begin : g_lane
    for (genvar byte_index = 0; byte_index < BKD_BLOCK_BYTES; byte_index++) begin : g_byte
      localparam int BIT0 = (lane * BKD_BLOCK_BYTES + byte_index) * 8;

      a_tx_data_shape :
      assert property (@(posedge lclk) disable iff (!rst_n)
          par_tx_data[BIT0+1+:7] == 7'd0 && (par_tx_mask[lane] || !par_tx_data[BIT0]));
    end
  end

  a_err_needs_beat :
  assert property (@(posedge lclk) disable iff (!rst_n) par_err_module != 0 |-> rx_check_d1);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_tx_parity :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_load && par_tx_mask != 0);

  c_tx_parity_last_lane :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_load && par_tx_mask[S-1]);

  c_tx_parity_mid :
  cover property (@(posedge lclk) disable iff (!rst_n)
      txp_load && par_tx_mask != 0 && !par_tx_mask[0] && !par_tx_mask[S-1]);

  c_rx_error :
  cover property (@(posedge lclk) disable iff (!rst_n) par_err_module != 0);

  // A window that ends inside a 256-byte flit slot
  function automatic bit mid_flit(logic [S-1:0] mask);
    for (int lane = 1; lane < S; lane++) begin
      if (mask[lane] && !mask[lane-1] && (lane % 4) != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  c_rx_parity_mid_flit :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_beat_valid_u0 && mid_flit(par_rx_mask));

  c_tx_parity_mid_flit :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_load && mid_flit(par_tx_mask));

  c_group_spans_beats :
  cover property (@(posedge lclk) disable iff (!rst_n)
      txp_load && par_tx_mask[S-1] ##1 par_tx_mask[0]);

  // Mask candidates for the packer's copy
  a_tx_mask_next :
  assert property (@(posedge lclk) disable iff (!rst_n) par_tx_mask == $past(
      txp_load ? par_tx_mask_step : par_tx_mask_hold
  ))
  else $error("par_tx_mask %b differs from the candidate offered in the cycle before", par_tx_mask);

endmodule
