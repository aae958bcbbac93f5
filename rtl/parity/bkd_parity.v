// ============================================================================
// bkd_parity.v : runtime parity insertion and check
// ============================================================================

module bkd_parity (
    lclk,
    rst_n,
    cfg_run,
    cfg_tx_run,
    cfg_par_tx,
    cfg_par_rx,
    cfg_par_n,
    par_tx_mask,
    par_tx_mask_step,
    par_tx_mask_hold,
    par_tx_shift,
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
  localparam integer GROUPS = (MODULES >= 4) ? 4 : (MODULES >= 2) ? 2 : 1;

  input wire lclk;
  input wire rst_n;
  input wire cfg_run;
  input wire cfg_tx_run;
  input wire cfg_par_tx;
  input wire cfg_par_rx;
  input wire [2:0] cfg_par_n;
  output wire [S-1:0] par_tx_mask;
  output wire [S-1:0] par_tx_mask_step;
  output wire [S-1:0] par_tx_mask_hold;
  output wire par_tx_shift;
  input wire txp_load;
  input wire [S*BKD_BLOCK_BITS-1:0] txp_next_data;
  output wire [S*BKD_BLOCK_BITS-1:0] par_tx_data;
  input wire rxu_beat_valid_u0;
  input wire [W-1:0] rxu_beat_data_u0;
  output wire [S-1:0] par_rx_mask;
  output wire [MODULES-1:0] par_err_module;

  // ==========================================================================
  // Group count
  // ==========================================================================
  // N above the module count is not legal. It is cut to the largest legal
  // value so that both ends still agree on a window.
  wire [2:0] par_groups = ((cfg_par_n == 3'd4) && (GROUPS >= 4)) ? 3'd4 :
      ((cfg_par_n >= 3'd2) && (GROUPS >= 2)) ? 3'd2 : 3'd1;

  // ==========================================================================
  // Transmit
  // ==========================================================================
  // The transmit window counts from the transmit start, which can follow the
  // receive start by a sideband latency. With fewer parity blocks than lanes,
  // every window moves the flit grid against the beat grid.
  localparam [3:0] S_SIZED = S[3:0];
  assign par_tx_shift = cfg_tx_run && cfg_par_tx && ({1'b0, par_groups} < S_SIZED);

  wire [S*BKD_BLOCK_BYTES-1:0] par_tx_bits;

  bkd_parity_win #(
      .S     (S),
      .GROUPS(GROUPS)
  ) u_tx_win (
      .lclk         (lclk),
      .rst_n        (rst_n),
      .win_run      (cfg_tx_run && cfg_par_tx),
      .win_groups   (par_groups),
      .win_step     (txp_load),
      .win_beat     (txp_next_data),
      .win_mask     (par_tx_mask),
      .win_mask_step(par_tx_mask_step),
      .win_mask_hold(par_tx_mask_hold),
      .win_bits     (par_tx_bits)
  );

  // Only bit 0 of a parity byte carries parity
  genvar byte_index;
  generate
    for (
        byte_index = 0; byte_index < S * BKD_BLOCK_BYTES; byte_index = byte_index + 1
    ) begin : g_tx_byte
      assign par_tx_data[byte_index*8+:8] = {7'd0, par_tx_bits[byte_index]};
    end
  endgenerate

  // ==========================================================================
  // Receive
  // ==========================================================================
  wire [S*BKD_BLOCK_BYTES-1:0] par_rx_bits;
  wire [                S-1:0] par_rx_mask_step;
  wire [                S-1:0] par_rx_mask_hold;

  bkd_parity_win #(
      .S     (S),
      .GROUPS(GROUPS)
  ) u_rx_win (
      .lclk         (lclk),
      .rst_n        (rst_n),
      .win_run      (cfg_run && cfg_par_rx),
      .win_groups   (par_groups),
      .win_step     (rxu_beat_valid_u0),
      .win_beat     (rxu_beat_data_u0),
      .win_mask     (par_rx_mask),
      .win_mask_step(par_rx_mask_step),
      .win_mask_hold(par_rx_mask_hold),
      .win_bits     (par_rx_bits)
  );

  (* unused *)wire                         par_rx_next_unused = ^{par_rx_mask_step, par_rx_mask_hold};

  // Bits 7:1 of a received parity byte are not checked
  wire [S*BKD_BLOCK_BYTES-1:0] par_rx_wrong;

  generate
    for (
        byte_index = 0; byte_index < S * BKD_BLOCK_BYTES; byte_index = byte_index + 1
    ) begin : g_rx_byte
      assign par_rx_wrong[byte_index] = rxu_beat_valid_u0 && par_rx_mask[byte_index/BKD_BLOCK_BYTES] &&
          (rxu_beat_data_u0[byte_index*8] != par_rx_bits[byte_index]);
    end
  endgenerate

  // Beat byte b is carried by module b*MODULES/RDI_BYTES
  reg     [MODULES-1:0] par_err_comb;
  reg     [MODULES-1:0] par_err_q;
  integer               module_index;
  integer               beat_byte;

  always @(*) begin
    par_err_comb = {MODULES{1'b0}};
    for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin
      for (beat_byte = 0; beat_byte < RDI_BYTES; beat_byte = beat_byte + 1) begin
        if ((beat_byte * MODULES) / RDI_BYTES == module_index) begin
          par_err_comb[module_index] = par_err_comb[module_index] | par_rx_wrong[beat_byte];
        end
      end
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      par_err_q <= {MODULES{1'b0}};
    end else begin
      par_err_q <= par_err_comb & {MODULES{cfg_run && cfg_par_rx}};
    end
  end

  assign par_err_module = par_err_q;

endmodule
