// ============================================================================
// bkd_retx_hs.v : sequence-number handshake and its NOP spacing
// ============================================================================

module bkd_retx_hs (
    lclk,
    rst_n,
    cfg_run,
    dp_start,
    lsm_clear,
    rtx_on,
    rtx_f2,
    rtx_f3,
    rtx_flit_time,
    rtx_flit_cnt,
    rtx_ack,
    rtx_escalated,
    arb_valid_a1,
    arb_lanes_a1,
    arb_kind_a1,
    arb_hs_a1,
    rdi_xfer,
    txp_hs_p1,
    rtx_hs,
    rtx_hs_nop,
    rtx_hs_exit,
    rtx_hs_timeout
);

  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer RTX_BEATS = (S > BKD_FLIT_BLOCKS) ? 1 : BKD_FLIT_BLOCKS / S;
  localparam integer SLOT1 = (S == 8) ? 4 : 0;
  localparam [7:0] RTX_HS_FLITS = BKD_HS_TIMEOUT[7:0];
  localparam [5:0] RTX_HDR_BEATS = RTX_BEATS[5:0] - 6'd1;

  input wire lclk;
  input wire rst_n;
  input wire cfg_run;
  input wire dp_start;
  input wire lsm_clear;
  input wire rtx_on;
  input wire rtx_f2;
  input wire rtx_f3;
  input wire [4:0] rtx_flit_time;
  input wire [3:0] rtx_flit_cnt;
  input wire rtx_ack;
  input wire rtx_escalated;
  input wire arb_valid_a1;
  input wire [S-1:0] arb_lanes_a1;
  input wire [2*S-1:0] arb_kind_a1;
  input wire [S-1:0] arb_hs_a1;
  input wire rdi_xfer;
  input wire [S-1:0] txp_hs_p1;
  output wire rtx_hs;
  output wire rtx_hs_nop;
  output wire rtx_hs_exit;
  output wire rtx_hs_timeout;

  reg          rtx_hs_q;
  reg          rtx_hs_nop_q;
  reg  [  7:0] rtx_hs_flits_q;

  // ==========================================================================
  // Handshake NOPs on the arbiter output
  // ==========================================================================
  // Format 2 counts only the marked NOPs of the handshake, because every
  // handshake beat is filled to its credit with unmarked NOPs. A 512-byte
  // beat of the 256-byte formats counts its marked slots.
  wire [S-1:0] rtx_hs_lanes;
  wire [  3:0] rtx_hs_f2;
  wire [  3:0] rtx_hs_pair;
  wire [  3:0] rtx_hs_cnt;

  genvar lane;
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_lane
      assign rtx_hs_lanes[lane] = arb_lanes_a1[lane] && arb_hs_a1[lane] &&
                                  (arb_kind_a1[2*lane+:2] == BKD_KIND_NOP);
    end
  endgenerate

  assign rtx_hs_f2 = hs_count(rtx_hs_lanes & {S{arb_valid_a1}});
  assign rtx_hs_pair = {
    2'b00,
    rtx_hs_lanes[0] && rtx_hs_lanes[SLOT1] && arb_valid_a1,
    (rtx_hs_lanes[0] != rtx_hs_lanes[SLOT1]) && arb_valid_a1
  };
  assign rtx_hs_cnt = rtx_f2 ? rtx_hs_f2 : (S == 8) ? rtx_hs_pair : rtx_flit_cnt;

  // ==========================================================================
  // Handshake NOP headers on the RDI
  // ==========================================================================
  // The packer tags the RDI lane that holds a handshake NOP header. The tag
  // is used instead of the header bits, which payload or parity can repeat.
  wire rtx_rdi_hs = rdi_xfer && (|txp_hs_p1);

  // ==========================================================================
  // Exit and timeout
  // ==========================================================================
  assign rtx_hs_exit = rtx_hs_q && rtx_ack;
  assign rtx_hs_timeout = rtx_hs_q && !rtx_ack && (rtx_hs_cnt != 4'd0) && !rtx_escalated &&
                          (rtx_hs_flits_q < RTX_HS_FLITS) &&
                          ({1'b0, rtx_hs_flits_q} + {5'd0, rtx_hs_cnt} >= {1'b0, RTX_HS_FLITS});

  // ==========================================================================
  // NOP requests
  // ==========================================================================
  // A request waits until the previous handshake NOP has left on the RDI and
  // 4 flit times less 4 lclk have passed, because a request takes at least
  // 4 lclk to reach the RDI. In Format 3 the header leaves in the last beat
  // of its flit, so the wait is shortened by the beats ahead of it.
  reg        rtx_hs_wait_q;
  reg  [5:0] rtx_hs_gap_q;
  reg  [5:0] rtx_hs_count_q;

  wire [5:0] rtx_hs_period;
  wire [5:0] rtx_hs_lead;
  wire [5:0] rtx_hs_gap;
  wire       rtx_hs_fast;
  wire       rtx_hs_left;
  wire       rtx_hs_req;

  assign rtx_hs_period = {rtx_flit_time, 1'b0};
  assign rtx_hs_lead = rtx_f3 ? 6'd4 + RTX_HDR_BEATS : 6'd4;
  assign rtx_hs_fast = (rtx_hs_period <= rtx_hs_lead);
  assign rtx_hs_gap = rtx_hs_fast ? 6'd0 : rtx_hs_period - rtx_hs_lead - 6'd1;
  assign rtx_hs_left = rtx_hs_wait_q && rtx_rdi_hs;
  assign rtx_hs_req = rtx_hs_q && !rtx_hs_exit && (rtx_hs_count_q >= rtx_hs_period - 6'd1) &&
                      ((!rtx_hs_wait_q && (rtx_hs_gap_q == 6'd0)) ||
                       (rtx_hs_left && rtx_hs_fast));

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_hs_q       <= 1'b0;
      rtx_hs_nop_q   <= 1'b0;
      rtx_hs_flits_q <= 8'd0;
      rtx_hs_count_q <= 6'd0;
      rtx_hs_wait_q  <= 1'b0;
      rtx_hs_gap_q   <= 6'd0;
    end else if (lsm_clear || !cfg_run) begin
      rtx_hs_q       <= 1'b0;
      rtx_hs_nop_q   <= 1'b0;
      rtx_hs_flits_q <= 8'd0;
      rtx_hs_count_q <= 6'd0;
      rtx_hs_wait_q  <= 1'b0;
      rtx_hs_gap_q   <= 6'd0;
    end else if (dp_start) begin
      rtx_hs_q       <= rtx_on;
      rtx_hs_nop_q   <= rtx_on;
      rtx_hs_flits_q <= 8'd0;
      rtx_hs_count_q <= 6'd0;
      rtx_hs_wait_q  <= rtx_on;
      rtx_hs_gap_q   <= 6'd0;
    end else begin
      if (rtx_hs_exit) begin
        rtx_hs_q <= 1'b0;
      end

      rtx_hs_nop_q <= rtx_hs_req;

      if (rtx_hs_req) begin
        rtx_hs_count_q <= 6'd0;
      end else if (rtx_hs_count_q != 6'h3F) begin
        rtx_hs_count_q <= rtx_hs_count_q + 6'd1;
      end

      if (rtx_hs_req) begin
        rtx_hs_wait_q <= 1'b1;
      end else if (rtx_hs_left) begin
        rtx_hs_wait_q <= 1'b0;
      end

      if (rtx_hs_left) begin
        rtx_hs_gap_q <= rtx_hs_gap;
      end else if (rtx_hs_gap_q != 6'd0) begin
        rtx_hs_gap_q <= rtx_hs_gap_q - 6'd1;
      end

      if (rtx_hs_q && (rtx_hs_cnt != 4'd0) && (rtx_hs_flits_q < RTX_HS_FLITS)) begin
        rtx_hs_flits_q <= rtx_hs_flits_q + {4'd0, rtx_hs_cnt};
      end
    end
  end

  assign rtx_hs     = rtx_hs_q;
  assign rtx_hs_nop = rtx_hs_nop_q;

  function automatic [3:0] hs_count;
    input [S-1:0] bits;
    integer index;
    begin
      hs_count = 4'd0;
      for (index = 0; index < S; index = index + 1) begin
        hs_count = hs_count + {3'd0, bits[index]};
      end
    end
  endfunction

endmodule
