// ============================================================================
// bkd_rxunpack.v : placeholder ports, body to be written
// ============================================================================

module bkd_rxunpack (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_retry,
    cfg_run,
    dp_start,
    rxs_expect_seq,
    rdi_pl_valid,
    rdi_pl_data,
    rxu_beat_valid_u0,
    rxu_beat_data_u0,
    par_rx_mask,
    rxu_valid_u3,
    rxu_lanes_u3,
    rxu_data_u3,
    rxu_hdr_u3,
    rxu_crc_ok_u3,
    rxu_resync_u3,
    rxu_ue_realign
);

  parameter integer RDI_BYTES = 256;

`include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;

  input  wire lclk;
  input  wire rst_n;
  input  wire [2:0] cfg_fmt;
  input  wire cfg_retry;
  input  wire cfg_run;
  input  wire dp_start;
  input  wire [7:0] rxs_expect_seq;
  input  wire rdi_pl_valid;
  input  wire [W-1:0] rdi_pl_data;
  output wire rxu_beat_valid_u0;
  output wire [W-1:0] rxu_beat_data_u0;
  input  wire [S-1:0] par_rx_mask;
  output wire rxu_valid_u3;
  output wire [BKD_GROUP_LANES-1:0] rxu_lanes_u3;
  output wire [BKD_GROUP_BITS-1:0] rxu_data_u3;
  output wire [16*BKD_GROUP_LANES-1:0] rxu_hdr_u3;
  output wire [BKD_GROUP_LANES-1:0] rxu_crc_ok_u3;
  output wire rxu_resync_u3;
  output wire rxu_ue_realign;

  assign rxu_beat_valid_u0 = {1{1'b0}};
  assign rxu_beat_data_u0 = {W{1'b0}};
  assign rxu_valid_u3 = {1{1'b0}};
  assign rxu_lanes_u3 = {BKD_GROUP_LANES{1'b0}};
  assign rxu_data_u3 = {BKD_GROUP_BITS{1'b0}};
  assign rxu_hdr_u3 = {16*BKD_GROUP_LANES{1'b0}};
  assign rxu_crc_ok_u3 = {BKD_GROUP_LANES{1'b0}};
  assign rxu_resync_u3 = {1{1'b0}};
  assign rxu_ue_realign = {1{1'b0}};

endmodule
