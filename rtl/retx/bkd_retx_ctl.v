// ============================================================================
// bkd_retx_ctl.v : retry window, replay decisions and escalation
// ============================================================================

module bkd_retx_ctl (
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
    arb_kind_a1,
    arb_stack_a1,
    arb_seq_a1,
    arb_sof_a1,
    arb_eof_a1,
    rxs_ack_valid,
    rxs_ack_nak,
    rxs_ack_seq,
    rtx_next_seq,
    rtx_room,
    rtx_hs,
    rtx_hs_nop,
    rtx_retrain_req,
    rtx_empty,
    rtx_stack_pend,
    rtx_ce_replay,
    rtx_ue_retrain_limit,
    rtx_nak_rx_cnt,
    rtx_buf_en,
    rtx_decide,
    rtx_decide_now,
    rtx_old_seq,
    rtx_old_slot,
    rtx_new_seq,
    rtx_wr_open
);

  parameter integer RDI_BYTES = 256;
  parameter integer RETRY_DEPTH = 128;
  parameter integer STACKS = 2;

  `include "bkd_defs.vh"
  `include "bkd_retx.vh"

  localparam integer RTX_COUNT_W = 9;
  localparam integer RTX_WINDOW = (RETRY_DEPTH < BKD_MAX_UNACKED) ? RETRY_DEPTH : BKD_MAX_UNACKED;
  localparam [8:0] RTX_DEPTH_EXT = RTX_DEPTH_INT[8:0];
  localparam [8:0] RTX_TIMER_MAX = 9'h1FF;
  localparam [7:0] RTX_HS_FLITS = BKD_HS_TIMEOUT[7:0];

  // Room is given while two more flits fit when a flit is one beat, because
  // one flit may then already be on its way from the arbiter when the
  // registered room reaches it. Longer flits leave the arbiter time to see it.
  localparam integer RTX_BEATS = BKD_FLIT_BLOCKS * 64 / RDI_BYTES;
  localparam integer RTX_ROOM_INT = RTX_WINDOW - ((RTX_BEATS == 1) ? 2 : 1);
  localparam [RTX_COUNT_W-1:0] RTX_ROOM_MAX = RTX_ROOM_INT[RTX_COUNT_W-1:0];

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire cfg_retry;
  input wire cfg_run;
  input wire dp_start;
  input wire lsm_clear;
  input wire [3:0] csr_replay_limit;
  input wire [3:0] csr_retrain_limit;
  input wire [3:0] csr_flit_time;
  input wire arb_valid_a1;
  input wire [1:0] arb_kind_a1;
  input wire arb_stack_a1;
  input wire [7:0] arb_seq_a1;
  input wire arb_sof_a1;
  input wire arb_eof_a1;
  input wire rxs_ack_valid;
  input wire rxs_ack_nak;
  input wire [7:0] rxs_ack_seq;
  output wire [7:0] rtx_next_seq;
  output wire rtx_room;
  output wire rtx_hs;
  output wire rtx_hs_nop;
  output wire rtx_retrain_req;
  output wire rtx_empty;
  output wire [STACKS-1:0] rtx_stack_pend;
  output wire rtx_ce_replay;
  output wire rtx_ue_retrain_limit;
  output wire [2:0] rtx_nak_rx_cnt;
  output wire rtx_buf_en;
  output wire rtx_decide;
  output wire rtx_decide_now;
  output wire [7:0] rtx_old_seq;
  output wire [RTX_SLOT_W-1:0] rtx_old_slot;
  output wire [7:0] rtx_new_seq;
  output wire rtx_wr_open;

  // ==========================================================================
  // Mode
  // ==========================================================================
  wire rtx_fmt_256;
  wire rtx_bypass;
  wire rtx_on;

  assign rtx_fmt_256 = (cfg_fmt == BKD_FMT_STD_END) || (cfg_fmt == BKD_FMT_STD_START) ||
                       (cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL);
  assign rtx_bypass = !cfg_retry || (cfg_fmt == BKD_FMT_RAW);
  assign rtx_on = cfg_retry && rtx_fmt_256;

  // ==========================================================================
  // State
  // ==========================================================================
  reg  [            7:0] rtx_next_q;
  reg  [            7:0] rtx_base_q;
  reg  [            7:0] rtx_top_q;
  reg  [ RTX_SLOT_W-1:0] rtx_old_slot_q;
  reg  [RTX_COUNT_W-1:0] rtx_unacked_q;
  reg                    rtx_room_q;
  reg                    rtx_open_q;
  reg  [            7:0] rtx_open_seq_q;
  reg                    rtx_nak_valid_q;
  reg  [            7:0] rtx_nak_seq_q;
  reg  [            3:0] rtx_replay_cnt_q;
  reg  [            3:0] rtx_retrain_cnt_q;
  reg  [            8:0] rtx_timer_q;
  reg  [            3:0] rtx_tick_cnt_q;
  reg                    rtx_sent_q;
  reg                    rtx_hs_q;
  reg                    rtx_hs_nop_q;
  reg  [            7:0] rtx_hs_flits_q;
  reg  [            1:0] rtx_hs_ticks_q;
  reg                    rtx_retrain_req_q;
  reg                    rtx_ue_q;
  reg                    rtx_ce_replay_q;

  // ==========================================================================
  // Flits on the arbiter output
  // ==========================================================================
  wire                   rtx_new;
  wire                   rtx_new_sof;
  wire                   rtx_new_eof;
  wire                   rtx_flit_end;
  wire                   rtx_rollback;

  assign rtx_new      = arb_valid_a1 && (arb_kind_a1 == BKD_KIND_NEW) && rtx_on && cfg_run;
  assign rtx_new_sof  = rtx_new && arb_sof_a1;
  assign rtx_new_eof  = rtx_new && arb_eof_a1;
  assign rtx_flit_end = arb_valid_a1 && arb_eof_a1;

  // A flit cut off by the end of the datapath run gives its number back, so
  // the buffer never replays a half-written flit.
  assign rtx_rollback = rtx_open_q && !cfg_run;

  // ==========================================================================
  // Ack and Nak
  // ==========================================================================
  wire       rtx_ack;
  wire [7:0] rtx_ack_norm;
  wire [7:0] rtx_ack_dist;
  wire       rtx_ack_inside;
  wire       rtx_ack_at_base;
  wire       rtx_ack_at_top;
  wire       rtx_purge;
  wire [7:0] rtx_purge_cnt;
  wire       rtx_nonempty;
  wire       rtx_nak_repeat;

  assign rtx_ack = rxs_ack_valid && rtx_on && cfg_run;
  assign rtx_ack_norm = seq_norm(rxs_ack_seq);
  assign rtx_ack_dist = seq_dist(rxs_ack_seq, rtx_base_q);

  // The window runs from the last acknowledged number to the newest one sent,
  // both held normalized. Comparing against its two ends keeps the distance
  // subtract off the replay decision, which the arbiter's select waits for.
  assign rtx_ack_at_base = (rtx_ack_norm == rtx_base_q);
  assign rtx_ack_at_top = (rtx_ack_norm == rtx_top_q);
  assign rtx_ack_inside = (rtx_top_q >= rtx_base_q) ?
                          ((rtx_ack_norm >= rtx_base_q) && (rtx_ack_norm <= rtx_top_q)) :
                          ((rtx_ack_norm >= rtx_base_q) || (rtx_ack_norm <= rtx_top_q));
  assign rtx_purge = rtx_ack && rtx_ack_inside && !rtx_ack_at_base;
  assign rtx_purge_cnt = rtx_purge ? rtx_ack_dist : 8'd0;
  assign rtx_nonempty   = (rtx_purge ? !rtx_ack_at_top :
                           (rtx_unacked_q != {RTX_COUNT_W{1'b0}})) || rtx_new_sof;
  assign rtx_nak_repeat = rtx_nak_valid_q && (rtx_nak_seq_q == rtx_ack_norm);

  // ==========================================================================
  // Replay and retrain decisions
  // ==========================================================================
  wire       rtx_hs_exit;
  wire       rtx_hs_timeout;
  wire       rtx_nak_trig;
  wire       rtx_timer_trig;
  wire       rtx_counted;
  wire [3:0] rtx_replay_eff;
  wire [3:0] rtx_retrain_eff;
  wire       rtx_replay_full;
  wire       rtx_retrain_full;
  wire       rtx_hs_replay;
  wire       rtx_retrain_need;
  wire       rtx_nak_store;

  assign rtx_hs_exit = rtx_hs_q && rtx_ack;
  assign rtx_hs_timeout = rtx_hs_q && !rtx_ack && rtx_flit_end &&
                          (rtx_hs_flits_q == RTX_HS_FLITS - 8'd1);

  assign rtx_nak_trig = rtx_ack && rxs_ack_nak && rtx_ack_inside && !rtx_nak_repeat &&
                        rtx_nonempty && !rtx_hs_q;
  assign rtx_timer_trig = rtx_on && cfg_run && !rtx_hs_q && (rtx_timer_q >= BKD_REPLAY_TIMEOUT) &&
                          (rtx_unacked_q != {RTX_COUNT_W{1'b0}});
  assign rtx_counted = rtx_nak_trig || rtx_timer_trig;

  // A purge in the same cycle shows progress, so it clears both counts first.
  assign rtx_replay_eff = rtx_purge ? 4'd0 : rtx_replay_cnt_q;
  assign rtx_retrain_eff = rtx_purge ? 4'd0 : rtx_retrain_cnt_q;
  assign rtx_replay_full = (rtx_replay_eff >= csr_replay_limit);
  assign rtx_retrain_full = (rtx_retrain_eff >= csr_retrain_limit);

  assign rtx_hs_replay = rtx_hs_exit && rtx_nonempty;
  assign rtx_retrain_need = (rtx_counted && rtx_replay_full) || rtx_hs_timeout;
  assign rtx_decide = (rtx_counted && !rtx_replay_full) || rtx_hs_replay;
  assign rtx_nak_store = rtx_ack && rxs_ack_nak && rtx_ack_inside && !rtx_nak_repeat && !rtx_hs_q;

  // A timeout replay reads the buffer in its own cycle. This early start is
  // taken from registers only, to keep the Ack path off the bank address; an
  // Ack in the same cycle then only adds duplicates to the replay.
  assign rtx_decide_now = rtx_timer_trig && (rtx_replay_cnt_q < csr_replay_limit);

  // ==========================================================================
  // Window update
  // ==========================================================================
  wire [RTX_COUNT_W-1:0] rtx_unacked_keep;
  wire [RTX_COUNT_W-1:0] rtx_unacked_cut;
  wire [RTX_COUNT_W-1:0] rtx_unacked_next;
  wire                   rtx_room_next;
  wire [            8:0] rtx_slot_sum;
  wire [ RTX_SLOT_W-1:0] rtx_old_slot_next;

  // Both outcomes of a purge are formed ahead of the window compare, which
  // only selects between them.
  assign rtx_unacked_keep = rtx_unacked_q + {{(RTX_COUNT_W - 1) {1'b0}}, rtx_new_sof} -
                            {{(RTX_COUNT_W - 1) {1'b0}}, rtx_rollback};
  assign rtx_unacked_cut = rtx_unacked_keep - {1'b0, rtx_ack_dist};
  assign rtx_unacked_next = rtx_purge ? rtx_unacked_cut : rtx_unacked_keep;
  assign rtx_room_next = rtx_purge ? (rtx_unacked_cut <= RTX_ROOM_MAX) :
                                     (rtx_unacked_keep <= RTX_ROOM_MAX);

  // The sum is used only for a purge, whose count never exceeds the
  // unacknowledged count, so one subtract brings it back below RETRY_DEPTH.
  // It starts from the raw distance to keep the window compare off this path.
  assign rtx_slot_sum = {{(9 - RTX_SLOT_W) {1'b0}}, rtx_old_slot_q} + {1'b0, rtx_ack_dist};
  assign rtx_old_slot_next = (rtx_slot_sum >= RTX_DEPTH_EXT) ?
                             rtx_slot_sum[RTX_SLOT_W-1:0] - RTX_DEPTH_SLOT :
                             rtx_slot_sum[RTX_SLOT_W-1:0];

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_next_q     <= BKD_SEQ_FIRST;
      rtx_base_q     <= 8'd0;
      rtx_top_q      <= 8'd0;
      rtx_old_slot_q <= {RTX_SLOT_W{1'b0}};
      rtx_unacked_q  <= {RTX_COUNT_W{1'b0}};
      rtx_room_q     <= 1'b0;
      rtx_open_q     <= 1'b0;
      rtx_open_seq_q <= 8'd0;
    end else if (lsm_clear) begin
      rtx_next_q     <= BKD_SEQ_FIRST;
      rtx_base_q     <= 8'd0;
      rtx_top_q      <= 8'd0;
      rtx_old_slot_q <= {RTX_SLOT_W{1'b0}};
      rtx_unacked_q  <= {RTX_COUNT_W{1'b0}};
      rtx_room_q     <= 1'b0;
      rtx_open_q     <= 1'b0;
      rtx_open_seq_q <= 8'd0;
    end else begin
      if (rtx_rollback) begin
        rtx_next_q <= rtx_open_seq_q;
        rtx_top_q  <= seq_dec_norm(rtx_top_q);
      end else if (rtx_new_sof) begin
        rtx_next_q <= seq_inc(rtx_next_q);
        rtx_top_q  <= seq_inc_norm(rtx_top_q);
      end

      if (rtx_purge) begin
        rtx_base_q     <= rtx_ack_norm;
        rtx_old_slot_q <= rtx_old_slot_next;
      end

      rtx_unacked_q <= rtx_unacked_next;
      rtx_room_q    <= rtx_room_next;

      if (rtx_new_sof) begin
        rtx_open_seq_q <= arb_seq_a1;
      end
      if (!cfg_run || rtx_new_eof) begin
        rtx_open_q <= 1'b0;
      end else if (rtx_new_sof) begin
        rtx_open_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Counts and stored Nak
  // ==========================================================================
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_nak_valid_q   <= 1'b0;
      rtx_nak_seq_q     <= 8'd0;
      rtx_replay_cnt_q  <= 4'd0;
      rtx_retrain_cnt_q <= 4'd0;
      rtx_retrain_req_q <= 1'b0;
      rtx_ue_q          <= 1'b0;
      rtx_ce_replay_q   <= 1'b0;
    end else if (lsm_clear) begin
      rtx_nak_valid_q   <= 1'b0;
      rtx_nak_seq_q     <= 8'd0;
      rtx_replay_cnt_q  <= 4'd0;
      rtx_retrain_cnt_q <= 4'd0;
      rtx_retrain_req_q <= 1'b0;
      rtx_ue_q          <= 1'b0;
      rtx_ce_replay_q   <= 1'b0;
    end else begin
      if (dp_start) begin
        rtx_nak_valid_q <= 1'b0;
      end else if (rtx_nak_store) begin
        rtx_nak_valid_q <= 1'b1;
        rtx_nak_seq_q   <= rtx_ack_norm;
      end else if (rtx_purge) begin
        rtx_nak_valid_q <= 1'b0;
      end

      if (dp_start) begin
        rtx_replay_cnt_q <= 4'd0;
      end else if (rtx_counted && !rtx_replay_full) begin
        rtx_replay_cnt_q <= rtx_replay_eff + 4'd1;
      end else begin
        rtx_replay_cnt_q <= rtx_replay_eff;
      end

      if (rtx_retrain_need && !rtx_retrain_full) begin
        rtx_retrain_cnt_q <= rtx_retrain_eff + 4'd1;
      end else begin
        rtx_retrain_cnt_q <= rtx_retrain_eff;
      end

      rtx_retrain_req_q <= rtx_retrain_need && !rtx_retrain_full;
      rtx_ue_q          <= rtx_retrain_need && rtx_retrain_full;
      rtx_ce_replay_q   <= rtx_decide;
    end
  end

  // ==========================================================================
  // Flit time and replay timer
  // ==========================================================================
  wire [3:0] rtx_flit_time;
  wire       rtx_tick;
  wire       rtx_timer_inc;
  wire       rtx_timer_run;
  wire       rtx_timer_clear;

  assign rtx_flit_time = (csr_flit_time == 4'd0) ? 4'd1 : csr_flit_time;
  assign rtx_tick = (rtx_tick_cnt_q >= rtx_flit_time - 4'd1);
  assign rtx_timer_inc = rtx_flit_end || (rtx_tick && !rtx_sent_q);
  assign rtx_timer_run = rtx_on && cfg_run && !rtx_hs_q &&
                         ((rtx_unacked_q != {RTX_COUNT_W{1'b0}}) || rtx_new_sof);
  assign rtx_timer_clear = dp_start || rtx_purge || rtx_decide || rtx_retrain_need;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_tick_cnt_q <= 4'd0;
      rtx_sent_q     <= 1'b0;
      rtx_timer_q    <= 9'd0;
    end else if (lsm_clear) begin
      rtx_tick_cnt_q <= 4'd0;
      rtx_sent_q     <= 1'b0;
      rtx_timer_q    <= 9'd0;
    end else begin
      if (dp_start || !cfg_run || rtx_tick) begin
        rtx_tick_cnt_q <= 4'd0;
      end else begin
        rtx_tick_cnt_q <= rtx_tick_cnt_q + 4'd1;
      end

      if (dp_start || !cfg_run || rtx_tick) begin
        rtx_sent_q <= 1'b0;
      end else if (rtx_flit_end) begin
        rtx_sent_q <= 1'b1;
      end

      if (rtx_timer_clear) begin
        rtx_timer_q <= 9'd0;
      end else if (rtx_timer_run && rtx_timer_inc && (rtx_timer_q != RTX_TIMER_MAX)) begin
        rtx_timer_q <= rtx_timer_q + 9'd1;
      end
    end
  end

  // ==========================================================================
  // Sequence-number handshake
  // ==========================================================================
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_hs_q       <= 1'b0;
      rtx_hs_nop_q   <= 1'b0;
      rtx_hs_flits_q <= 8'd0;
      rtx_hs_ticks_q <= 2'd0;
    end else if (lsm_clear || !cfg_run) begin
      rtx_hs_q       <= 1'b0;
      rtx_hs_nop_q   <= 1'b0;
      rtx_hs_flits_q <= 8'd0;
      rtx_hs_ticks_q <= 2'd0;
    end else if (dp_start) begin
      rtx_hs_q       <= rtx_on;
      rtx_hs_nop_q   <= rtx_on;
      rtx_hs_flits_q <= 8'd0;
      rtx_hs_ticks_q <= 2'd0;
    end else begin
      if (rtx_hs_exit) begin
        rtx_hs_q <= 1'b0;
      end

      rtx_hs_nop_q <= rtx_hs_q && !rtx_hs_exit && rtx_tick && (rtx_hs_ticks_q == 2'd3);

      if (rtx_hs_q && rtx_tick) begin
        rtx_hs_ticks_q <= rtx_hs_ticks_q + 2'd1;
      end

      if (rtx_hs_q && rtx_flit_end && (rtx_hs_flits_q < RTX_HS_FLITS)) begin
        rtx_hs_flits_q <= rtx_hs_flits_q + 8'd1;
      end
    end
  end

  // ==========================================================================
  // Unacknowledged flits per stack
  // ==========================================================================
  reg [  STACKS-1:0] rtx_pend_q;
  reg [8*STACKS-1:0] rtx_last_seq_q;

  // The newest flit of a stack is purged when it lies within the purged
  // range, which starts at the oldest flit.
  genvar stack;
  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_stack
      wire       rtx_stack_new;
      wire [7:0] rtx_stack_dist;
      wire       rtx_stack_purged;

      assign rtx_stack_new    = rtx_new_sof && (arb_stack_a1 == stack);
      assign rtx_stack_dist   = seq_dist(rtx_last_seq_q[8*stack+:8], rtx_old_seq);
      assign rtx_stack_purged = rtx_purge && (rtx_stack_dist < rtx_purge_cnt);

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rtx_pend_q[stack]          <= 1'b0;
          rtx_last_seq_q[8*stack+:8] <= 8'd0;
        end else if (lsm_clear) begin
          rtx_pend_q[stack]          <= 1'b0;
          rtx_last_seq_q[8*stack+:8] <= 8'd0;
        end else if (rtx_stack_new) begin
          rtx_pend_q[stack]          <= 1'b1;
          rtx_last_seq_q[8*stack+:8] <= arb_seq_a1;
        end else if (rtx_stack_purged) begin
          rtx_pend_q[stack] <= 1'b0;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rtx_next_seq         = !rtx_on ? 8'd0 : rtx_new_sof ? seq_inc(rtx_next_q) : rtx_next_q;
  assign rtx_room             = rtx_bypass || (rtx_on && rtx_room_q);
  assign rtx_hs               = rtx_hs_q;
  assign rtx_hs_nop           = rtx_hs_nop_q;
  assign rtx_retrain_req      = rtx_retrain_req_q;
  assign rtx_ue_retrain_limit = rtx_ue_q;
  assign rtx_ce_replay        = rtx_ce_replay_q;
  assign rtx_empty            = rtx_bypass || (rtx_unacked_q == {RTX_COUNT_W{1'b0}});
  assign rtx_stack_pend       = rtx_bypass ? {STACKS{1'b0}} : rtx_pend_q;
  assign rtx_nak_rx_cnt       = {2'b00, rtx_ack && rxs_ack_nak};

  assign rtx_buf_en           = rtx_on;
  assign rtx_old_seq          = seq_inc(rtx_base_q);
  assign rtx_old_slot         = rtx_old_slot_q;
  assign rtx_new_seq          = rtx_next_q;
  assign rtx_wr_open          = rtx_open_q;

  // ==========================================================================
  // Functions
  // ==========================================================================
  // Distances are taken modulo 255 with 255 counted as 0, so the receiver's
  // "none yet" value 0 stands just behind number 1.
  function automatic [7:0] seq_norm;
    input [7:0] value;
    begin
      seq_norm = (value == 8'd255) ? 8'd0 : value;
    end
  endfunction

  function automatic [7:0] seq_inc_norm;
    input [7:0] value;
    begin
      seq_inc_norm = (value == 8'd254) ? 8'd0 : value + 8'd1;
    end
  endfunction

  function automatic [7:0] seq_dec_norm;
    input [7:0] value;
    begin
      seq_dec_norm = (value == 8'd0) ? 8'd254 : value - 8'd1;
    end
  endfunction

  function automatic [7:0] seq_dist;
    input [7:0] later;
    input [7:0] earlier;
    reg [8:0] diff;
    begin
      diff     = {1'b0, seq_norm(later)} - {1'b0, seq_norm(earlier)};
      seq_dist = diff[8] ? diff[7:0] + 8'd255 : diff[7:0];
    end
  endfunction

endmodule
