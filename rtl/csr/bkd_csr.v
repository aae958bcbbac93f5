// ============================================================================
// bkd_csr.v : APB4 registers, error logs, counters and interrupt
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
  `include "bkd_regs.vh"

  // Build values
  localparam [31:0] RDI_BYTES_WORD = RDI_BYTES;
  localparam [31:0] MODULES_WORD = MODULES;
  localparam [31:0] STACKS_WORD = STACKS;
  localparam [31:0] RETRY_DEPTH_WORD = RETRY_DEPTH;
  localparam [31:0] FLIT_TIME_WORD = BKD_RETRY_CTRL_FLIT_TIME_BYTES / RDI_BYTES;
  localparam [4:0] FLIT_TIME_RESET = FLIT_TIME_WORD[4:0];
  localparam [0:0] MUX_BUILD = (STACKS == 2);

  // Ends of the counter blocks
  localparam [31:0] CNT_NUM_WORD = BKD_CNT_NUM;
  localparam [31:0] CNT_MODULES_WORD = BKD_CNT_MODULES;
  localparam [11:0] CNT_END = BKD_REG_CNT_BASE + {CNT_NUM_WORD[9:0], 2'b00};
  localparam [11:0] CNT_MOD_END = BKD_REG_CNT_MOD_BASE + {CNT_MODULES_WORD[9:0], 2'b00};

  localparam [2:0] PAR_N1 = 3'd1;
  localparam [2:0] PAR_N2 = 3'd2;
  localparam [2:0] PAR_N4 = 3'd4;

  input wire lclk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [11:0] apb_paddr;
  input wire [31:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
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
  output wire [4:0] csr_flit_time;
  input wire [3:0] lsm_rdi_sts;
  input wire [4*STACKS-1:0] lsm_state;
  input wire pex_done;
  input wire [2:0] cfg_fmt;
  input wire cfg_retry;
  input wire [1:0] cfg_stack_en;
  input wire [1:0] cfg_throttle;
  input wire cfg_par_tx;
  input wire cfg_par_rx;
  input wire [BKD_UE_W-1:0] ue_event;
  input wire [15:0] ue_hdr;
  input wire [BKD_CE_W-1:0] ce_event;
  input wire [15:0] ce_hdr;
  input wire [BKD_CNT_NUM*BKD_CNT_INC_W-1:0] cnt_inc;
  input wire [MODULES-1:0] par_err_module;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  wire [11:0] addr;
  wire        access;
  wire        wr;
  wire [ 7:0] byte_mask;

  assign addr      = {apb_paddr[11:2], 2'b00};
  assign access    = apb_psel && apb_penable && rst_n;
  assign wr        = access && apb_pwrite;
  // Status and mask bits all sit in byte 0
  assign byte_mask = {8{apb_pstrb[0]}};

  // Register hits
  wire hit_cap0;
  wire hit_cap1;
  wire hit_ctrl;
  wire hit_retry;
  wire hit_status;
  wire hit_ue_status;
  wire hit_ue_mask;
  wire hit_ue_log;
  wire hit_ce_status;
  wire hit_ce_mask;
  wire hit_ce_log;
  wire hit_irq;
  wire hit_cnt;
  wire hit_cnt_mod;
  wire read_only;
  wire mapped;

  assign hit_cap0 = (addr == BKD_REG_CAP0);
  assign hit_cap1 = (addr == BKD_REG_CAP1);
  assign hit_ctrl = (addr == BKD_REG_CTRL);
  assign hit_retry = (addr == BKD_REG_RETRY_CTRL);
  assign hit_status = (addr == BKD_REG_STATUS);
  assign hit_ue_status = (addr == BKD_REG_UE_STATUS);
  assign hit_ue_mask = (addr == BKD_REG_UE_MASK);
  assign hit_ue_log = (addr == BKD_REG_UE_LOG);
  assign hit_ce_status = (addr == BKD_REG_CE_STATUS);
  assign hit_ce_mask = (addr == BKD_REG_CE_MASK);
  assign hit_ce_log = (addr == BKD_REG_CE_LOG);
  assign hit_irq = (addr == BKD_REG_IRQ_STATUS);
  assign hit_cnt = (addr >= BKD_REG_CNT_BASE) && (addr < CNT_END);
  assign hit_cnt_mod = (addr >= BKD_REG_CNT_MOD_BASE) && (addr < CNT_MOD_END);
  assign read_only = hit_cap0 || hit_cap1 || hit_status || hit_ue_log || hit_ce_log || hit_irq;
  assign mapped = read_only || hit_ctrl || hit_retry || hit_ue_status || hit_ue_mask ||
                  hit_ce_status || hit_ce_mask || hit_cnt || hit_cnt_mod;

  // ==========================================================================
  // CTRL and RETRY_CTRL
  // ==========================================================================
  reg  [ 5:0] ctrl_fmt_en_q;
  reg         ctrl_retry_en_q;
  reg         ctrl_mux_en_q;
  reg  [ 1:0] ctrl_stack_half_q;
  reg         ctrl_holdback_q;
  reg         ctrl_par_en_q;
  reg  [ 2:0] ctrl_par_n_q;
  reg         ctrl_sw_retrain_q;
  reg  [ 3:0] retry_replay_limit_q;
  reg  [ 3:0] retry_retrain_limit_q;
  reg  [ 4:0] retry_flit_time_q;
  wire [ 2:0] par_n_write;
  wire        par_n_legal;
  wire [ 4:0] flit_time_write;

  reg  [31:0] ctrl_word;
  reg  [31:0] retry_word;

  always @(*) begin
    ctrl_word = 32'h0000_0000;
    ctrl_word[BKD_CTRL_FMT_EN_LSB+:BKD_CTRL_FMT_EN_W] = ctrl_fmt_en_q;
    ctrl_word[BKD_CTRL_RETRY_EN_BIT] = ctrl_retry_en_q;
    ctrl_word[BKD_CTRL_MUX_EN_BIT] = ctrl_mux_en_q;
    ctrl_word[BKD_CTRL_STACK_HALF_LSB+:BKD_CTRL_STACK_HALF_W] = ctrl_stack_half_q;
    ctrl_word[BKD_CTRL_HOLDBACK_BIT] = ctrl_holdback_q;
    ctrl_word[BKD_CTRL_PAR_EN_BIT] = ctrl_par_en_q;
    ctrl_word[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W] = ctrl_par_n_q;

    retry_word = 32'h0000_0000;
    retry_word[BKD_RETRY_CTRL_REPLAY_LIMIT_LSB+:BKD_RETRY_CTRL_REPLAY_LIMIT_W] =
        retry_replay_limit_q;
    retry_word[BKD_RETRY_CTRL_RETRAIN_LIMIT_LSB+:BKD_RETRY_CTRL_RETRAIN_LIMIT_W] =
        retry_retrain_limit_q;
    retry_word[BKD_RETRY_CTRL_FLIT_TIME_LSB+:BKD_RETRY_CTRL_FLIT_TIME_W] = retry_flit_time_q;
  end

  // Every field lies within one byte, written when that byte's strobe is set
  assign par_n_write = apb_pwdata[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W];
  assign par_n_legal = ((par_n_write == PAR_N1) || (par_n_write == PAR_N2) ||
                        (par_n_write == PAR_N4)) && ({29'd0, par_n_write} <= MODULES_WORD);
  assign flit_time_write = apb_pwdata[BKD_RETRY_CTRL_FLIT_TIME_LSB+:BKD_RETRY_CTRL_FLIT_TIME_W];

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_fmt_en_q     <= BKD_CTRL_RESET[BKD_CTRL_FMT_EN_LSB+:BKD_CTRL_FMT_EN_W];
      ctrl_retry_en_q   <= BKD_CTRL_RESET[BKD_CTRL_RETRY_EN_BIT];
      ctrl_mux_en_q     <= BKD_CTRL_RESET[BKD_CTRL_MUX_EN_BIT];
      ctrl_stack_half_q <= BKD_CTRL_RESET[BKD_CTRL_STACK_HALF_LSB+:BKD_CTRL_STACK_HALF_W];
      ctrl_holdback_q   <= BKD_CTRL_RESET[BKD_CTRL_HOLDBACK_BIT];
      ctrl_par_en_q     <= BKD_CTRL_RESET[BKD_CTRL_PAR_EN_BIT];
      ctrl_par_n_q      <= BKD_CTRL_RESET[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W];
      ctrl_sw_retrain_q <= 1'b0;
    end else begin
      ctrl_sw_retrain_q <= wr && hit_ctrl && apb_pstrb[BKD_CTRL_SW_RETRAIN_BIT/8] &&
                           apb_pwdata[BKD_CTRL_SW_RETRAIN_BIT];
      if (wr && hit_ctrl) begin
        if (apb_pstrb[BKD_CTRL_FMT_EN_LSB/8]) begin
          ctrl_fmt_en_q <= apb_pwdata[BKD_CTRL_FMT_EN_LSB+:BKD_CTRL_FMT_EN_W];
        end
        if (apb_pstrb[BKD_CTRL_RETRY_EN_BIT/8]) begin
          ctrl_retry_en_q   <= apb_pwdata[BKD_CTRL_RETRY_EN_BIT];
          ctrl_mux_en_q     <= apb_pwdata[BKD_CTRL_MUX_EN_BIT];
          ctrl_stack_half_q <= apb_pwdata[BKD_CTRL_STACK_HALF_LSB+:BKD_CTRL_STACK_HALF_W];
        end
        if (apb_pstrb[BKD_CTRL_HOLDBACK_BIT/8]) begin
          ctrl_holdback_q <= apb_pwdata[BKD_CTRL_HOLDBACK_BIT];
          ctrl_par_en_q   <= apb_pwdata[BKD_CTRL_PAR_EN_BIT];
        end
        if (apb_pstrb[BKD_CTRL_PAR_N_LSB/8] && par_n_legal) begin
          ctrl_par_n_q <= par_n_write;
        end
      end
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      retry_replay_limit_q  <= BKD_RETRY_CTRL_REPLAY_LIMIT_RESET;
      retry_retrain_limit_q <= BKD_RETRY_CTRL_RETRAIN_LIMIT_RESET;
      retry_flit_time_q     <= FLIT_TIME_RESET;
    end else if (wr && hit_retry) begin
      if (apb_pstrb[BKD_RETRY_CTRL_REPLAY_LIMIT_LSB/8]) begin
        retry_replay_limit_q <=
            apb_pwdata[BKD_RETRY_CTRL_REPLAY_LIMIT_LSB+:BKD_RETRY_CTRL_REPLAY_LIMIT_W];
      end
      if (apb_pstrb[BKD_RETRY_CTRL_RETRAIN_LIMIT_LSB/8]) begin
        retry_retrain_limit_q <=
            apb_pwdata[BKD_RETRY_CTRL_RETRAIN_LIMIT_LSB+:BKD_RETRY_CTRL_RETRAIN_LIMIT_W];
      end
      if (apb_pstrb[BKD_RETRY_CTRL_FLIT_TIME_LSB/8] && (flit_time_write != 5'd0)) begin
        retry_flit_time_q <= flit_time_write;
      end
    end
  end

  // ==========================================================================
  // Error status, masks and logs
  // ==========================================================================
  reg  [BKD_UE_W-1:0] ue_status_q;
  reg  [BKD_UE_W-1:0] ue_mask_q;
  reg  [BKD_CE_W-1:0] ce_status_q;
  reg  [BKD_CE_W-1:0] ce_mask_q;
  wire [BKD_UE_W-1:0] ue_clear;
  wire [BKD_CE_W-1:0] ce_clear;

  assign ue_clear = (wr && hit_ue_status) ? (apb_pwdata[BKD_UE_W-1:0] & byte_mask[BKD_UE_W-1:0]) :
                                            {BKD_UE_W{1'b0}};
  assign ce_clear = (wr && hit_ce_status) ? (apb_pwdata[BKD_CE_W-1:0] & byte_mask[BKD_CE_W-1:0]) :
                                            {BKD_CE_W{1'b0}};

  // A new event wins over its clear
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      ue_status_q <= BKD_UE_STATUS_RESET[BKD_UE_W-1:0];
      ce_status_q <= BKD_CE_STATUS_RESET[BKD_CE_W-1:0];
      ue_mask_q   <= BKD_UE_MASK_RESET[BKD_UE_W-1:0];
      ce_mask_q   <= BKD_CE_MASK_RESET[BKD_CE_W-1:0];
    end else begin
      ue_status_q <= (ue_status_q & ~ue_clear) | ue_event;
      ce_status_q <= (ce_status_q & ~ce_clear) | ce_event;
      if (wr && hit_ue_mask) begin
        ue_mask_q <= (ue_mask_q & ~byte_mask[BKD_UE_W-1:0]) |
                     (apb_pwdata[BKD_UE_W-1:0] & byte_mask[BKD_UE_W-1:0]);
      end
      if (wr && hit_ce_mask) begin
        ce_mask_q <= (ce_mask_q & ~byte_mask[BKD_CE_W-1:0]) |
                     (apb_pwdata[BKD_CE_W-1:0] & byte_mask[BKD_CE_W-1:0]);
      end
    end
  end

  // Lowest event bit of each class
  reg     [2:0] ue_first;
  reg     [2:0] ce_first;
  integer       bit_index;

  always @(*) begin
    ue_first = 3'd0;
    for (bit_index = BKD_UE_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (ue_event[bit_index]) begin
        ue_first = bit_index[2:0];
      end
    end
    ce_first = 3'd0;
    for (bit_index = BKD_CE_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (ce_event[bit_index]) begin
        ce_first = bit_index[2:0];
      end
    end
  end

  reg         ue_log_valid_q;
  reg  [ 2:0] ue_log_err_q;
  reg  [15:0] ue_log_hdr_q;
  reg         ce_log_valid_q;
  reg  [ 2:0] ce_log_err_q;
  reg  [15:0] ce_log_hdr_q;
  wire        ue_log_release;
  wire        ce_log_release;
  wire        ue_log_open;
  wire        ce_log_open;

  // Correctable vectors widened to the 3-bit index range
  wire [ 7:0] ce_clear_wide;
  wire [ 7:0] ce_hdr_events_wide;

  assign ce_clear_wide      = {{(8 - BKD_CE_W) {1'b0}}, ce_clear};
  assign ce_hdr_events_wide = {{(8 - BKD_CE_W) {1'b0}}, BKD_CE_HDR_EVENTS};

  assign ue_log_release     = ue_log_valid_q && ue_clear[ue_log_err_q];
  assign ce_log_release     = ce_log_valid_q && ce_clear_wide[ce_log_err_q];
  assign ue_log_open        = !ue_log_valid_q || ue_log_release;
  assign ce_log_open        = !ce_log_valid_q || ce_log_release;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      ue_log_valid_q <= 1'b0;
      ue_log_err_q   <= 3'd0;
      ue_log_hdr_q   <= 16'h0000;
      ce_log_valid_q <= 1'b0;
      ce_log_err_q   <= 3'd0;
      ce_log_hdr_q   <= 16'h0000;
    end else begin
      if (ue_log_open && (|ue_event)) begin
        ue_log_valid_q <= 1'b1;
        ue_log_err_q   <= ue_first;
        ue_log_hdr_q   <= BKD_UE_HDR_EVENTS[ue_first] ? ue_hdr : 16'h0000;
      end else if (ue_log_release) begin
        ue_log_valid_q <= 1'b0;
        ue_log_err_q   <= 3'd0;
        ue_log_hdr_q   <= 16'h0000;
      end
      if (ce_log_open && (|ce_event)) begin
        ce_log_valid_q <= 1'b1;
        ce_log_err_q   <= ce_first;
        ce_log_hdr_q   <= ce_hdr_events_wide[ce_first] ? ce_hdr : 16'h0000;
      end else if (ce_log_release) begin
        ce_log_valid_q <= 1'b0;
        ce_log_err_q   <= 3'd0;
        ce_log_hdr_q   <= 16'h0000;
      end
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  wire irq_ue;
  wire irq_ce;

  assign irq_ue = |(ue_status_q & ~ue_mask_q);
  assign irq_ce = |(ce_status_q & ~ce_mask_q);
  assign irq    = irq_ue || irq_ce;

  // ==========================================================================
  // Counters
  // ==========================================================================
  wire [    BKD_CNT_NUM*BKD_CNT_W-1:0] cnt_value;
  wire [BKD_CNT_MODULES*BKD_CNT_W-1:0] cnt_mod_value;

  genvar counter;
  generate
    for (counter = 0; counter < BKD_CNT_NUM; counter = counter + 1) begin : g_cnt
      localparam [31:0] INDEX = counter;
      localparam [11:0] OFFSET = BKD_REG_CNT_BASE + {INDEX[9:0], 2'b00};

      bkd_csr_cnt #(
          .INC_W(BKD_CNT_INC_W),
          .CNT_W(BKD_CNT_W)
      ) u_cnt (
          .lclk (lclk),
          .rst_n(rst_n),
          .inc  (cnt_inc[counter*BKD_CNT_INC_W+:BKD_CNT_INC_W]),
          .clear(wr && (addr == OFFSET)),
          .count(cnt_value[counter*BKD_CNT_W+:BKD_CNT_W])
      );
    end

    for (counter = 0; counter < BKD_CNT_MODULES; counter = counter + 1) begin : g_cnt_mod
      localparam [31:0] INDEX = counter;
      localparam [11:0] OFFSET = BKD_REG_CNT_MOD_BASE + {INDEX[9:0], 2'b00};

      if (counter < MODULES) begin : g_on
        bkd_csr_cnt #(
            .INC_W(1),
            .CNT_W(BKD_CNT_W)
        ) u_cnt (
            .lclk (lclk),
            .rst_n(rst_n),
            .inc  (par_err_module[counter]),
            .clear(wr && (addr == OFFSET)),
            .count(cnt_mod_value[counter*BKD_CNT_W+:BKD_CNT_W])
        );
      end else begin : g_off
        assign cnt_mod_value[counter*BKD_CNT_W+:BKD_CNT_W] = {BKD_CNT_W{1'b0}};
      end
    end
  endgenerate

  // ==========================================================================
  // Read data
  // ==========================================================================
  wire    [ 3:0] lsm1_state;
  wire    [ 2:0] cnt_index;
  wire    [ 1:0] cnt_mod_index;
  reg     [31:0] read_word;
  integer        cnt_sel;

  assign lsm1_state = (STACKS == 2) ? lsm_state[4*STACKS-1-:4] : BKD_ST_RESET;

  reg [31:0] cap0_word;
  reg [31:0] cap1_word;
  reg [31:0] status_word;

  always @(*) begin
    cap0_word = 32'h0000_0000;
    cap0_word[BKD_CAP0_RDI_BYTES_LSB+:BKD_CAP0_RDI_BYTES_W] =
        RDI_BYTES_WORD[BKD_CAP0_RDI_BYTES_W-1:0];
    cap0_word[BKD_CAP0_MODULES_LSB+:BKD_CAP0_MODULES_W] = MODULES_WORD[BKD_CAP0_MODULES_W-1:0];
    cap0_word[BKD_CAP0_STACKS_LSB+:BKD_CAP0_STACKS_W] = STACKS_WORD[BKD_CAP0_STACKS_W-1:0];

    cap1_word = 32'h0000_0000;
    cap1_word[BKD_CAP1_RETRY_DEPTH_LSB+:BKD_CAP1_RETRY_DEPTH_W] =
        RETRY_DEPTH_WORD[BKD_CAP1_RETRY_DEPTH_W-1:0];
    cap1_word[BKD_CAP1_FMT_SUP_LSB+:BKD_CAP1_FMT_SUP_W] = BKD_CAP1_FMT_SUP_VALUE;
    cap1_word[BKD_CAP1_MUX_SUP_BIT] = MUX_BUILD;

    status_word = 32'h0000_0000;
    status_word[BKD_STATUS_RDI_STS_LSB+:BKD_STATUS_RDI_STS_W] = lsm_rdi_sts;
    status_word[BKD_STATUS_LSM0_LSB+:BKD_STATUS_LSM_W] = lsm_state[3:0];
    status_word[BKD_STATUS_LSM1_LSB+:BKD_STATUS_LSM_W] = lsm1_state;
    status_word[BKD_STATUS_PEX_DONE_BIT] = pex_done;
    status_word[BKD_STATUS_FMT_LSB+:BKD_STATUS_FMT_W] = cfg_fmt;
    status_word[BKD_STATUS_RETRY_BIT] = cfg_retry;
    status_word[BKD_STATUS_STACK_EN_LSB+:BKD_STATUS_STACK_EN_W] = cfg_stack_en;
    status_word[BKD_STATUS_THROTTLE_LSB+:BKD_STATUS_THROTTLE_W] = cfg_throttle;
    status_word[BKD_STATUS_PAR_TX_BIT] = cfg_par_tx;
    status_word[BKD_STATUS_PAR_RX_BIT] = cfg_par_rx;
  end

  assign cnt_index     = addr[4:2] - BKD_REG_CNT_BASE[4:2];
  assign cnt_mod_index = addr[3:2];

  always @(*) begin
    read_word = 32'h0000_0000;
    if (hit_cap0) begin
      read_word = cap0_word;
    end else if (hit_cap1) begin
      read_word = cap1_word;
    end else if (hit_ctrl) begin
      read_word = ctrl_word;
    end else if (hit_retry) begin
      read_word = retry_word;
    end else if (hit_status) begin
      read_word = status_word;
    end else if (hit_ue_status) begin
      read_word[BKD_UE_W-1:0] = ue_status_q;
    end else if (hit_ue_mask) begin
      read_word[BKD_UE_W-1:0] = ue_mask_q;
    end else if (hit_ue_log) begin
      read_word[BKD_LOG_VALID_BIT]              = ue_log_valid_q;
      read_word[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W] = ue_log_err_q;
      read_word[BKD_LOG_HDR_LSB+:BKD_LOG_HDR_W] = ue_log_hdr_q;
    end else if (hit_ce_status) begin
      read_word[BKD_CE_W-1:0] = ce_status_q;
    end else if (hit_ce_mask) begin
      read_word[BKD_CE_W-1:0] = ce_mask_q;
    end else if (hit_ce_log) begin
      read_word[BKD_LOG_VALID_BIT]              = ce_log_valid_q;
      read_word[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W] = ce_log_err_q;
      read_word[BKD_LOG_HDR_LSB+:BKD_LOG_HDR_W] = ce_log_hdr_q;
    end else if (hit_irq) begin
      read_word[BKD_IRQ_STATUS_UE_BIT] = irq_ue;
      read_word[BKD_IRQ_STATUS_CE_BIT] = irq_ce;
    end else if (hit_cnt) begin
      for (cnt_sel = 0; cnt_sel < BKD_CNT_NUM; cnt_sel = cnt_sel + 1) begin
        if (cnt_index == cnt_sel[2:0]) begin
          read_word = cnt_value[cnt_sel*BKD_CNT_W+:BKD_CNT_W];
        end
      end
    end else if (hit_cnt_mod) begin
      for (cnt_sel = 0; cnt_sel < BKD_CNT_MODULES; cnt_sel = cnt_sel + 1) begin
        if (cnt_mod_index == cnt_sel[1:0]) begin
          read_word = cnt_mod_value[cnt_sel*BKD_CNT_W+:BKD_CNT_W];
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // PREADY follows the synchronized reset, so no access completes in reset and
  // the first access phase after release has no wait state.
  assign apb_pready        = rst_n;
  assign apb_prdata        = (access && !apb_pwrite) ? read_word : 32'h0000_0000;
  assign apb_pslverr       = access && (!mapped || (apb_pwrite && read_only));

  assign csr_fmt_en        = ctrl_fmt_en_q;
  assign csr_retry_en      = ctrl_retry_en_q;
  assign csr_mux_en        = ctrl_mux_en_q;
  assign csr_stack_half    = ctrl_stack_half_q;
  assign csr_holdback      = ctrl_holdback_q;
  assign csr_par_en        = ctrl_par_en_q;
  assign csr_par_n         = ctrl_par_n_q;
  assign csr_sw_retrain    = ctrl_sw_retrain_q;
  assign csr_replay_limit  = retry_replay_limit_q;
  assign csr_retrain_limit = retry_retrain_limit_q;
  assign csr_flit_time     = retry_flit_time_q;

  // PPROT and the byte address are not decoded
  wire csr_unused;

  assign csr_unused = &{1'b0, apb_pprot, apb_paddr[1:0]};

endmodule
