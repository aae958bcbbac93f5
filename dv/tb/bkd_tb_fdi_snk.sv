// ============================================================================
// bkd_tb_fdi_snk.sv : FDI flit sink of one stack
// ============================================================================

module bkd_tb_fdi_snk #(
    parameter int S     = 4,
    parameter int SIDE  = 0,
    parameter int STACK = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             valid,
    input  logic [S*512-1:0] data,
    input  logic [    S-1:0] lanes,
    input  logic [  2*S-1:0] protid,
    output logic             ready,
    input  logic [      3:0] state_sts
);

  import bkd_rand_pkg::*;
  import bkd_ref_pkg::*;
  import bkd_tb_pkg::*;

  localparam int TRANSFERS = (S >= 4) ? 1 : 4 / S;
  localparam int SLOTS = (S == 8) ? 2 : 1;

  // Sized from the flit and not from S, so that the branch left unused at
  // S = 8 still selects inside the flit. Verilator writes the whole of a part
  // select that starts inside its vector, also the bits past its end.
  localparam int TRANSFER_BITS = FLIT_BITS / TRANSFERS;

  localparam int SENDER = 1 - SIDE;
  localparam logic [3:0] ST_RESET = 4'b0000;
  localparam logic [3:0] ST_LINKRESET = 4'b1001;
  localparam logic [3:0] ST_LINKERROR = 4'b1010;
  localparam logic [3:0] ST_DISABLED = 4'b1100;

  // ==========================================================================
  // State
  // ==========================================================================
  flit_t             flit;
  int                transfer;
  longint            first_cycle;
  longint            cycle = 0;
  logic        [3:0] state_last = ST_RESET;
  int unsigned       ready_stream = bkd_seed($sformatf("%m.ready"));

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void probe(flit_t view, longint first);
    logic [63:0] key;
    key = flit_key(view);
    if (rdi_in_cycle[SIDE].exists(key)) begin
      if (first - rdi_in_cycle[SIDE][key] > rdi_to_fdi_max)
        rdi_to_fdi_max = first - rdi_in_cycle[SIDE][key];
      latency_samples++;
      rdi_in_cycle[SIDE].delete(key);
    end
  endfunction

  // Format 2: up to S flits, lanes contiguous from lane 0, each with its
  // protocol identifier
  function automatic void take_lanes();
    flit_t view;
    bit    gap;
    if ($isunknown(lanes)) begin
      report_error($sformatf(
                   "side %0d stack %0d: transfer with fdi_pl_lanes %b and fdi_pl_protid %b",
                   SIDE,
                   STACK,
                   lanes,
                   protid
                   ));
      return;
    end
    if (!lanes[0])
      report_error($sformatf("side %0d stack %0d: transfer with lane 0 empty", SIDE, STACK));
    gap = 1'b0;
    for (int i = 0; i < S; i++) begin
      if (!lanes[i]) begin
        gap = 1'b1;
      end else if (gap) begin
        report_error($sformatf(
                     "side %0d stack %0d: lanes %b not contiguous from lane 0", SIDE, STACK, lanes
                     ));
      end else begin
        if (protid[2*i+:2] == 2'b00 || $isunknown(protid[2*i+:2]))
          report_error(
              $sformatf(
              "side %0d stack %0d: lane %0d delivered with protocol identifier 00b", SIDE, STACK, i
              ));
        view                     = '0;
        view[0+:F2_PAYLOAD_BITS] = data[i*512+:512];
        view[F2_PAYLOAD_BITS+:2] = protid[2*i+:2];
        dut_board[SENDER][STACK].take(view);
        probe(view, cycle);
        sink[SIDE][STACK].received++;
      end
    end
  endfunction

  // 256-byte formats at S = 8: 0Fh for one flit in slot 0, FFh for two
  function automatic void take_slots();
    logic [2*FLIT_BITS-1:0] wide;
    wide            = '0;
    wide[S*512-1:0] = data;
    if ($isunknown(lanes) || (lanes != 8'h0F && lanes != 8'hFF)) begin
      report_error($sformatf("side %0d stack %0d: transfer with fdi_pl_lanes %b", SIDE, STACK, lanes
                   ));
      return;
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (lanes[4*slot]) begin
        flit = wide[slot*FLIT_BITS+:FLIT_BITS];
        dut_board[SENDER][STACK].take(flit);
        probe(flit, cycle);
        sink[SIDE][STACK].received++;
      end
    end
  endfunction

  // ==========================================================================
  // Transfers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
      transfer = 0;
    end else begin
      if (valid && ready && monitor[SIDE].format == FMT_68B) begin
        take_lanes();
      end else if (valid && ready && monitor[SIDE].format == FMT_RAW) begin
        for (int half = 0; half < SLOTS; half++) begin
          flit                 = '0;
          flit[0+:S*512/SLOTS] = data[half*S*512/SLOTS+:S*512/SLOTS];
          dut_board[SENDER][STACK].take(flit);
        end
        sink[SIDE][STACK].received++;
      end else if (valid && ready && SLOTS == 2) begin
        take_slots();
      end else if (valid && ready) begin
        if (transfer == 0) first_cycle = cycle;
        flit[transfer*TRANSFER_BITS+:TRANSFER_BITS] = data[TRANSFER_BITS-1:0];
        transfer++;
        if (transfer == TRANSFERS) begin
          dut_board[SENDER][STACK].take(flit);
          probe(flit, first_cycle);
          sink[SIDE][STACK].received++;
          transfer = 0;
        end
      end

      // The FIFO is flushed on the way into these states
      if (state_sts != state_last && (state_sts == ST_RESET || state_sts == ST_LINKRESET ||
                                      state_sts == ST_LINKERROR || state_sts == ST_DISABLED))
        transfer = 0;
      state_last = state_sts;

      if (sink[SIDE][STACK].hold) ready <= 1'b0;
      else if (sink[SIDE][STACK].stall_every > 0 &&
          (cycle % sink[SIDE][STACK].stall_every) < sink[SIDE][STACK].stall_length)
        ready <= 1'b0;
      else ready <= (bkd_range(ready_stream, 99, 0) < sink[SIDE][STACK].ready_percent);
    end
  end

endmodule
