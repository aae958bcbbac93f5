// ============================================================================
// bkd_lsm.v : placeholder ports, body to be written
// ============================================================================

module bkd_lsm (
    lclk,
    rst_n,
    rdi_pl_state_sts,
    rdi_lp_state_req,
    rdi_lp_linkerror,
    fdi_state_req,
    fdi_linkerror_req,
    lsm_state,
    lsm_inband_pres,
    lsm_sb_valid,
    lsm_sb_msg,
    pex_sb_taken,
    pex_lm_valid,
    pex_lm_msg,
    pex_done,
    cfg_stack_en,
    pex_par_done,
    ue_event,
    rtx_retrain_req,
    rtx_empty,
    rtx_stack_pend,
    txp_paused,
    csr_sw_retrain,
    lsm_rdi_sts,
    lsm_rdi_active,
    lsm_retrain,
    dp_run,
    dp_start,
    lsm_clear,
    lsm_tx_en,
    lsm_rx_keep,
    lsm_flush,
    lsm_ue_timeout
);

  parameter integer STACKS = 2;
  parameter integer LCLK_KHZ = 360000;

`include "bkd_defs.vh"

  input  wire lclk;
  input  wire rst_n;
  input  wire [3:0] rdi_pl_state_sts;
  output wire [3:0] rdi_lp_state_req;
  output wire rdi_lp_linkerror;
  input  wire [4*STACKS-1:0] fdi_state_req;
  input  wire [STACKS-1:0] fdi_linkerror_req;
  output wire [4*STACKS-1:0] lsm_state;
  output wire [STACKS-1:0] lsm_inband_pres;
  output wire lsm_sb_valid;
  output wire [BKD_SB_BITS-1:0] lsm_sb_msg;
  input  wire pex_sb_taken;
  input  wire pex_lm_valid;
  input  wire [BKD_SB_BITS-1:0] pex_lm_msg;
  input  wire pex_done;
  input  wire [1:0] cfg_stack_en;
  input  wire pex_par_done;
  input  wire [BKD_UE_W-1:0] ue_event;
  input  wire rtx_retrain_req;
  input  wire rtx_empty;
  input  wire [STACKS-1:0] rtx_stack_pend;
  input  wire txp_paused;
  input  wire csr_sw_retrain;
  output wire [3:0] lsm_rdi_sts;
  output wire lsm_rdi_active;
  output wire lsm_retrain;
  output wire dp_run;
  output wire dp_start;
  output wire lsm_clear;
  output wire [STACKS-1:0] lsm_tx_en;
  output wire [STACKS-1:0] lsm_rx_keep;
  output wire [STACKS-1:0] lsm_flush;
  output wire lsm_ue_timeout;

  assign rdi_lp_state_req = {4{1'b0}};
  assign rdi_lp_linkerror = {1{1'b0}};
  assign lsm_state = {4*STACKS{1'b0}};
  assign lsm_inband_pres = {STACKS{1'b0}};
  assign lsm_sb_valid = {1{1'b0}};
  assign lsm_sb_msg = {BKD_SB_BITS{1'b0}};
  assign lsm_rdi_sts = {4{1'b0}};
  assign lsm_rdi_active = {1{1'b0}};
  assign lsm_retrain = {1{1'b0}};
  assign dp_run = {1{1'b0}};
  assign dp_start = {1{1'b0}};
  assign lsm_clear = {1{1'b0}};
  assign lsm_tx_en = {STACKS{1'b0}};
  assign lsm_rx_keep = {STACKS{1'b0}};
  assign lsm_flush = {STACKS{1'b0}};
  assign lsm_ue_timeout = {1{1'b0}};

endmodule
