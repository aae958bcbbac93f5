// ============================================================================
// bkd_txpack.v : placeholder ports, body to be written
// ============================================================================

module bkd_txpack (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_run,
    dp_start,
    txf_valid_f1,
    txf_lanes_f1,
    txf_data_f1,
    txf_sof_f1,
    txf_eof_f1,
    txf_restart_f1,
    txp_credit,
    txp_need_fill,
    txp_paused,
    par_tx_mask,
    txp_load,
    txp_next_data,
    par_tx_data,
    rdi_lp_valid,
    rdi_lp_data,
    rdi_pl_trdy,
    rdi_pl_stallreq,
    rdi_lp_stallack
);

  parameter integer RDI_BYTES = 256;

`include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;

  input  wire lclk;
  input  wire rst_n;
  input  wire [2:0] cfg_fmt;
  input  wire cfg_run;
  input  wire dp_start;
  input  wire txf_valid_f1;
  input  wire [S-1:0] txf_lanes_f1;
  input  wire [S*BKD_LANE_BITS-1:0] txf_data_f1;
  input  wire txf_sof_f1;
  input  wire txf_eof_f1;
  input  wire txf_restart_f1;
  output wire [2:0] txp_credit;
  output wire txp_need_fill;
  output wire txp_paused;
  input  wire [S-1:0] par_tx_mask;
  output wire txp_load;
  output wire [S*BKD_BLOCK_BITS-1:0] txp_next_data;
  input  wire [S*BKD_BLOCK_BITS-1:0] par_tx_data;
  output wire rdi_lp_valid;
  output wire [W-1:0] rdi_lp_data;
  input  wire rdi_pl_trdy;
  input  wire rdi_pl_stallreq;
  output wire rdi_lp_stallack;

  assign txp_credit = {3{1'b0}};
  assign txp_need_fill = {1{1'b0}};
  assign txp_paused = {1{1'b0}};
  assign txp_load = {1{1'b0}};
  assign txp_next_data = {S*BKD_BLOCK_BITS{1'b0}};
  assign rdi_lp_valid = {1{1'b0}};
  assign rdi_lp_data = {W{1'b0}};
  assign rdi_lp_stallack = {1{1'b0}};

endmodule
