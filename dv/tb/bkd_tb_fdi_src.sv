// ============================================================================
// bkd_tb_fdi_src.sv : FDI flit source of one stack
// ============================================================================

module bkd_tb_fdi_src #(
    parameter int S     = 4,
    parameter int SIDE  = 0,
    parameter int STACK = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic             valid,
    output logic [S*512-1:0] data,
    output logic [    S-1:0] lanes,
    output logic [  2*S-1:0] protid,
    input  logic             ready,
    input  logic [      3:0] state_sts,
    input  logic [      2:0] format
);

  import bkd_rand_pkg::*;
  import bkd_ref_pkg::*;
  import bkd_tb_pkg::*;

  // At S = 8 a transfer holds one flit in slot 0 or two flits in slots 0
  // and 1, and a Format 1 beat is two 256-byte halves on the boards
  localparam int TRANSFERS = (S >= 4) ? 1 : 4 / S;
  localparam int SLOTS = (S == 8) ? 2 : 1;
  localparam logic [3:0] ST_ACTIVE = 4'b0001;

  // ==========================================================================
  // State
  // ==========================================================================
  flit_t       flit;
  flit_t       flit_pair;
  bit          paired = 1'b0;
  flit_t       lane_view                                      [S];
  int          lane_count;
  int          transfer;
  int          idle;
  longint      cycle = 0;
  int          made = 0;
  bit          offered = 1'b0;
  int          offered_format = 0;
  bit          rebuild;

  // Random streams
  int unsigned flit_stream = bkd_seed($sformatf("%m.flit"));
  int unsigned lanes_stream = bkd_seed($sformatf("%m.lanes"));
  int unsigned valid_stream = bkd_seed($sformatf("%m.valid"));
  int unsigned pair_stream = bkd_seed($sformatf("%m.pair"));

  function automatic flit_t make_flit(int fmt);
    flit_t result;
    int    ofs;
    for (int i = 0; i < FLIT_BITS / 32; i++) result[i*32+:32] = bkd_next(flit_stream);

    // Bytes 8 to 11 name the source and count its flits, so every flit of the
    // run is unique whatever the random streams of other instances do
    result[64+:32] = {8'(SIDE), 8'(STACK), 16'(made)};
    made++;
    if (fmt == FMT_RAW) begin
      return result & ((flit_t'(1) << (S * 512)) - 1);
    end
    if (fmt == FMT_68B) begin
      result[F2_PAYLOAD_BITS+:FLIT_BITS-F2_PAYLOAD_BITS] = '0;
      result[F2_PAYLOAD_BITS+:2]                         = 2'(bkd_range(flit_stream, 3, 1));
      return result;
    end
    ofs                = hdr_offset(fmt);
    result[ofs*8+6+:2] = 2'(bkd_range(flit_stream, 3, 1));
    return fdi_view(fmt, result);
  endfunction

  // Format 2 transfer: one to S lanes from lane 0, each with its own flit
  function automatic void make_lanes();
    offered_format = FMT_68B;
    lane_count     = (source[SIDE][STACK].lane_mix == 1) ? bkd_range(lanes_stream, S, 1) : S;
    for (int i = 0; i < S; i++) begin
      if (i < lane_count) begin
        lane_view[i] = make_flit(FMT_68B);
        if (source[SIDE][STACK].lane_mix == 0) lane_view[i][F2_PAYLOAD_BITS+:2] = 2'b01;
      end else begin
        lane_view[i] = '0;
      end
    end
  endfunction

  function automatic bit format_known();
    return format >= FMT_RAW && format <= FMT_LAT_FULL;
  endfunction

  // Slot 1 of a transfer with one flit carries the inverse of slot 0, which
  // the adapter must ignore because fdi_lp_lanes[4] is 0
  function automatic logic [S*512-1:0] transfer_bits(int index);
    logic [2*FLIT_BITS-1:0] both;
    both = {(paired || SLOTS == 1) ? flit_pair : ~flit, flit};
    return both[index*S*512+:S*512];
  endfunction

  function automatic logic [S-1:0] slot_lanes();
    logic [S-1:0] result;
    for (int i = 0; i < S; i++) result[i] = (i < 4) || paired;
    return result;
  endfunction

  // First flit of a transfer, and at S = 8 in the 256-byte formats the
  // second one while the limit allows it, by the source's pair share
  function automatic void make_transfer(int fmt);
    flit   = make_flit(fmt);
    paired = 1'b0;
    if (SLOTS == 2 && fmt == FMT_RAW) begin
      flit_pair = make_flit(fmt);
      paired    = 1'b1;
    end else if (SLOTS == 2 && fmt >= FMT_STD_END &&
                 source[SIDE][STACK].sent + 1 < source[SIDE][STACK].limit &&
                 bkd_range(
            pair_stream, 99, 0
        ) < source[SIDE][STACK].pair_percent) begin
      flit_pair = make_flit(fmt);
      paired    = 1'b1;
    end
  endfunction

  function automatic void record(flit_t view);
    dut_board[SIDE][STACK].push(view, cycle);
    model_board[SIDE][STACK].push(view, cycle);
    fdi_in_cycle[SIDE][flit_key(view)] = cycle;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Transfers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transfer = 0;
      idle     = 0;
      lanes  <= '1;
      protid <= {S{2'b01}};
      if (source[SIDE][STACK] != null && source[SIDE][STACK].offer) begin
        if (!offered || offered_format == FMT_68B) begin
          flit           = make_flit(FMT_STD_END);
          paired         = 1'b0;
          offered_format = FMT_STD_END;
        end
        offered = 1'b1;
        valid <= 1'b1;
        data  <= transfer_bits(0);
        lanes <= slot_lanes();
      end else begin
        valid <= 1'b0;
        data  <= '0;
      end
    end else begin
      if (valid && ready) begin
        if (format == FMT_68B) begin
          // Each lane is one flit on both boards
          for (int i = 0; i < lane_count; i++) record(lane_view[i]);
          source[SIDE][STACK].sent += lane_count;
          offered = 1'b0;
          idle    = source[SIDE][STACK].gap_cycles;
        end else if (format == FMT_RAW) begin
          // A raw beat is checked on the wire here, and at the sink against
          // the beat the partner received
          model_board[SIDE][STACK].push(flit, cycle);
          if (SLOTS == 2) model_board[SIDE][STACK].push(flit_pair, cycle);
          source[SIDE][STACK].sent++;
          offered = 1'b0;
          idle    = source[SIDE][STACK].gap_cycles;
        end else begin
          transfer++;
          if (transfer == TRANSFERS) begin
            record(flit);
            source[SIDE][STACK].sent++;
            if (paired) begin
              record(flit_pair);
              source[SIDE][STACK].sent++;
            end
            transfer = 0;
            offered  = 1'b0;
            idle     = source[SIDE][STACK].gap_cycles;
          end
        end
      end

      // The adapter keeps a part flit across every state but RDI Reset, which
      // clears the format, so only then does the flit start again from its
      // first transfer
      if (!format_known()) transfer = 0;

      // A transfer offered outside Active before the format was resolved is
      // built again as Format 2 lanes once Format 2 is resolved, because the
      // part flit was dropped at the RDI Reset that cleared the format
      rebuild = offered && format == FMT_68B && offered_format != FMT_68B && state_sts != ST_ACTIVE;
      if (rebuild) offered = 1'b0;

      if (valid && !ready && format_known() && !rebuild) begin
        valid <= 1'b1;
      end else if (source[SIDE][STACK].offer && state_sts != ST_ACTIVE) begin
        // Offered whatever the link state, to check that nothing is taken
        if (format == FMT_68B) begin
          if (!offered) make_lanes();
          for (int i = 0; i < S; i++) begin
            data[i*512+:512] <= lane_view[i][0+:512];
            protid[2*i+:2]   <= (i < lane_count) ? lane_view[i][F2_PAYLOAD_BITS+:2] : 2'b00;
            lanes[i]         <= (i < lane_count);
          end
        end else begin
          if (transfer == 0 && (!offered || offered_format == FMT_68B)) begin
            flit           = make_flit(FMT_STD_END);
            paired         = 1'b0;
            offered_format = FMT_STD_END;
          end
          data   <= transfer_bits(transfer);
          lanes  <= slot_lanes();
          protid <= {S{2'b01}};
        end
        offered = 1'b1;
        valid <= 1'b1;
      end else if (idle > 0) begin
        idle--;
        valid <= 1'b0;
      end else if (source[SIDE][STACK].enable &&
                   source[SIDE][STACK].sent < source[SIDE][STACK].limit &&
                   state_sts == ST_ACTIVE && format_known() &&
                   bkd_range(
              valid_stream, 99, 0
          ) < source[SIDE][STACK].valid_percent) begin
        if (format == FMT_68B) begin
          // A transfer offered but not taken keeps its lanes until it is
          if (!offered) make_lanes();
          offered = 1'b1;
          valid <= 1'b1;
          for (int i = 0; i < S; i++) begin
            data[i*512+:512] <= lane_view[i][0+:512];
            protid[2*i+:2]   <= (i < lane_count) ? lane_view[i][F2_PAYLOAD_BITS+:2] : 2'b00;
            lanes[i]         <= (i < lane_count);
          end
        end else begin
          if (transfer == 0 && !offered) begin
            if (SLOTS == 2) make_transfer(int'(format));
            else flit = make_flit(int'(format));
            offered_format = int'(format);
          end
          if (format == FMT_RAW) offered = 1'b1;
          valid  <= 1'b1;
          data   <= transfer_bits(transfer);
          lanes  <= (format == FMT_RAW) ? '1 : slot_lanes();
          protid <= {S{2'b01}};
        end
      end else begin
        valid <= 1'b0;
      end
    end
  end

endmodule
