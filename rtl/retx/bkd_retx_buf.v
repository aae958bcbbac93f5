// ============================================================================
// bkd_retx_buf.v : retry buffer banks and replay prefetch
// ============================================================================

module bkd_retx_buf (
    lclk,
    rst_n,
    cfg_run,
    lsm_clear,
    rtx_buf_en,
    arb_valid_a1,
    arb_data_a1,
    arb_kind_a1,
    arb_stack_a1,
    arb_protid_a1,
    arb_seq_a1,
    arb_sof_a1,
    arb_eof_a1,
    rtx_decide,
    rtx_decide_now,
    rtx_old_seq,
    rtx_old_slot,
    rtx_new_seq,
    rtx_wr_open,
    rtx_replay,
    rtx_rp_valid,
    rtx_rp_data,
    rtx_rp_stack,
    rtx_rp_protid,
    rtx_rp_seq,
    rtx_rp_sof,
    rtx_rp_eof,
    rtx_rp_first,
    arb_rp_take
);

  parameter integer RDI_BYTES = 256;
  parameter integer RETRY_DEPTH = 128;

  `include "bkd_defs.vh"
  `include "bkd_retx.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer BEAT_BITS = S * BKD_BLOCK_BITS;
  localparam integer BEATS = BKD_FLIT_BLOCKS / S;
  localparam integer BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam integer ROWS = RETRY_DEPTH * BEATS;
  localparam integer ROW_SHIFT = $clog2(BEATS);
  localparam integer ROW_W = RTX_SLOT_W + ROW_SHIFT;
  localparam integer LAST_BEAT_INT = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INT[BEAT_W-1:0];
  localparam integer META_W = 14;
  localparam integer META_FIRST = 13;
  localparam integer META_SOF = 12;
  localparam integer META_EOF = 11;
  localparam integer META_PROTID_HI = 10;
  localparam integer META_PROTID_LO = 9;
  localparam integer META_STACK = 8;
  localparam integer META_SEQ_HI = 7;
  localparam [2:0] RTX_PREFETCH = 3'd3;
  localparam [1:0] RTX_PREFETCH_LAST = 2'd2;

  input wire lclk;
  input wire rst_n;
  input wire cfg_run;
  input wire lsm_clear;
  input wire rtx_buf_en;
  input wire arb_valid_a1;
  input wire [BEAT_BITS-1:0] arb_data_a1;
  input wire [1:0] arb_kind_a1;
  input wire arb_stack_a1;
  input wire [1:0] arb_protid_a1;
  input wire [7:0] arb_seq_a1;
  input wire arb_sof_a1;
  input wire arb_eof_a1;
  input wire rtx_decide;
  input wire rtx_decide_now;
  input wire [7:0] rtx_old_seq;
  input wire [RTX_SLOT_W-1:0] rtx_old_slot;
  input wire [7:0] rtx_new_seq;
  input wire rtx_wr_open;
  output wire rtx_replay;
  output wire rtx_rp_valid;
  output wire [BEAT_BITS-1:0] rtx_rp_data;
  output wire rtx_rp_stack;
  output wire [1:0] rtx_rp_protid;
  output wire [7:0] rtx_rp_seq;
  output wire rtx_rp_sof;
  output wire rtx_rp_eof;
  output wire rtx_rp_first;
  input wire arb_rp_take;

  // ==========================================================================
  // Write side
  // ==========================================================================
  reg  [RTX_SLOT_W-1:0] rtx_wr_slot_q;
  reg  [    BEAT_W-1:0] rtx_wr_beat_q;

  wire                  rtx_wr_now;
  wire [    BEAT_W-1:0] rtx_wr_beat;
  wire [     ROW_W-1:0] rtx_wr_row;

  assign rtx_wr_now  = arb_valid_a1 && (arb_kind_a1 == BKD_KIND_NEW) && rtx_buf_en && cfg_run;
  assign rtx_wr_beat = arb_sof_a1 ? {BEAT_W{1'b0}} : rtx_wr_beat_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_wr_slot_q <= {RTX_SLOT_W{1'b0}};
      rtx_wr_beat_q <= {BEAT_W{1'b0}};
    end else if (lsm_clear) begin
      rtx_wr_slot_q <= {RTX_SLOT_W{1'b0}};
      rtx_wr_beat_q <= {BEAT_W{1'b0}};
    end else if (!cfg_run) begin
      rtx_wr_beat_q <= {BEAT_W{1'b0}};
    end else if (rtx_wr_now) begin
      rtx_wr_beat_q <= rtx_wr_beat + 1'b1;
      if (arb_eof_a1) begin
        rtx_wr_slot_q <= slot_inc(rtx_wr_slot_q);
        rtx_wr_beat_q <= {BEAT_W{1'b0}};
      end
    end
  end

  // Per-flit side information, by sequence number
  reg [2:0] rtx_side[0:255];

  always @(posedge lclk) begin
    if (rtx_wr_now && arb_sof_a1) begin
      rtx_side[arb_seq_a1] <= {arb_protid_a1, arb_stack_a1};
    end
  end

  // ==========================================================================
  // Replay control
  // ==========================================================================
  reg                   rtx_active_q;
  reg                   rtx_pend_q;
  reg                   rtx_mid_q;
  reg  [           7:0] rtx_rd_seq_q;
  reg  [RTX_SLOT_W-1:0] rtx_rd_slot_q;
  reg  [    BEAT_W-1:0] rtx_rd_beat_q;
  reg                   rtx_rd_first_q;
  reg                   rtx_rd_valid_r1;
  reg  [    META_W-1:0] rtx_rd_meta_r1;
  reg  [           1:0] rtx_fifo_count_q;

  wire                  rtx_abort;
  wire                  rtx_port_busy;
  wire                  rtx_load;
  wire                  rtx_load_read;
  wire                  rtx_rd_done;
  wire                  rtx_fifo_room;
  wire                  rtx_issue;
  wire [           7:0] rtx_is_seq;
  wire [RTX_SLOT_W-1:0] rtx_is_slot;
  wire [    BEAT_W-1:0] rtx_is_beat;
  wire                  rtx_is_first;
  wire                  rtx_is_last;
  wire                  rtx_is_final;
  wire [     ROW_W-1:0] rtx_rd_row;
  wire [           2:0] rtx_is_side;
  wire                  rtx_fifo_empty;
  wire                  rtx_push;
  wire                  rtx_pop;
  wire                  rtx_fifo_pop;
  wire [           1:0] rtx_fifo_count_next;
  wire                  rtx_rd_valid_next;
  wire                  rtx_rd_done_next;

  assign rtx_abort = lsm_clear || !cfg_run || !rtx_buf_en;

  // The single port is taken by a new flit being written, which may still be
  // finishing when a replay is decided. Its beats are written first.
  assign rtx_port_busy = rtx_wr_now || rtx_wr_open;

  // A new or restarted replay begins from the oldest flit once no replay
  // flit is half taken. Prefetched beats of the old order are dropped.
  assign rtx_load = (rtx_pend_q || rtx_decide_now) && !rtx_mid_q && !rtx_port_busy;
  assign rtx_load_read = rtx_load && (rtx_old_seq != rtx_new_seq);

  assign rtx_rd_done = (rtx_rd_seq_q == rtx_new_seq) && (rtx_rd_beat_q == {BEAT_W{1'b0}});
  assign rtx_fifo_room = ({1'b0, rtx_fifo_count_q} + {2'b00, rtx_rd_valid_r1}) < RTX_PREFETCH;
  // While a restart waits for a half-taken flit, reads of the old order go on
  // so that the flit's remaining beats arrive back to back.
  assign rtx_issue = rtx_load_read ||
                     (rtx_active_q && !(rtx_pend_q && !rtx_mid_q) && !rtx_rd_done &&
                      rtx_fifo_room && !rtx_port_busy);

  assign rtx_is_seq = rtx_load ? rtx_old_seq : rtx_rd_seq_q;
  assign rtx_is_slot = rtx_load ? rtx_old_slot : rtx_rd_slot_q;
  assign rtx_is_beat = rtx_load ? {BEAT_W{1'b0}} : rtx_rd_beat_q;
  assign rtx_is_first = rtx_load ? 1'b1 : rtx_rd_first_q;
  assign rtx_is_last = (rtx_is_beat == LAST_BEAT);
  assign rtx_is_side = rtx_side[rtx_is_seq];

  // A beat read into an empty queue is offered straight from the bank, and
  // stored only when it is not taken at once.
  assign rtx_fifo_empty = (rtx_fifo_count_q == 2'd0);
  assign rtx_pop = arb_rp_take && rtx_rp_valid;
  assign rtx_push = rtx_rd_valid_r1 && !rtx_load && !(rtx_fifo_empty && rtx_pop);
  assign rtx_fifo_pop = rtx_pop && !rtx_fifo_empty;
  assign rtx_fifo_count_next = rtx_load ? 2'd0 :
                               rtx_fifo_count_q + {1'b0, rtx_push} - {1'b0, rtx_fifo_pop};
  assign rtx_rd_valid_next = rtx_issue;
  assign rtx_is_final = rtx_is_last && (seq_inc(rtx_is_seq) == rtx_new_seq);
  assign rtx_rd_done_next = rtx_load ? (!rtx_load_read || rtx_is_final) :
                            rtx_issue ? rtx_is_final : rtx_rd_done;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_active_q    <= 1'b0;
      rtx_pend_q      <= 1'b0;
      rtx_mid_q       <= 1'b0;
      rtx_rd_seq_q    <= BKD_SEQ_FIRST;
      rtx_rd_slot_q   <= {RTX_SLOT_W{1'b0}};
      rtx_rd_beat_q   <= {BEAT_W{1'b0}};
      rtx_rd_first_q  <= 1'b0;
      rtx_rd_valid_r1 <= 1'b0;
      rtx_rd_meta_r1  <= {META_W{1'b0}};
    end else if (rtx_abort) begin
      rtx_active_q    <= 1'b0;
      rtx_pend_q      <= 1'b0;
      rtx_mid_q       <= 1'b0;
      rtx_rd_first_q  <= 1'b0;
      rtx_rd_valid_r1 <= 1'b0;
    end else begin
      if (rtx_decide) begin
        rtx_active_q <= 1'b1;
      end else if (!rtx_pend_q && rtx_rd_done_next && !rtx_rd_valid_next &&
                   (rtx_fifo_count_next == 2'd0)) begin
        rtx_active_q <= 1'b0;
      end

      if (rtx_decide && !(rtx_decide_now && rtx_load)) begin
        rtx_pend_q <= 1'b1;
      end else if (rtx_load) begin
        rtx_pend_q <= 1'b0;
      end

      if (rtx_pop) begin
        rtx_mid_q <= !rtx_rp_eof;
      end

      if (rtx_load && !rtx_load_read) begin
        rtx_rd_seq_q   <= rtx_old_seq;
        rtx_rd_slot_q  <= rtx_old_slot;
        rtx_rd_beat_q  <= {BEAT_W{1'b0}};
        rtx_rd_first_q <= 1'b0;
      end else if (rtx_issue && rtx_is_last) begin
        rtx_rd_seq_q   <= seq_inc(rtx_is_seq);
        rtx_rd_slot_q  <= slot_inc(rtx_is_slot);
        rtx_rd_beat_q  <= {BEAT_W{1'b0}};
        rtx_rd_first_q <= 1'b0;
      end else if (rtx_issue) begin
        rtx_rd_seq_q   <= rtx_is_seq;
        rtx_rd_slot_q  <= rtx_is_slot;
        rtx_rd_beat_q  <= rtx_is_beat + 1'b1;
        rtx_rd_first_q <= rtx_is_first;
      end

      rtx_rd_valid_r1 <= rtx_issue;
      if (rtx_issue) begin
        rtx_rd_meta_r1 <= {
          rtx_is_first, (rtx_is_beat == {BEAT_W{1'b0}}), rtx_is_last, rtx_is_side, rtx_is_seq
        };
      end
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  // A flit takes BEATS rows of every bank, from row slot * BEATS
  generate
    if (BEATS > 1) begin : g_rows
      assign rtx_wr_row = {rtx_wr_slot_q, rtx_wr_beat};
      assign rtx_rd_row = {rtx_is_slot, rtx_is_beat};
    end else begin : g_row
      assign rtx_wr_row = rtx_wr_slot_q;
      assign rtx_rd_row = rtx_is_slot;
    end
  endgenerate

  wire [BEAT_BITS-1:0] rtx_ram_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < S; bank = bank + 1) begin : g_bank
      bkd_ram_sp #(
          .WIDTH(BKD_BLOCK_BITS),
          .DEPTH(ROWS)
      ) u_ram (
          .clk  (lclk),
          .ce   (rtx_wr_now || rtx_issue),
          .we   (rtx_wr_now),
          .addr (rtx_wr_now ? rtx_wr_row : rtx_rd_row),
          .wdata(arb_data_a1[bank*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]),
          .rdata(rtx_ram_rdata[bank*BKD_BLOCK_BITS+:BKD_BLOCK_BITS])
      );
    end
  endgenerate

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================
  // Three entries in flops, written and read by pointer
  reg [BEAT_BITS-1:0] rtx_fifo_data_0;
  reg [BEAT_BITS-1:0] rtx_fifo_data_1;
  reg [BEAT_BITS-1:0] rtx_fifo_data_2;
  reg [   META_W-1:0] rtx_fifo_meta_0;
  reg [   META_W-1:0] rtx_fifo_meta_1;
  reg [   META_W-1:0] rtx_fifo_meta_2;
  reg [          1:0] rtx_fifo_wr_q;
  reg [          1:0] rtx_fifo_rd_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_fifo_wr_q    <= 2'd0;
      rtx_fifo_rd_q    <= 2'd0;
      rtx_fifo_count_q <= 2'd0;
    end else if (rtx_abort || rtx_load) begin
      rtx_fifo_wr_q    <= 2'd0;
      rtx_fifo_rd_q    <= 2'd0;
      rtx_fifo_count_q <= 2'd0;
    end else begin
      if (rtx_push) begin
        rtx_fifo_wr_q <= ptr_inc(rtx_fifo_wr_q);
      end
      if (rtx_fifo_pop) begin
        rtx_fifo_rd_q <= ptr_inc(rtx_fifo_rd_q);
      end
      rtx_fifo_count_q <= rtx_fifo_count_next;
    end
  end

  always @(posedge lclk) begin
    if (rtx_push && (rtx_fifo_wr_q == 2'd0)) begin
      rtx_fifo_data_0 <= rtx_ram_rdata;
      rtx_fifo_meta_0 <= rtx_rd_meta_r1;
    end
    if (rtx_push && (rtx_fifo_wr_q == 2'd1)) begin
      rtx_fifo_data_1 <= rtx_ram_rdata;
      rtx_fifo_meta_1 <= rtx_rd_meta_r1;
    end
    if (rtx_push && (rtx_fifo_wr_q == 2'd2)) begin
      rtx_fifo_data_2 <= rtx_ram_rdata;
      rtx_fifo_meta_2 <= rtx_rd_meta_r1;
    end
  end

  reg [BEAT_BITS-1:0] rtx_head_data;
  reg [   META_W-1:0] rtx_head_meta;

  always @(*) begin
    case (rtx_fifo_empty ? 2'd3 : rtx_fifo_rd_q)
      2'd1: begin
        rtx_head_data = rtx_fifo_data_1;
        rtx_head_meta = rtx_fifo_meta_1;
      end
      2'd2: begin
        rtx_head_data = rtx_fifo_data_2;
        rtx_head_meta = rtx_fifo_meta_2;
      end
      2'd0: begin
        rtx_head_data = rtx_fifo_data_0;
        rtx_head_meta = rtx_fifo_meta_0;
      end
      default: begin
        rtx_head_data = rtx_ram_rdata;
        rtx_head_meta = rtx_rd_meta_r1;
      end
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rtx_replay = rtx_active_q || rtx_decide;
  assign rtx_rp_valid = rtx_active_q && (!rtx_fifo_empty || rtx_rd_valid_r1) &&
                        !(rtx_pend_q && !rtx_mid_q) && !rtx_load;
  assign rtx_rp_data = rtx_head_data;
  assign rtx_rp_first = rtx_head_meta[META_FIRST];
  assign rtx_rp_sof = rtx_head_meta[META_SOF];
  assign rtx_rp_eof = rtx_head_meta[META_EOF];
  assign rtx_rp_protid = rtx_head_meta[META_PROTID_HI:META_PROTID_LO];
  assign rtx_rp_stack = rtx_head_meta[META_STACK];
  assign rtx_rp_seq = rtx_head_meta[META_SEQ_HI:0];

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic [RTX_SLOT_W-1:0] slot_inc;
    input [RTX_SLOT_W-1:0] slot;
    begin
      slot_inc = (slot == RTX_DEPTH_SLOT - 1'b1) ? {RTX_SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  function automatic [1:0] ptr_inc;
    input [1:0] ptr;
    begin
      ptr_inc = (ptr == RTX_PREFETCH_LAST) ? 2'd0 : ptr + 2'd1;
    end
  endfunction

endmodule
