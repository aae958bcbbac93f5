// ============================================================================
// equiv_pex.sv : original and mutated bkd_pex from the same inputs
// ============================================================================

module equiv_pex (
    input logic        lclk,
    input logic        rst_n,
    input logic        rdi_pl_sb_ready,
    input logic        rdi_pl_sb_valid,
    input logic [31:0] rdi_pl_sb_data,
    input logic        lsm_sb_valid,
    input logic [31:0] lsm_sb_msg,
    input logic [ 3:0] lsm_rdi_sts,
    input logic        lsm_rdi_active,
    input logic        lsm_retrain,
    input logic        lsm_pm_exit,
    input logic        lsm_clear,
    input logic        dp_run,
    input logic        dp_start,
    input logic [ 5:0] csr_fmt_en,
    input logic        csr_retry_en,
    input logic        csr_mux_en,
    input logic [ 1:0] csr_stack_half,
    input logic        csr_holdback,
    input logic        csr_par_en,
    input logic [ 2:0] csr_par_n
);

  localparam int OUT_BITS = 1 + 32 + 1 + 1 + 32 + 1 + 3 + 1 + 2 + 2 + 1 + 1 + 3 + 1 + 1 + 1 + 1 + 1 +
      1 + 1 + 1 + 1;

  logic [OUT_BITS-1:0] original_out;
  logic [OUT_BITS-1:0] mutant_out;

`define EQUIV_PEX_PORTS(out) \
      .lclk             (lclk), \
      .rst_n            (rst_n), \
      .rdi_lp_sb_valid  (out[0]), \
      .rdi_lp_sb_data   (out[32:1]), \
      .rdi_pl_sb_ready  (rdi_pl_sb_ready), \
      .rdi_pl_sb_valid  (rdi_pl_sb_valid), \
      .rdi_pl_sb_data   (rdi_pl_sb_data), \
      .lsm_sb_valid     (lsm_sb_valid), \
      .lsm_sb_msg       (lsm_sb_msg), \
      .pex_sb_taken     (out[33]), \
      .pex_sb_sent      (out[89]), \
      .pex_lm_valid     (out[34]), \
      .pex_lm_msg       (out[66:35]), \
      .lsm_rdi_sts      (lsm_rdi_sts), \
      .lsm_rdi_active   (lsm_rdi_active), \
      .lsm_retrain      (lsm_retrain), \
      .lsm_pm_exit      (lsm_pm_exit), \
      .lsm_clear        (lsm_clear), \
      .dp_run           (dp_run), \
      .dp_start         (dp_start), \
      .csr_fmt_en       (csr_fmt_en), \
      .csr_retry_en     (csr_retry_en), \
      .csr_mux_en       (csr_mux_en), \
      .csr_stack_half   (csr_stack_half), \
      .csr_holdback     (csr_holdback), \
      .csr_par_en       (csr_par_en), \
      .csr_par_n        (csr_par_n), \
      .pex_done         (out[67]), \
      .cfg_fmt          (out[70:68]), \
      .cfg_retry        (out[71]), \
      .cfg_stack_en     (out[73:72]), \
      .cfg_throttle     (out[75:74]), \
      .cfg_par_tx       (out[76]), \
      .cfg_par_rx       (out[77]), \
      .cfg_par_n        (out[80:78]), \
      .pex_par_done     (out[81]), \
      .pex_par_first    (out[86]), \
      .pex_rx_run       (out[87]), \
      .pex_ue_timeout   (out[82]), \
      .pex_ue_par_timeout(out[88]), \
      .pex_ue_no_format (out[83]), \
      .pex_ce_parity_nak(out[84]), \
      .pex_ce_sb_unexp  (out[85])

  // The timers scale with LCLK_KHZ, as in the stall tests, to keep the proof short
  bkd_pex #(.LCLK_KHZ(50)) u_original (`EQUIV_PEX_PORTS(original_out));
  bkd_pex_mutant #(.LCLK_KHZ(50)) u_mutant (`EQUIV_PEX_PORTS(mutant_out));

  `undef EQUIV_PEX_PORTS

  // Reset state at the start
  logic started = 1'b0;
  logic rst_q = 1'b0;

  always_ff @(posedge lclk) begin
    started <= 1'b1;
    rst_q   <= rst_n;
  end

  // CTRL.HOLDBACK resets to 0 and a write reaches it two cycles after reset
  // at the earliest, so the first cycle after any reset sees it low.
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n && !rst_q) assume (!csr_holdback);
  end

  always_comb begin
    assert (original_out == mutant_out);
  end

endmodule
