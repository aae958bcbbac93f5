// ============================================================================
// bkd_retx.v : placeholder ports, body to be written
// ============================================================================

module bkd_retx (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_retry,
    cfg_run,
    dp_start,
    lsm_clear,
    csr_replay_limit,
    csr_retrain_limit,
    csr_flit_time,
    arb_valid_a1,
    arb_lanes_a1,
    arb_data_a1,
    arb_kind_a1,
    arb_stack_a1,
    arb_protid_a1,
    arb_seq_a1,
    arb_sof_a1,
    arb_eof_a1,
    rxs_ack_valid,
    rxs_ack_nak,
    rxs_ack_seq,
    rtx_next_seq,
    rtx_room,
    rtx_replay,
    rtx_hs,
    rtx_hs_nop,
    rtx_rp_valid,
    rtx_rp_lanes,
    rtx_rp_data,
    rtx_rp_stack,
    rtx_rp_protid,
    rtx_rp_seq,
    rtx_rp_sof,
    rtx_rp_eof,
    rtx_rp_first,
    arb_rp_take,
    rtx_retrain_req,
    rtx_empty,
    rtx_stack_pend,
    rtx_ce_replay,
    rtx_ue_retrain_limit,
    rtx_nak_rx_cnt
);

  parameter integer RDI_BYTES = 256;
  parameter integer RETRY_DEPTH = 128;
  parameter integer STACKS = 2;

`include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;

  input  wire lclk;
  input  wire rst_n;
  input  wire [2:0] cfg_fmt;
  input  wire cfg_retry;
  input  wire cfg_run;
  input  wire dp_start;
  input  wire lsm_clear;
  input  wire [3:0] csr_replay_limit;
  input  wire [3:0] csr_retrain_limit;
  input  wire [3:0] csr_flit_time;
  input  wire arb_valid_a1;
  input  wire [S-1:0] arb_lanes_a1;
  input  wire [S*BKD_BLOCK_BITS-1:0] arb_data_a1;
  input  wire [2*S-1:0] arb_kind_a1;
  input  wire [S-1:0] arb_stack_a1;
  input  wire [2*S-1:0] arb_protid_a1;
  input  wire [8*S-1:0] arb_seq_a1;
  input  wire arb_sof_a1;
  input  wire arb_eof_a1;
  input  wire rxs_ack_valid;
  input  wire rxs_ack_nak;
  input  wire [7:0] rxs_ack_seq;
  output wire [7:0] rtx_next_seq;
  output wire rtx_room;
  output wire rtx_replay;
  output wire rtx_hs;
  output wire rtx_hs_nop;
  output wire rtx_rp_valid;
  output wire [S-1:0] rtx_rp_lanes;
  output wire [S*BKD_BLOCK_BITS-1:0] rtx_rp_data;
  output wire [S-1:0] rtx_rp_stack;
  output wire [2*S-1:0] rtx_rp_protid;
  output wire [8*S-1:0] rtx_rp_seq;
  output wire rtx_rp_sof;
  output wire rtx_rp_eof;
  output wire rtx_rp_first;
  input  wire arb_rp_take;
  output wire rtx_retrain_req;
  output wire rtx_empty;
  output wire [STACKS-1:0] rtx_stack_pend;
  output wire rtx_ce_replay;
  output wire rtx_ue_retrain_limit;
  output wire [2:0] rtx_nak_rx_cnt;

  assign rtx_next_seq = {8{1'b0}};
  assign rtx_room = {1{1'b0}};
  assign rtx_replay = {1{1'b0}};
  assign rtx_hs = {1{1'b0}};
  assign rtx_hs_nop = {1{1'b0}};
  assign rtx_rp_valid = {1{1'b0}};
  assign rtx_rp_lanes = {S{1'b0}};
  assign rtx_rp_data = {S*BKD_BLOCK_BITS{1'b0}};
  assign rtx_rp_stack = {S{1'b0}};
  assign rtx_rp_protid = {2*S{1'b0}};
  assign rtx_rp_seq = {8*S{1'b0}};
  assign rtx_rp_sof = {1{1'b0}};
  assign rtx_rp_eof = {1{1'b0}};
  assign rtx_rp_first = {1{1'b0}};
  assign rtx_retrain_req = {1{1'b0}};
  assign rtx_empty = {1{1'b0}};
  assign rtx_stack_pend = {STACKS{1'b0}};
  assign rtx_ce_replay = {1{1'b0}};
  assign rtx_ue_retrain_limit = {1{1'b0}};
  assign rtx_nak_rx_cnt = {3{1'b0}};

endmodule
