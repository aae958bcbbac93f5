// ============================================================================
// bkd_prop_lsm.sv : LSM Active only with RDI Active
// ============================================================================

module bkd_prop_lsm #(
    parameter int STACKS = 2
) (
    input logic                lclk,
    input logic                rst_n,
    input logic [4*STACKS-1:0] lsm_state,
    input logic [         3:0] lsm_rdi_sts,
    input logic                lsm_rdi_active,
    input logic [  STACKS-1:0] lsm_tx_en
);

  localparam logic [3:0] ACTIVE = 4'h1;

  for (genvar stack = 0; stack < STACKS; stack++) begin : g_stack
    a_prop_lsm_active :
    assert property (@(posedge lclk) disable iff (!rst_n)
        lsm_state[4*stack+:4] == ACTIVE |-> lsm_rdi_sts == ACTIVE);

    c_prop_lsm_active :
    cover property (@(posedge lclk) disable iff (!rst_n) lsm_state[4*stack+:4] == ACTIVE && $past(
        lsm_state[4*stack+:4]
    ) != ACTIVE);
  end

  a_prop_lsm_tx_en :
  assert property (@(posedge lclk) disable iff (!rst_n) lsm_tx_en != '0 |-> lsm_rdi_active);

endmodule
