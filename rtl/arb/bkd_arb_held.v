// ============================================================================
// bkd_arb_held.v : replay flits held by the arbiter lanes
// ============================================================================

module bkd_arb_held (
    lclk,
    rst_n,
    held_clear,
    held_load,
    held_next,
    held_used,
    beat_data,
    beat_stack,
    beat_protid,
    beat_seq,
    held_n,
    held_any,
    held_ctl,
    view_data,
    view_stack,
    view_protid,
    view_seq
);

  parameter integer RDI_BYTES = 256;
  parameter integer LANE_BLOCKS = 1;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer BEAT_BITS = S * BKD_BLOCK_BITS;
  localparam integer N = S / LANE_BLOCKS;
  localparam integer LANE_BITS = LANE_BLOCKS * BKD_BLOCK_BITS;
  localparam integer IDX_W = 3;

  input wire lclk;
  input wire rst_n;
  input wire held_clear;
  input wire held_load;
  input wire [IDX_W-1:0] held_next;
  input wire [IDX_W-1:0] held_used;
  input wire [BEAT_BITS-1:0] beat_data;
  input wire [N-1:0] beat_stack;
  input wire [2*N-1:0] beat_protid;
  input wire [8*N-1:0] beat_seq;
  output wire [IDX_W-1:0] held_n;
  output wire held_any;
  output wire held_ctl;
  output reg [BEAT_BITS-1:0] view_data;
  output reg [N-1:0] view_stack;
  output reg [2*N-1:0] view_protid;
  output reg [8*N-1:0] view_seq;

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

  function automatic bit_at;
    input [N-1:0] bits;
    input [IDX_W-1:0] index;
    integer position;
    begin
      bit_at = 1'b0;
      for (position = 0; position < N; position = position + 1) begin
        if (index == position[IDX_W-1:0]) begin
          bit_at = bits[position];
        end
      end
    end
  endfunction

  // Flits taken from bkd_retx but not yet sent keep their lanes in the taken
  // beat, and the base is the lane of the oldest
  reg [    IDX_W-1:0] held_n_q;
  reg [    IDX_W-1:0] held_base_q;
  reg [BEAT_BITS-1:0] held_data_q;
  reg [        N-1:0] held_stack_q;
  reg [      2*N-1:0] held_protid_q;
  reg [      8*N-1:0] held_seq_q;

  assign held_n   = held_n_q;
  assign held_any = (held_n_q != {IDX_W{1'b0}});

  integer             view;
  reg     [IDX_W-1:0] view_from;

  // The base is a register, so this shift is early
  always @(*) begin
    view_from   = {IDX_W{1'b0}};
    view_data   = {BEAT_BITS{1'b0}};
    view_stack  = {N{1'b0}};
    view_protid = {2 * N{1'b0}};
    view_seq    = {8 * N{1'b0}};
    for (view = 0; view < N; view = view + 1) begin
      view_from                            = held_base_q + view[IDX_W-1:0];
      view_data[view*LANE_BITS+:LANE_BITS] = block_at(held_data_q, view_from);
      view_stack[view]                     = bit_at(held_stack_q, view_from);
      view_protid[2*view+:2]               = pid_at(held_protid_q, view_from);
      view_seq[8*view+:8]                  = seq_at(held_seq_q, view_from);
    end
  end

  // The choice of the walk's source reads its own copy of held_any at eight
  // lanes, because the copy that selects the held data drives over four
  // thousand muxes
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      held_n_q    <= {IDX_W{1'b0}};
      held_base_q <= {IDX_W{1'b0}};
    end else if (held_clear) begin
      held_n_q    <= {IDX_W{1'b0}};
      held_base_q <= {IDX_W{1'b0}};
    end else if (held_load) begin
      held_n_q    <= held_next;
      held_base_q <= (held_ctl ? held_base_q : {IDX_W{1'b0}}) + held_used;
    end
  end

  generate
    if (N == 8) begin : g_ctl_copy
      reg held_ctl_q;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          held_ctl_q <= 1'b0;
        end else if (held_clear) begin
          held_ctl_q <= 1'b0;
        end else if (held_load) begin
          held_ctl_q <= (held_next != {IDX_W{1'b0}});
        end
      end

      assign held_ctl = held_ctl_q;
    end else begin : g_ctl_one
      assign held_ctl = held_any;
    end
  endgenerate

  always @(posedge lclk) begin
    if (!held_any) begin
      held_data_q   <= beat_data;
      held_stack_q  <= beat_stack;
      held_protid_q <= beat_protid;
      held_seq_q    <= beat_seq;
    end
  end

endmodule
