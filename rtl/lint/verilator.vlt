`verilator_config
// ============================================================================
// rtl/lint/verilator.vlt : Verilator lint waivers
// ============================================================================

// A comment in this file must not start with the word verilator, which makes
// it a directive. The banner names the file with its folder for that reason.

// Shared includes
// Every module includes the whole of bkd_defs.vh, and the register users the
// whole of bkd_regs.vh, and each uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/include/bkd_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/include/bkd_regs.vh" -match "*"
