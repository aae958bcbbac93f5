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
    output logic             ready,
    input  logic [      3:0] state_sts
);

  import bkd_ref_pkg::*;
  import bkd_tb_pkg::*;

  localparam int TRANSFERS = 4 / S;
  localparam int SENDER = 1 - SIDE;
  localparam logic [3:0] ST_RESET = 4'b0000;
  localparam logic [3:0] ST_LINKRESET = 4'b1001;
  localparam logic [3:0] ST_LINKERROR = 4'b1010;
  localparam logic [3:0] ST_DISABLED = 4'b1100;

  // ==========================================================================
  // State
  // ==========================================================================
  flit_t        flit;
  int           transfer;
  longint       first_cycle;
  longint       cycle = 0;
  logic   [3:0] state_last = ST_RESET;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Transfers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
      transfer = 0;
    end else begin
      if (valid && ready) begin
        if (transfer == 0) first_cycle = cycle;
        flit[transfer*S*512+:S*512] = data;
        transfer++;
        if (transfer == TRANSFERS) begin
          logic [63:0] key;
          key = flit_key(flit);
          dut_board[SENDER][STACK].take(flit);
          if (rdi_in_cycle[SIDE].exists(key)) begin
            if (first_cycle - rdi_in_cycle[SIDE][key] > rdi_to_fdi_max)
              rdi_to_fdi_max = first_cycle - rdi_in_cycle[SIDE][key];
            latency_samples++;
            rdi_in_cycle[SIDE].delete(key);
          end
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
      else ready <= ($urandom_range(99, 0) < sink[SIDE][STACK].ready_percent);
    end
  end

endmodule
