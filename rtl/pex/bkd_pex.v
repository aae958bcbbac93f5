// ============================================================================
// bkd_pex.v : placeholder ports, body to be written
// ============================================================================

module bkd_pex (
    lclk,
    rst_n,
    rdi_lp_sb_valid,
    rdi_lp_sb_data,
    rdi_pl_sb_ready,
    rdi_pl_sb_valid,
    rdi_pl_sb_data,
    lsm_sb_valid,
    lsm_sb_msg,
    pex_sb_taken,
    pex_lm_valid,
    pex_lm_msg,
    lsm_rdi_active,
    lsm_retrain,
    lsm_clear,
    csr_fmt_en,
    csr_retry_en,
    csr_mux_en,
    csr_stack_half,
    csr_holdback,
    csr_par_en,
    csr_par_n,
    pex_done,
    cfg_fmt,
    cfg_retry,
    cfg_stack_en,
    cfg_throttle,
    cfg_par_tx,
    cfg_par_rx,
    cfg_par_n,
    pex_par_done,
    pex_ue_timeout,
    pex_ue_no_format,
    pex_ce_parity_nak,
    pex_ce_sb_unexp
);

  parameter integer STACKS = 2;
  parameter integer MODULES = 1;
  parameter integer LCLK_KHZ = 360000;

`include "bkd_defs.vh"

  input  wire lclk;
  input  wire rst_n;
  output wire rdi_lp_sb_valid;
  output wire [BKD_SB_BITS-1:0] rdi_lp_sb_data;
  input  wire rdi_pl_sb_ready;
  input  wire rdi_pl_sb_valid;
  input  wire [BKD_SB_BITS-1:0] rdi_pl_sb_data;
  input  wire lsm_sb_valid;
  input  wire [BKD_SB_BITS-1:0] lsm_sb_msg;
  output wire pex_sb_taken;
  output wire pex_lm_valid;
  output wire [BKD_SB_BITS-1:0] pex_lm_msg;
  input  wire lsm_rdi_active;
  input  wire lsm_retrain;
  input  wire lsm_clear;
  input  wire [5:0] csr_fmt_en;
  input  wire csr_retry_en;
  input  wire csr_mux_en;
  input  wire [1:0] csr_stack_half;
  input  wire csr_holdback;
  input  wire csr_par_en;
  input  wire [2:0] csr_par_n;
  output wire pex_done;
  output wire [2:0] cfg_fmt;
  output wire cfg_retry;
  output wire [1:0] cfg_stack_en;
  output wire [1:0] cfg_throttle;
  output wire cfg_par_tx;
  output wire cfg_par_rx;
  output wire [2:0] cfg_par_n;
  output wire pex_par_done;
  output wire pex_ue_timeout;
  output wire pex_ue_no_format;
  output wire pex_ce_parity_nak;
  output wire pex_ce_sb_unexp;

  assign rdi_lp_sb_valid = {1{1'b0}};
  assign rdi_lp_sb_data = {BKD_SB_BITS{1'b0}};
  assign pex_sb_taken = {1{1'b0}};
  assign pex_lm_valid = {1{1'b0}};
  assign pex_lm_msg = {BKD_SB_BITS{1'b0}};
  assign pex_done = {1{1'b0}};
  assign cfg_fmt = {3{1'b0}};
  assign cfg_retry = {1{1'b0}};
  assign cfg_stack_en = {2{1'b0}};
  assign cfg_throttle = {2{1'b0}};
  assign cfg_par_tx = {1{1'b0}};
  assign cfg_par_rx = {1{1'b0}};
  assign cfg_par_n = {3{1'b0}};
  assign pex_par_done = {1{1'b0}};
  assign pex_ue_timeout = {1{1'b0}};
  assign pex_ue_no_format = {1{1'b0}};
  assign pex_ce_parity_nak = {1{1'b0}};
  assign pex_ce_sb_unexp = {1{1'b0}};

endmodule
