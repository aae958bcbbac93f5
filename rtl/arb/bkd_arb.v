// ============================================================================
// bkd_arb.v : placeholder ports, body to be written
// ============================================================================

module bkd_arb (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_run,
    cfg_stack_en,
    cfg_throttle,
    lsm_tx_en,
    txq_count,
    txq_data,
    txq_protid,
    txq_pop,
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
    rxs_ack_pend,
    txp_credit,
    txp_need_fill,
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
    arb_hs_a1
);

  parameter integer RDI_BYTES = 256;
  parameter integer STACKS = 2;

`include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;

  input  wire lclk;
  input  wire rst_n;
  input  wire [2:0] cfg_fmt;
  input  wire cfg_run;
  input  wire [1:0] cfg_stack_en;
  input  wire [1:0] cfg_throttle;
  input  wire [STACKS-1:0] lsm_tx_en;
  input  wire [4*STACKS-1:0] txq_count;
  input  wire [STACKS*S*BKD_BLOCK_BITS-1:0] txq_data;
  input  wire [STACKS*2*S-1:0] txq_protid;
  output wire [3*STACKS-1:0] txq_pop;
  input  wire [7:0] rtx_next_seq;
  input  wire rtx_room;
  input  wire rtx_replay;
  input  wire rtx_hs;
  input  wire rtx_hs_nop;
  input  wire rtx_rp_valid;
  input  wire [S-1:0] rtx_rp_lanes;
  input  wire [S*BKD_BLOCK_BITS-1:0] rtx_rp_data;
  input  wire [S-1:0] rtx_rp_stack;
  input  wire [2*S-1:0] rtx_rp_protid;
  input  wire [8*S-1:0] rtx_rp_seq;
  input  wire rtx_rp_sof;
  input  wire rtx_rp_eof;
  input  wire rtx_rp_first;
  output wire arb_rp_take;
  input  wire rxs_ack_pend;
  input  wire [2:0] txp_credit;
  input  wire txp_need_fill;
  output wire arb_valid_a1;
  output wire [S-1:0] arb_lanes_a1;
  output wire [S*BKD_BLOCK_BITS-1:0] arb_data_a1;
  output wire [2*S-1:0] arb_kind_a1;
  output wire [S-1:0] arb_stack_a1;
  output wire [2*S-1:0] arb_protid_a1;
  output wire [8*S-1:0] arb_seq_a1;
  output wire arb_sof_a1;
  output wire arb_eof_a1;
  output wire [S-1:0] arb_explicit_a1;
  output wire [S-1:0] arb_hs_a1;

  assign txq_pop = {3*STACKS{1'b0}};
  assign arb_rp_take = {1{1'b0}};
  assign arb_valid_a1 = {1{1'b0}};
  assign arb_lanes_a1 = {S{1'b0}};
  assign arb_data_a1 = {S*BKD_BLOCK_BITS{1'b0}};
  assign arb_kind_a1 = {2*S{1'b0}};
  assign arb_stack_a1 = {S{1'b0}};
  assign arb_protid_a1 = {2*S{1'b0}};
  assign arb_seq_a1 = {8*S{1'b0}};
  assign arb_sof_a1 = {1{1'b0}};
  assign arb_eof_a1 = {1{1'b0}};
  assign arb_explicit_a1 = {S{1'b0}};
  assign arb_hs_a1 = {S{1'b0}};

endmodule
