// ============================================================================
// bkd_fdi.v : per-stack FDI transmit, receive and state
// ============================================================================

module bkd_fdi (
    lclk,
    rst_n,
    fdi_lp_valid,
    fdi_lp_lanes,
    fdi_lp_data,
    fdi_lp_protid,
    fdi_pl_ready,
    fdi_pl_valid,
    fdi_pl_lanes,
    fdi_pl_data,
    fdi_pl_protid,
    fdi_lp_ready,
    fdi_lp_state_req,
    fdi_pl_state_sts,
    fdi_pl_inband_pres,
    fdi_pl_error,
    fdi_lp_linkerror,
    cfg_fmt,
    lsm_state,
    lsm_inband_pres,
    lsm_tx_en,
    lsm_flush,
    lsm_clear,
    fdi_state_req,
    fdi_linkerror_req,
    txq_count,
    txq_data,
    txq_protid,
    txq_pop,
    rxq_wr,
    rxq_lanes,
    rxq_data,
    rxq_protid,
    rxq_room,
    fdi_ue_tx_hdr,
    fdi_ue_hdr
);

  parameter integer RDI_BYTES = 256;
  parameter integer STACK_ID = 0;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;
  localparam integer GROUP = (S > BKD_GROUP_LANES) ? S : BKD_GROUP_LANES;

  input wire lclk;
  input wire rst_n;
  input wire fdi_lp_valid;
  input wire [S-1:0] fdi_lp_lanes;
  input wire [W-1:0] fdi_lp_data;
  input wire [2*S-1:0] fdi_lp_protid;
  output wire fdi_pl_ready;
  output wire fdi_pl_valid;
  output wire [S-1:0] fdi_pl_lanes;
  output wire [W-1:0] fdi_pl_data;
  output wire [2*S-1:0] fdi_pl_protid;
  input wire fdi_lp_ready;
  input wire [3:0] fdi_lp_state_req;
  output wire [3:0] fdi_pl_state_sts;
  output wire fdi_pl_inband_pres;
  output wire fdi_pl_error;
  input wire fdi_lp_linkerror;
  input wire [2:0] cfg_fmt;
  input wire [3:0] lsm_state;
  input wire lsm_inband_pres;
  input wire lsm_tx_en;
  input wire lsm_flush;
  input wire lsm_clear;
  output wire [3:0] fdi_state_req;
  output wire fdi_linkerror_req;
  output wire [4:0] txq_count;
  output wire [S*BKD_BLOCK_BITS-1:0] txq_data;
  output wire [2*S-1:0] txq_protid;
  input wire [3:0] txq_pop;
  input wire rxq_wr;
  input wire [GROUP-1:0] rxq_lanes;
  input wire [GROUP*BKD_BLOCK_BITS-1:0] rxq_data;
  input wire [2*GROUP-1:0] rxq_protid;
  output wire rxq_room;
  output wire fdi_ue_tx_hdr;
  output wire [15:0] fdi_ue_hdr;

  // STACK_ID names the instance, and both stacks share one design
  wire fdi_unused_inputs;
  assign fdi_unused_inputs = STACK_ID[0];

  // --------------------------------------------------------------------------
  // Transmit queue
  // --------------------------------------------------------------------------
  bkd_fdi_txq #(
      .RDI_BYTES(RDI_BYTES)
  ) u_txq (
      .lclk         (lclk),
      .rst_n        (rst_n),
      .cfg_fmt      (cfg_fmt),
      .lsm_tx_en    (lsm_tx_en),
      .lsm_flush    (lsm_flush),
      .lsm_clear    (lsm_clear),
      .fdi_lp_valid (fdi_lp_valid),
      .fdi_lp_lanes (fdi_lp_lanes),
      .fdi_lp_data  (fdi_lp_data),
      .fdi_lp_protid(fdi_lp_protid),
      .fdi_pl_ready (fdi_pl_ready),
      .txq_count    (txq_count),
      .txq_data     (txq_data),
      .txq_protid   (txq_protid),
      .txq_pop      (txq_pop),
      .fdi_ue_tx_hdr(fdi_ue_tx_hdr),
      .fdi_ue_hdr   (fdi_ue_hdr)
  );

  assign fdi_pl_error = fdi_ue_tx_hdr;

  // --------------------------------------------------------------------------
  // Receive FIFO
  // --------------------------------------------------------------------------
  bkd_fdi_rxq #(
      .RDI_BYTES(RDI_BYTES)
  ) u_rxq (
      .lclk         (lclk),
      .rst_n        (rst_n),
      .lsm_flush    (lsm_flush),
      .rxq_wr       (rxq_wr),
      .rxq_lanes    (rxq_lanes),
      .rxq_data     (rxq_data),
      .rxq_protid   (rxq_protid),
      .rxq_room     (rxq_room),
      .fdi_pl_valid (fdi_pl_valid),
      .fdi_pl_lanes (fdi_pl_lanes),
      .fdi_pl_data  (fdi_pl_data),
      .fdi_pl_protid(fdi_pl_protid),
      .fdi_lp_ready (fdi_lp_ready)
  );

  // --------------------------------------------------------------------------
  // State and requests
  // --------------------------------------------------------------------------
  assign fdi_pl_state_sts   = lsm_state;
  assign fdi_pl_inband_pres = lsm_inband_pres;
  assign fdi_state_req      = fdi_lp_state_req;
  assign fdi_linkerror_req  = fdi_lp_linkerror;

endmodule
