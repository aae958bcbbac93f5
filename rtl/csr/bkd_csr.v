// ============================================================================
// bkd_csr.v : placeholder ports, body to be written
// ============================================================================

module bkd_csr (
    lclk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    csr_fmt_en,
    csr_retry_en,
    csr_mux_en,
    csr_stack_half,
    csr_holdback,
    csr_par_en,
    csr_par_n,
    csr_sw_retrain,
    csr_replay_limit,
    csr_retrain_limit,
    csr_flit_time,
    lsm_rdi_sts,
    lsm_state,
    pex_done,
    cfg_fmt,
    cfg_retry,
    cfg_stack_en,
    cfg_throttle,
    cfg_par_tx,
    cfg_par_rx,
    ue_event,
    ue_hdr,
    ce_event,
    ce_hdr,
    cnt_inc,
    par_err_module
);

  parameter integer RDI_BYTES = 256;
  parameter integer MODULES = 1;
  parameter integer RETRY_DEPTH = 128;
  parameter integer STACKS = 2;

`include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;

  input  wire lclk;
  input  wire rst_n;
  input  wire apb_psel;
  input  wire apb_penable;
  input  wire apb_pwrite;
  input  wire [11:0] apb_paddr;
  input  wire [31:0] apb_pwdata;
  input  wire [3:0] apb_pstrb;
  input  wire [2:0] apb_pprot;
  output wire [31:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;
  output wire [5:0] csr_fmt_en;
  output wire csr_retry_en;
  output wire csr_mux_en;
  output wire [1:0] csr_stack_half;
  output wire csr_holdback;
  output wire csr_par_en;
  output wire [2:0] csr_par_n;
  output wire csr_sw_retrain;
  output wire [3:0] csr_replay_limit;
  output wire [3:0] csr_retrain_limit;
  output wire [3:0] csr_flit_time;
  input  wire [3:0] lsm_rdi_sts;
  input  wire [4*STACKS-1:0] lsm_state;
  input  wire pex_done;
  input  wire [2:0] cfg_fmt;
  input  wire cfg_retry;
  input  wire [1:0] cfg_stack_en;
  input  wire [1:0] cfg_throttle;
  input  wire cfg_par_tx;
  input  wire cfg_par_rx;
  input  wire [BKD_UE_W-1:0] ue_event;
  input  wire [15:0] ue_hdr;
  input  wire [BKD_CE_W-1:0] ce_event;
  input  wire [15:0] ce_hdr;
  input  wire [BKD_CNT_NUM*BKD_CNT_INC_W-1:0] cnt_inc;
  input  wire [MODULES-1:0] par_err_module;

  assign apb_prdata = {32{1'b0}};
  assign apb_pready = {1{1'b0}};
  assign apb_pslverr = {1{1'b0}};
  assign irq = {1{1'b0}};
  assign csr_fmt_en = {6{1'b0}};
  assign csr_retry_en = {1{1'b0}};
  assign csr_mux_en = {1{1'b0}};
  assign csr_stack_half = {2{1'b0}};
  assign csr_holdback = {1{1'b0}};
  assign csr_par_en = {1{1'b0}};
  assign csr_par_n = {3{1'b0}};
  assign csr_sw_retrain = {1{1'b0}};
  assign csr_replay_limit = {4{1'b0}};
  assign csr_retrain_limit = {4{1'b0}};
  assign csr_flit_time = {4{1'b0}};

endmodule
