// ============================================================================
// bkd_parity_bind.sv : binds the parity checker
// ============================================================================

bind bkd_parity bkd_parity_chk #(
    .RDI_BYTES(RDI_BYTES),
    .MODULES  (MODULES)
) u_chk (
    .*,
    .tx_pos   (u_tx_win.win_pos_q),
    .rx_pos   (u_rx_win.win_pos_q),
    .tx_period(u_tx_win.win_period),
    .rx_period(u_rx_win.win_period),
    .tx_old   (u_tx_win.win_old),
    .tx_new   (u_tx_win.win_new),
    .rx_old   (u_rx_win.win_old),
    .rx_new   (u_rx_win.win_new)
);
