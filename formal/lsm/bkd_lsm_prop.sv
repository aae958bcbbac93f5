// ============================================================================
// bkd_lsm_prop.sv : LSM Active only with RDI Active, proof harness
// ============================================================================

module bkd_lsm_prop (
    input logic       lclk,
    input logic       rst_n,
    input logic [3:0] rdi_pl_state_sts
);

  localparam logic [3:0] ACTIVE = 4'h1;

  logic [7:0] lsm_state;
  logic [3:0] lsm_rdi_sts;
  logic       lsm_rdi_active;
  logic [1:0] lsm_tx_en;
  logic       first_q = 1'b1;

  // Unit under proof. Inputs left open here are free in the proof
  bkd_lsm #(
      .STACKS  (2),
      .LCLK_KHZ(1)
  ) u_lsm (
      .lclk            (lclk),
      .rst_n           (rst_n),
      .rdi_pl_state_sts(rdi_pl_state_sts),
      .lsm_state       (lsm_state),
      .lsm_rdi_sts     (lsm_rdi_sts),
      .lsm_rdi_active  (lsm_rdi_active),
      .lsm_tx_en       (lsm_tx_en)
  );

  // Reset in the first cycle
  always_ff @(posedge lclk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // Active only with the registered RDI status Active
  ap_stack0_active :
  assert property (@(posedge lclk) (lsm_state[3:0] != ACTIVE) || (lsm_rdi_sts == ACTIVE));

  ap_stack1_active :
  assert property (@(posedge lclk) (lsm_state[7:4] != ACTIVE) || (lsm_rdi_sts == ACTIVE));

  ap_tx_enable :
  assert property (@(posedge lclk) (lsm_tx_en == 2'b00) || lsm_rdi_active);

  // Reachability
  cp_stack0_active :
  cover property (@(posedge lclk) lsm_state[3:0] == ACTIVE);

endmodule
