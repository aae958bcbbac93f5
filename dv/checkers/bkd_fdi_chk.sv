// ============================================================================
// bkd_fdi_chk.sv : FDI queue assertions
// ============================================================================

module bkd_fdi_chk #(
    parameter int RDI_BYTES = 256
) (
    input logic                    lclk,
    input logic                    rst_n,
    input logic [             2:0] cfg_fmt,
    input logic                    lsm_tx_en,
    input logic                    lsm_flush,
    input logic                    fdi_lp_valid,
    input logic [ RDI_BYTES*8-1:0] fdi_lp_data,
    input logic                    fdi_pl_ready,
    input logic                    fdi_pl_valid,
    input logic [RDI_BYTES/64-1:0] fdi_pl_lanes,
    input logic [ RDI_BYTES*8-1:0] fdi_pl_data,
    input logic                    fdi_lp_ready,
    input logic                    fdi_pl_error,
    input logic [             3:0] txq_count,
    input logic [             2:0] txq_pop,
    input logic                    rxq_wr,
    input logic [             3:0] rxq_lanes,
    input logic                    rxq_room,
    input logic                    fdi_ue_tx_hdr,
    input logic [            15:0] fdi_ue_hdr,
    input logic [             3:0] tx_vis,
    input logic [             1:0] tx_part,
    input logic [             2:0] tx_rd_idx,
    input logic [             2:0] tx_wr_idx,
    input logic [             3:0] rx_count
);

  localparam int S = RDI_BYTES / 64;
  localparam int BEATS = 4 / S;
  localparam int TXQ_BLOCKS = 8;
  localparam int RXQ_ROWS = 8;

  wire fmt_flit = cfg_fmt inside {3'd3, 3'd4, 3'd5, 3'd6};
  wire fmt_raw = (cfg_fmt == 3'd1);
  wire tx_xfer = fdi_lp_valid && fdi_pl_ready;

  // ==========================================================================
  // Transmit shadow: transfers of the current flit and its header
  // ==========================================================================
  int tx_beat;
  logic [15:0] tx_hdr_first;

  wire  [15:0] tx_hdr_now = (cfg_fmt == 3'd3) ? fdi_lp_data[(S-1)*512+44*8+:16] :
      (tx_beat == 0) ? fdi_lp_data[15:0] : tx_hdr_first;
  wire tx_flit_end = tx_xfer && fmt_flit && (tx_beat == BEATS - 1);
  wire tx_bad = (tx_hdr_now[7:6] == 2'b00);

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      tx_beat      <= 0;
      tx_hdr_first <= '0;
    end else if (lsm_flush) begin
      tx_beat <= 0;
    end else if (tx_xfer && fmt_flit) begin
      if (tx_beat == 0) tx_hdr_first <= fdi_lp_data[15:0];
      tx_beat <= (tx_beat == BEATS - 1) ? 0 : tx_beat + 1;
    end
  end

  // ==========================================================================
  // Transmit queue
  // ==========================================================================
  a_tx_ready_off :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (!lsm_tx_en || lsm_flush || !(fmt_flit || fmt_raw)) |-> !fdi_pl_ready);

  a_tx_no_overflow :
  assert property (@(posedge lclk) disable iff (!rst_n)
      tx_xfer |-> int'(tx_vis) + int'(tx_part) + S <= TXQ_BLOCKS);

  a_tx_bounds :
  assert property (@(posedge lclk) disable iff (!rst_n) int'(tx_vis) + int'(tx_part) <= TXQ_BLOCKS);

  a_tx_count_port :
  assert property (@(posedge lclk) disable iff (!rst_n) txq_count == tx_vis);

  a_tx_pop_visible :
  assert property (@(posedge lclk) disable iff (!rst_n) txq_pop <= txq_count);

  a_tx_pop_size :
  assert property (@(posedge lclk) disable iff (!rst_n) txq_pop == 3'd0 || txq_pop == 3'(S));

  a_tx_aligned :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (int'(tx_rd_idx) % S == 0) && (int'(tx_wr_idx) % S == 0));

  // A whole flit is visible in the cycle after its last transfer
  a_tx_commit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      tx_flit_end && !tx_bad && !lsm_flush |=>
      lsm_flush || (txq_count == $past(
      txq_count
  ) - $past(
      txq_pop
  ) + 4'd4));

  a_tx_drop :
  assert property (@(posedge lclk) disable iff (!rst_n)
      tx_flit_end && tx_bad && !lsm_flush |=>
      fdi_ue_tx_hdr && fdi_pl_error && (fdi_ue_hdr == $past(
      tx_hdr_now
  )) && (txq_count == $past(
      txq_count
  ) - $past(
      txq_pop
  )));

  a_tx_raw :
  assert property (@(posedge lclk) disable iff (!rst_n)
      tx_xfer && fmt_raw && !lsm_flush |=>
      lsm_flush || (txq_count == $past(
      txq_count
  ) - $past(
      txq_pop
  ) + 4'(S)));

  a_tx_ue_only_on_drop :
  assert property (@(posedge lclk) disable iff (!rst_n) fdi_ue_tx_hdr |-> $past(
      tx_flit_end && tx_bad
  ));

  a_tx_ue_hdr :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fdi_ue_tx_hdr |-> fdi_ue_hdr[7:6] == 2'b00 && fdi_pl_error);

  a_tx_flush :
  assert property (@(posedge lclk) disable iff (!rst_n) lsm_flush |=> txq_count == 4'd0);

  // ==========================================================================
  // Receive FIFO
  // ==========================================================================
  a_rx_no_overflow :
  assert property (@(posedge lclk) disable iff (!rst_n) rxq_wr && !lsm_flush |-> rx_count < RXQ_ROWS);

  a_rx_bounds :
  assert property (@(posedge lclk) disable iff (!rst_n) rx_count <= RXQ_ROWS);

  a_rx_room_safe :
  assert property (@(posedge lclk) disable iff (!rst_n) rxq_room |-> rx_count <= RXQ_ROWS - 2);

  a_rx_room_given :
  assert property (@(posedge lclk) disable iff (!rst_n) $past(
      rst_n
  ) && (rx_count <= RXQ_ROWS - 2) |-> rxq_room);

  a_rx_no_underflow :
  assert property (@(posedge lclk) disable iff (!rst_n) fdi_pl_valid |-> rx_count != 0);

  a_rx_valid :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !lsm_flush && (rx_count != 0) |-> fdi_pl_valid);

  a_rx_one_register :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxq_wr && (rx_count == 0) && !lsm_flush |=> lsm_flush || fdi_pl_valid);

  a_rx_hold :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fdi_pl_valid && !fdi_lp_ready |=>
      lsm_flush || (fdi_pl_valid && $stable(
      fdi_pl_data
  ) && $stable(
      fdi_pl_lanes
  )));

  a_rx_lanes :
  assert property (@(posedge lclk) disable iff (!rst_n) fdi_pl_valid |-> fdi_pl_lanes[0]);

  a_rx_write_lanes :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxq_wr |-> rxq_lanes inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_rx_flush :
  assert property (@(posedge lclk) disable iff (!rst_n) lsm_flush |=> rx_count == 4'd0);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_tx_drop :
  cover property (@(posedge lclk) disable iff (!rst_n) fdi_ue_tx_hdr);

  c_tx_full :
  cover property (@(posedge lclk) disable iff (!rst_n) tx_vis == 4'(TXQ_BLOCKS));

  c_rx_full :
  cover property (@(posedge lclk) disable iff (!rst_n) rx_count == 4'(RXQ_ROWS));

  c_rx_stall :
  cover property (@(posedge lclk) disable iff (!rst_n) fdi_pl_valid && !fdi_lp_ready [* 4]);

  c_rx_no_room :
  cover property (@(posedge lclk) disable iff (!rst_n) !rxq_room);

endmodule
