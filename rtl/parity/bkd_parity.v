// ============================================================================
// bkd_parity.v : placeholder ports, body to be written
// ============================================================================

module bkd_parity (
    lclk,
    rst_n,
    cfg_run,
    cfg_par_tx,
    cfg_par_rx,
    cfg_par_n,
    par_tx_mask,
    txp_load,
    txp_next_data,
    par_tx_data,
    rxu_beat_valid_u0,
    rxu_beat_data_u0,
    par_rx_mask,
    par_err_module
);

  parameter integer RDI_BYTES = 256;
  parameter integer MODULES = 1;

`include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;

  input  wire lclk;
  input  wire rst_n;
  input  wire cfg_run;
  input  wire cfg_par_tx;
  input  wire cfg_par_rx;
  input  wire [2:0] cfg_par_n;
  output wire [S-1:0] par_tx_mask;
  input  wire txp_load;
  input  wire [S*BKD_BLOCK_BITS-1:0] txp_next_data;
  output wire [S*BKD_BLOCK_BITS-1:0] par_tx_data;
  input  wire rxu_beat_valid_u0;
  input  wire [W-1:0] rxu_beat_data_u0;
  output wire [S-1:0] par_rx_mask;
  output wire [MODULES-1:0] par_err_module;

  assign par_tx_mask = {S{1'b0}};
  assign par_tx_data = {S*BKD_BLOCK_BITS{1'b0}};
  assign par_rx_mask = {S{1'b0}};
  assign par_err_module = {MODULES{1'b0}};

endmodule
