// ============================================================================
// bkd_cov.vlt : Verilator settings of the coverage build
// ============================================================================

`verilator_config

// Line and branch coverage is counted for the RTL only
coverage_off -file "dv/model/*"
coverage_off -file "dv/tb/*"
