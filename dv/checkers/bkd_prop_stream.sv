// ============================================================================
// bkd_prop_stream.sv : delivered stream equals sent stream per stack
// ============================================================================

module bkd_prop_stream #(
    parameter int RDI_BYTES = 256,
    parameter int STACKS    = 2,
    parameter int S         = RDI_BYTES / 64,
    parameter int W         = RDI_BYTES * 8
) (
    input logic                clk,
    input logic [         1:0] rst_n,
    input logic [  STACKS-1:0] fdi_lp_valid    [2],
    input logic [STACKS*W-1:0] fdi_lp_data     [2],
    input logic [STACKS*S-1:0] fdi_lp_lanes    [2],
    input logic [  STACKS-1:0] fdi_pl_ready    [2],
    input logic [  STACKS-1:0] fdi_pl_valid    [2],
    input logic [STACKS*W-1:0] fdi_pl_data     [2],
    input logic [STACKS*S-1:0] fdi_pl_lanes    [2],
    input logic [  STACKS-1:0] fdi_lp_ready    [2],
    input logic [STACKS*4-1:0] fdi_pl_state_sts[2],
    input logic [         2:0] fdi_pl_format   [2],
    input logic                rdi_lp_linkerror[2]
);

  typedef logic [2047:0] flit_t;

  // A flit spans TRANSFERS transfers below S = 8, and at S = 8 a transfer
  // holds SLOTS flits, each taken when the first lane of its slot is set
  localparam int PART = (W < $bits(flit_t)) ? W : $bits(flit_t);
  localparam int TRANSFERS = $bits(flit_t) / PART;
  localparam int SLOTS = W / PART;
  localparam int SLOT_LANES = S / SLOTS;

  // Stops the run at time 0 when the transfer parts do not tile a flit,
  // because Verilator writes a part select that starts inside the flit past
  // its end. An elaboration check is only a warning under -Wno-fatal.
  initial
    if (PART * TRANSFERS != $bits(flit_t) || PART * SLOTS != W)
      $fatal(1, "bkd_prop_stream: %0d-bit transfers do not tile a flit", W);

  // A sent flit may be lost only once a reset or a flush path has been seen
  // while it was pending, or when it was sent while the receiving stack drops
  // its flits
  typedef struct {
    flit_t data;
    bit    may_lose;
  } record_t;

  // ==========================================================================
  // Streams, one per sending side and stack
  // ==========================================================================
  record_t       sent      [2][STACKS]                                [$];
  flit_t         tx_flit   [2][STACKS];
  flit_t         rx_flit   [2][STACKS];
  int            tx_count  [2][STACKS];
  int            rx_count  [2][STACKS];
  logic    [3:0] tx_state_q[2][STACKS] = '{default: '{default: 4'h0}};
  logic    [3:0] rx_state_q[2][STACKS] = '{default: '{default: 4'h0}};
  logic          mismatch_q[2][STACKS] = '{default: '{default: 1'b0}};
  logic          matched_q [2][STACKS] = '{default: '{default: 1'b0}};

  function automatic bit flit_format(logic [2:0] format);
    return format >= 3'd3 && format <= 3'd6;
  endfunction

  function automatic logic [1:0] flit_protid(flit_t flit, logic [2:0] format);
    return (format == 3'd3) ? flit[236*8+6+:2] : flit[6+:2];
  endfunction

  function automatic bit flush_state(logic [3:0] state);
    return state inside {4'h0, 4'h9, 4'hA, 4'hC};
  endfunction

  // States in which a stack never keeps its flits. Reset is left out, because
  // a stack keeps them there from the cycle it sends LM Rsp Active.
  function automatic bit drop_state(logic [3:0] state);
    return state inside {4'h9, 4'hA, 4'hC};
  endfunction

  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar stack = 0; stack < STACKS; stack++) begin : g_stack
      localparam int PEER = 1 - side;

      always @(posedge clk) begin
        logic [3:0] tx_state;
        logic [3:0] rx_state;
        bit         rx_flush;
        bit         lossy;
        mismatch_q[side][stack] <= 1'b0;
        matched_q[side][stack]  <= 1'b0;
        tx_state = fdi_pl_state_sts[side][stack*4+:4];
        rx_state = fdi_pl_state_sts[PEER][stack*4+:4];

        // The receiving FIFO is flushed on entry to a flush state only, and
        // it keeps its flits in Reset once LM Rsp Active has been sent
        rx_flush = flush_state(rx_state) && rx_state != rx_state_q[side][stack];

        // Losses are allowed from a reset of either end, a flush of the
        // receiving stack, the sender's entry to Reset (RDI Reset, which can
        // reach the receiver first), or a LinkError request of the receiver,
        // because with retry off a UE CRC or OVERFLOW loses its flit and the
        // flits behind it may still be delivered before LinkError
        if (!rst_n[side] || !rst_n[PEER] || rx_flush || rdi_lp_linkerror[PEER] ||
            (tx_state == 4'h0 && tx_state_q[side][stack] != 4'h0)) begin
          for (int i = 0; i < sent[side][stack].size(); i++) sent[side][stack][i].may_lose = 1'b1;
        end
        tx_state_q[side][stack] = tx_state;
        rx_state_q[side][stack] = rx_state;

        // Sent flits
        if (!rst_n[side] || !flit_format(fdi_pl_format[side])) begin
          tx_count[side][stack] = 0;
        end else if (fdi_lp_valid[side][stack] && fdi_pl_ready[side][stack]) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (SLOTS == 1 || fdi_lp_lanes[side][stack*S+slot*SLOT_LANES]) begin
              tx_flit[side][stack][tx_count[side][stack]*PART+:PART] =
                  fdi_lp_data[side][stack*W+slot*PART+:PART];
              tx_count[side][stack]++;
              // A flit whose protocol identifier is 00b is dropped by the adapter
              if (tx_count[side][stack] == TRANSFERS && flit_protid(
                      tx_flit[side][stack], fdi_pl_format[side]
                  ) != 2'b00) begin
                lossy = !rst_n[PEER] || drop_state(rx_state);
                sent[side][stack].push_back('{tx_flit[side][stack], lossy});
                tx_count[side][stack] = 0;
              end else if (tx_count[side][stack] == TRANSFERS) begin
                tx_count[side][stack] = 0;
              end
            end
          end
        end

        // Delivered flits, matched against the oldest pending one
        if (!rst_n[PEER] || !flit_format(fdi_pl_format[PEER]) || rx_flush) begin
          rx_count[side][stack] = 0;
        end else if (fdi_pl_valid[PEER][stack] && fdi_lp_ready[PEER][stack]) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (SLOTS == 1 || fdi_pl_lanes[PEER][stack*S+slot*SLOT_LANES]) begin
              rx_flit[side][stack][rx_count[side][stack]*PART+:PART] =
                  fdi_pl_data[PEER][stack*W+slot*PART+:PART];
              rx_count[side][stack]++;
              if (rx_count[side][stack] == TRANSFERS) begin
                int index;
                index = -1;
                for (int i = 0; i < sent[side][stack].size(); i++) begin
                  if (sent[side][stack][i].data == rx_flit[side][stack]) begin
                    index = i;
                    break;
                  end
                  if (!sent[side][stack][i].may_lose) break;
                end
                if (index < 0) begin
                  mismatch_q[side][stack] <= 1'b1;
                end else begin
                  matched_q[side][stack] <= 1'b1;
                  repeat (index + 1) void'(sent[side][stack].pop_front());
                end
                rx_count[side][stack] = 0;
              end
            end
          end
        end
      end

      // ======================================================================
      // Order
      // ======================================================================
      // At 512 bytes the flit in the other slot of a beat whose first flit
      // failed its CRC with retry off is delivered in the lclk before the
      // receiver requests LinkError, so a mismatch is allowed in that lclk
      a_prop_stream :
      assert property (@(posedge clk) !mismatch_q[side][stack] || rdi_lp_linkerror[PEER]);

      c_prop_stream :
      cover property (@(posedge clk) matched_q[side][stack]);
    end
  end

endmodule
