// ============================================================================
// bkd_phy_model.sv : RDI state machine of a PHY pair
// ============================================================================

module bkd_phy_model (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] adapter_rst_n,
    input  logic [3:0] lp_state_req_a,
    input  logic [3:0] lp_state_req_b,
    input  logic       lp_linkerror_a,
    input  logic       lp_linkerror_b,
    input  logic       lp_stallack_a,
    input  logic       lp_stallack_b,
    output logic [3:0] pl_state_sts_a,
    output logic [3:0] pl_state_sts_b,
    output logic       pl_stallreq_a,
    output logic       pl_stallreq_b
);

  `include "bkd_defs.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================
  int    train_cycles = 64;
  int    retrain_cycles = 24;
  int    skew = 3;
  int    exit_skew = 0;
  int    stall_limit = 2000;
  int    dwell_cycles = 8;

  // While set, an acknowledged stall does not complete, so that a test can
  // choose the lclk of the state change (the stall limit still applies)
  bit    change_hold = 1'b0;

  // Counts and the first fault, read by the testbench
  int    active_entries = 0;
  int    retrains = 0;
  int    link_errors = 0;
  int    stall_count = 0;
  string fault = "";

  initial begin
    void'($value$plusargs("TRAIN=%d", train_cycles));
    void'($value$plusargs("RETRAIN_DELAY=%d", retrain_cycles));
    void'($value$plusargs("SKEW=%d", skew));
    void'($value$plusargs("EXIT_SKEW=%d", exit_skew));
  end

  // ==========================================================================
  // State
  // ==========================================================================
  typedef enum int {
    P_RESET,
    P_TRAIN,
    P_SKEW,
    P_ACTIVE,
    P_STALL,
    P_EXIT_SKEW,
    P_PARKED,
    P_LINKERROR
  } phase_e;

  phase_e       phase;
  int           count;
  int           skew_left;
  logic   [3:0] target;
  logic   [3:0] parked;
  bit           retrain_request = 1'b0;

  // PHY-initiated retrain, taken at the next Active cycle
  task automatic request_retrain();
    retrain_request = 1'b1;
  endtask

  function automatic bit both_want(logic [3:0] req);
    return lp_state_req_a == req && lp_state_req_b == req;
  endfunction

  function automatic logic [3:0] active_change();
    if (retrain_request || lp_state_req_a == BKD_REQ_RETRAIN || lp_state_req_b == BKD_REQ_RETRAIN)
      return BKD_ST_RETRAIN;
    if (lp_state_req_a == BKD_REQ_DISABLED || lp_state_req_b == BKD_REQ_DISABLED)
      return BKD_ST_DISABLED;
    if (lp_state_req_a == BKD_REQ_LINKRESET || lp_state_req_b == BKD_REQ_LINKRESET)
      return BKD_ST_LINKRESET;
    if (both_want(BKD_REQ_L1)) return BKD_ST_L1;
    if (both_want(BKD_REQ_L2)) return BKD_ST_L2;
    return BKD_ST_ACTIVE;
  endfunction

  // ==========================================================================
  // Transitions
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase          <= P_RESET;
      count          <= 0;
      skew_left      <= 0;
      target         <= BKD_ST_RESET;
      parked         <= BKD_ST_RESET;
      pl_state_sts_a <= BKD_ST_RESET;
      pl_state_sts_b <= BKD_ST_RESET;
      pl_stallreq_a  <= 1'b0;
      pl_stallreq_b  <= 1'b0;
    end else if ((lp_linkerror_a || lp_linkerror_b) && phase != P_LINKERROR) begin
      // LinkError is taken at once, without a stall
      phase          <= P_LINKERROR;
      count          <= 0;
      pl_state_sts_a <= BKD_ST_LINKERROR;
      pl_state_sts_b <= BKD_ST_LINKERROR;
      pl_stallreq_a  <= 1'b0;
      pl_stallreq_b  <= 1'b0;
      link_errors++;
    end else begin
      case (phase)
        P_RESET: begin
          if (both_want(BKD_REQ_ACTIVE)) begin
            phase <= P_TRAIN;
            count <= train_cycles;
          end
        end

        P_TRAIN: begin
          if (count > 1) begin
            count <= count - 1;
          end else begin
            active_entries++;
            if (skew >= 0) pl_state_sts_a <= BKD_ST_ACTIVE;
            if (skew <= 0) pl_state_sts_b <= BKD_ST_ACTIVE;
            skew_left <= (skew < 0) ? -skew : skew;
            phase     <= (skew == 0) ? P_ACTIVE : P_SKEW;
          end
        end

        P_SKEW: begin
          if (skew_left > 1) begin
            skew_left <= skew_left - 1;
          end else begin
            pl_state_sts_a <= BKD_ST_ACTIVE;
            pl_state_sts_b <= BKD_ST_ACTIVE;
            phase          <= P_ACTIVE;
          end
        end

        P_ACTIVE: begin
          if (active_change() != BKD_ST_ACTIVE) begin
            target <= active_change();
            retrain_request = 1'b0;
            pl_stallreq_a <= 1'b1;
            pl_stallreq_b <= 1'b1;
            phase         <= P_STALL;
            count         <= 0;
            stall_count++;
          end
        end

        // A side whose adapter is in reset cannot answer and is not waited for
        P_STALL: begin
          count <= count + 1;
          if ((lp_stallack_a || !adapter_rst_n[0]) && (lp_stallack_b || !adapter_rst_n[1]) &&
              !change_hold || count > stall_limit) begin
            if (count > stall_limit && fault == "")
              fault = $sformatf(
                  "stall not acknowledged within %0d lclk (ack a %0d b %0d)",
                  stall_limit,
                  lp_stallack_a,
                  lp_stallack_b
              );
            if (target == BKD_ST_RETRAIN) retrains++;
            if (exit_skew >= 0) begin
              pl_state_sts_a <= target;
              pl_stallreq_a  <= 1'b0;
            end
            if (exit_skew <= 0) begin
              pl_state_sts_b <= target;
              pl_stallreq_b  <= 1'b0;
            end
            skew_left <= (exit_skew < 0) ? -exit_skew : exit_skew;
            parked    <= target;
            phase     <= (exit_skew == 0) ? P_PARKED : P_EXIT_SKEW;
            count     <= 0;
          end
        end

        // The later side keeps its stall request until it leaves. The dwell
        // counts from the first side's exit, and neither side returns
        // before both have left.
        P_EXIT_SKEW: begin
          count <= count + 1;
          if (skew_left > 1) begin
            skew_left <= skew_left - 1;
          end else begin
            pl_state_sts_a <= target;
            pl_state_sts_b <= target;
            pl_stallreq_a  <= 1'b0;
            pl_stallreq_b  <= 1'b0;
            phase          <= P_PARKED;
          end
        end

        // Retrain, L1, L2, LinkReset or Disabled until both sides ask for Active
        P_PARKED: begin
          count <= count + 1;
          if (count >= dwell_cycles && both_want(BKD_REQ_ACTIVE)) begin
            if (parked == BKD_ST_RETRAIN || parked == BKD_ST_L1) begin
              phase <= P_TRAIN;
              count <= retrain_cycles;
            end else begin
              pl_state_sts_a <= BKD_ST_RESET;
              pl_state_sts_b <= BKD_ST_RESET;
              phase          <= P_RESET;
            end
          end
        end

        P_LINKERROR: begin
          count <= count + 1;
          if (count >= dwell_cycles && !lp_linkerror_a && !lp_linkerror_b) begin
            pl_state_sts_a <= BKD_ST_RESET;
            pl_state_sts_b <= BKD_ST_RESET;
            phase          <= P_RESET;
          end
        end

        default: phase <= P_RESET;
      endcase
    end
  end

  // ==========================================================================
  // Contract checks
  // ==========================================================================
  // A side that acknowledges a stall keeps its acknowledge until the request drops
  a_stallack_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n || !adapter_rst_n[0])
      pl_stallreq_a && lp_stallack_a |=> lp_stallack_a || !pl_stallreq_a);
  a_stallack_hold_b :
  assert property (@(posedge clk) disable iff (!rst_n || !adapter_rst_n[1])
      pl_stallreq_b && lp_stallack_b |=> lp_stallack_b || !pl_stallreq_b);

endmodule
