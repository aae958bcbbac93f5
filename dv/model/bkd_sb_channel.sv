// ============================================================================
// bkd_sb_channel.sv : RDI sideband, one direction
// ============================================================================

module bkd_sb_channel #(
    parameter int BITS = 32
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            tx_valid,
    input  logic [BITS-1:0] tx_data,
    output logic            tx_ready,
    output logic            rx_valid,
    output logic [BITS-1:0] rx_data
);

  import bkd_rand_pkg::*;

  // ==========================================================================
  // Settings and counts
  // ==========================================================================
  int latency = 16;
  int ready_percent = 100;

  // Above latency, each message draws its own latency up to this value and
  // still arrives after the one ahead of it
  int latency_max = 0;

  // Messages are kept in the line, in order, while hold is 1
  bit hold = 1'b0;

  typedef struct {
    longint          due;
    logic [BITS-1:0] data;
  } message_t;

  message_t    line                                               [$];
  longint      cycle = 0;
  longint      last_due = 0;

  int unsigned ready_stream = bkd_seed($sformatf("%m.ready"));
  int unsigned latency_stream = bkd_seed($sformatf("%m.latency"));

  initial begin
    void'($value$plusargs("SB_LATENCY=%d", latency));
    void'($value$plusargs("SB_READY_PCT=%d", ready_percent));
    void'($value$plusargs("SB_LATENCY_MAX=%d", latency_max));
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Transfer and delivery
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_ready <= 1'b0;
      rx_valid <= 1'b0;
      rx_data  <= '0;
    end else begin
      if (tx_valid && tx_ready) begin
        message_t message;
        int       delay;
        delay = latency;
        if (latency_max > latency) delay = bkd_range(latency_stream, latency_max, latency);
        message.due  = cycle + delay - 1;
        message.data = tx_data;
        if (message.due < last_due) message.due = last_due;
        last_due = message.due;
        line.push_back(message);
      end
      tx_ready <= (bkd_range(ready_stream, 99, 0) < ready_percent);
      rx_valid <= 1'b0;
      if (line.size() > 0 && line[0].due <= cycle && !hold) begin
        message_t message;
        message = line.pop_front();
        rx_valid <= 1'b1;
        rx_data  <= message.data;
      end
    end
  end

endmodule
