// ============================================================================
// bkd_txfmt.v : placeholder ports, body to be written
// ============================================================================

module bkd_txfmt (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_retry,
    cfg_run,
    dp_start,
    arb_valid_a1,
    arb_lanes_a1,
    arb_data_a1,
    arb_kind_a1,
    arb_stack_a1,
    arb_protid_a1,
    arb_seq_a1,
    arb_sof_a1,
    arb_eof_a1,
    arb_explicit_a1,
    arb_hs_a1,
    rxs_ack_pend,
    rxs_nak_sched,
    rxs_good_seq,
    txf_ack_sent,
    txf_nak_sent_cnt,
    txf_valid_f1,
    txf_lanes_f1,
    txf_data_f1,
    txf_sof_f1,
    txf_eof_f1,
    txf_restart_f1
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
  input  wire arb_valid_a1;
  input  wire [S-1:0] arb_lanes_a1;
  input  wire [S*BKD_BLOCK_BITS-1:0] arb_data_a1;
  input  wire [2*S-1:0] arb_kind_a1;
  input  wire [S-1:0] arb_stack_a1;
  input  wire [2*S-1:0] arb_protid_a1;
  input  wire [8*S-1:0] arb_seq_a1;
  input  wire arb_sof_a1;
  input  wire arb_eof_a1;
  input  wire [S-1:0] arb_explicit_a1;
  input  wire [S-1:0] arb_hs_a1;
  input  wire rxs_ack_pend;
  input  wire rxs_nak_sched;
  input  wire [7:0] rxs_good_seq;
  output wire txf_ack_sent;
  output wire [2:0] txf_nak_sent_cnt;
  output wire txf_valid_f1;
  output wire [S-1:0] txf_lanes_f1;
  output wire [S*BKD_LANE_BITS-1:0] txf_data_f1;
  output wire txf_sof_f1;
  output wire txf_eof_f1;
  output wire txf_restart_f1;

  assign txf_ack_sent = {1{1'b0}};
  assign txf_nak_sent_cnt = {3{1'b0}};
  assign txf_valid_f1 = {1{1'b0}};
  assign txf_lanes_f1 = {S{1'b0}};
  assign txf_data_f1 = {S*BKD_LANE_BITS{1'b0}};
  assign txf_sof_f1 = {1{1'b0}};
  assign txf_eof_f1 = {1{1'b0}};
  assign txf_restart_f1 = {1{1'b0}};

endmodule
