// ============================================================================
// bkd_arb_fields.v : data, identifier and number muxes of arbiter lanes
// ============================================================================

module bkd_arb_fields (
    do_replay,
    do_new,
    rp_kind,
    rp_index,
    rp_sel,
    new_kind,
    new_stack,
    new_index,
    new_before,
    new_sel,
    src_data,
    src_protid,
    src_seq,
    txq_data,
    head_pid,
    rtx_next_seq,
    field_data,
    field_protid,
    field_seq
);

  parameter integer RDI_BYTES = 256;
  parameter integer STACKS = 2;
  parameter integer LANE_BLOCKS = 1;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer BEAT_BITS = S * BKD_BLOCK_BITS;
  localparam integer N = S / LANE_BLOCKS;
  localparam integer LANE_BITS = LANE_BLOCKS * BKD_BLOCK_BITS;
  localparam integer IDX_W = 3;
  localparam integer CNT_W = (N >= 8) ? 4 : 3;

  input wire do_replay;
  input wire do_new;
  input wire [2*N-1:0] rp_kind;
  input wire [IDX_W*N-1:0] rp_index;
  input wire [N*N-1:0] rp_sel;
  input wire [2*N-1:0] new_kind;
  input wire [N-1:0] new_stack;
  input wire [IDX_W*N-1:0] new_index;
  input wire [CNT_W*N-1:0] new_before;
  input wire [2*N*N-1:0] new_sel;
  input wire [BEAT_BITS-1:0] src_data;
  input wire [2*N-1:0] src_protid;
  input wire [8*N-1:0] src_seq;
  input wire [STACKS*BEAT_BITS-1:0] txq_data;
  input wire [4*N-1:0] head_pid;
  input wire [7:0] rtx_next_seq;
  output wire [BEAT_BITS-1:0] field_data;
  output wire [2*N-1:0] field_protid;
  output wire [8*N-1:0] field_seq;

  // Number after base in the 1 to 255 cycle, 0 staying 0 (retry off)
  function automatic [7:0] seq_add;
    input [7:0] base;
    input [CNT_W-1:0] step;
    reg [8:0] sum;
    begin
      sum = {1'b0, base} + {{(9 - CNT_W) {1'b0}}, step};
      if (base == 8'd0) begin
        seq_add = 8'd0;
      end else if (sum > {1'b0, BKD_SEQ_LAST}) begin
        seq_add = sum[7:0] + 8'd1;
      end else begin
        seq_add = sum[7:0];
      end
    end
  endfunction

  // As seq_add, with both sums formed at once so the wrap only selects one
  function automatic [7:0] seq_after;
    input [7:0] base;
    input [CNT_W-1:0] step;
    reg [8:0] sum;
    reg [7:0] sum_next;
    begin
      sum      = {1'b0, base} + {{(9 - CNT_W) {1'b0}}, step};
      sum_next = base + {{(8 - CNT_W) {1'b0}}, step} + 8'd1;
      if (base == 8'd0) begin
        seq_after = 8'd0;
      end else if (sum[8]) begin
        seq_after = sum_next;
      end else begin
        seq_after = sum[7:0];
      end
    end
  endfunction

  // Data, number and identifier of a lane picked by index
  function automatic [LANE_BITS-1:0] block_at;
    input [N*LANE_BITS-1:0] blocks;
    input [IDX_W-1:0] index;
    integer position;
    begin
      block_at = {LANE_BITS{1'b0}};
      for (position = 0; position < N; position = position + 1) begin
        if (index == position[IDX_W-1:0]) begin
          block_at = blocks[position*LANE_BITS+:LANE_BITS];
        end
      end
    end
  endfunction

  function automatic [7:0] seq_at;
    input [8*N-1:0] seqs;
    input [IDX_W-1:0] index;
    integer position;
    begin
      seq_at = 8'd0;
      for (position = 0; position < N; position = position + 1) begin
        if (index == position[IDX_W-1:0]) begin
          seq_at = seqs[8*position+:8];
        end
      end
    end
  endfunction

  function automatic [1:0] pid_at;
    input [2*N-1:0] pids;
    input [IDX_W-1:0] index;
    integer position;
    begin
      pid_at = 2'b00;
      for (position = 0; position < N; position = position + 1) begin
        if (index == position[IDX_W-1:0]) begin
          pid_at = pids[2*position+:2];
        end
      end
    end
  endfunction

  genvar lane;

  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_field
      wire [IDX_W-1:0] rp_at = rp_index[IDX_W*lane+:IDX_W];
      wire [IDX_W-1:0] new_at = new_index[IDX_W*lane+:IDX_W];
      wire             rp_is_replay = do_replay & (rp_kind[2*lane+:2] == BKD_KIND_REPLAY);
      wire             new_is_new = do_new & (new_kind[2*lane+:2] == BKD_KIND_NEW);
      // Stack 1 is read through a constant index, so the single-stack build
      // never indexes past its one queue
      wire             new_hi = (STACKS == 2) & new_stack[lane];
      wire [  2*N-1:0] new_pids = new_hi ? head_pid[2*N+:2*N] : head_pid[0+:2*N];

      // Eight lanes take their data through one-hot selects from the walk,
      // so that no index is encoded and decoded on the way to the data flops
      if (N == 8) begin : g_onehot
        // The lane indices serve fewer lanes only
        wire field_unused_index;
        assign field_unused_index = ^{rp_at, new_at, rp_is_replay, new_pids};

        wire    [BEAT_BITS-1:0] new_beat_0 = txq_data[0+:BEAT_BITS];
        wire    [BEAT_BITS-1:0] new_beat_1 = txq_data[(STACKS-1)*BEAT_BITS+:BEAT_BITS];
        reg     [LANE_BITS-1:0] lane_rp_data;
        reg     [LANE_BITS-1:0] lane_new_data;
        integer                 from;

        always @(*) begin
          lane_rp_data  = {LANE_BITS{1'b0}};
          lane_new_data = {LANE_BITS{1'b0}};
          for (from = 0; from < N; from = from + 1) begin
            lane_rp_data = lane_rp_data |
                ({LANE_BITS{rp_sel[N*lane+from]}} & src_data[from*LANE_BITS+:LANE_BITS]);
            lane_new_data = lane_new_data |
                ({LANE_BITS{new_sel[2*N*lane+from]}} & new_beat_0[from*LANE_BITS+:LANE_BITS]) |
                ({LANE_BITS{new_sel[2*N*lane+N+from] & (STACKS == 2)}} &
                 new_beat_1[from*LANE_BITS+:LANE_BITS]);
          end
        end

        assign field_data[lane*LANE_BITS+:LANE_BITS] =
            ({LANE_BITS{do_replay}} & lane_rp_data) |
            ({LANE_BITS{do_new}} & lane_new_data);
      end else begin : g_index
        wire [BEAT_BITS-1:0] new_beat = new_hi ? txq_data[(STACKS-1)*BEAT_BITS+:BEAT_BITS] :
            txq_data[0+:BEAT_BITS];

        assign field_data[lane*LANE_BITS+:LANE_BITS] = ({LANE_BITS{rp_is_replay}} & block_at(
            src_data, rp_at
        )) | ({LANE_BITS{new_is_new}} & block_at(
            new_beat, new_at
        ));
      end
      if (N == 8) begin : g_onehot_fields
        reg     [1:0] lane_rp_pid;
        reg     [1:0] lane_new_pid;
        reg     [7:0] lane_rp_seq;
        integer       from;

        always @(*) begin
          lane_rp_pid  = 2'b00;
          lane_new_pid = 2'b00;
          lane_rp_seq  = 8'd0;
          for (from = 0; from < N; from = from + 1) begin
            lane_rp_pid = lane_rp_pid | ({2{rp_sel[N*lane+from]}} & src_protid[2*from+:2]);
            lane_rp_seq = lane_rp_seq | ({8{rp_sel[N*lane+from]}} & src_seq[8*from+:8]);
            lane_new_pid = lane_new_pid |
                ({2{new_sel[2*N*lane+from]}} & head_pid[2*from+:2]) |
                ({2{new_sel[2*N*lane+N+from]}} & head_pid[2*N+2*from+:2]);
          end
        end

        assign field_protid[2*lane+:2] = ({2{do_replay}} & lane_rp_pid) |
            ({2{do_new}} & lane_new_pid);
        // The numbers of the eight NEW positions come from rtx_next_seq
        // alone, and the lane picks one by the count ahead of it
        reg     [7:0] lane_new_seq;
        integer       ahead;

        always @(*) begin
          lane_new_seq = 8'd0;
          for (ahead = 0; ahead < N; ahead = ahead + 1) begin
            lane_new_seq = lane_new_seq |
                ({8{new_before[CNT_W*lane+:CNT_W] == ahead[CNT_W-1:0]}} &
                 seq_after(rtx_next_seq, ahead[CNT_W-1:0]));
          end
        end

        assign field_seq[8*lane+:8] = ({8{do_replay}} & lane_rp_seq) |
            ({8{new_is_new}} & lane_new_seq);
      end else begin : g_index_fields
        assign field_protid[2*lane+:2] = ({2{rp_is_replay}} & pid_at(
            src_protid, rp_at
        )) | ({2{new_is_new}} & pid_at(
            new_pids, new_at
        ));
        assign field_seq[8*lane+:8] = ({8{rp_is_replay}} & seq_at(
            src_seq, rp_at
        )) | ({8{new_is_new}} & seq_add(
            rtx_next_seq, new_before[CNT_W*lane+:CNT_W]
        ));
      end
    end
  endgenerate

  // The one-hot selects serve eight lanes only
  wire field_unused_sel;
  assign field_unused_sel = ^{rp_sel, new_sel};

endmodule
