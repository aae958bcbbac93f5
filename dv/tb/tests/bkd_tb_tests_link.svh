// ============================================================================
// bkd_tb_tests_link.svh : Parity, link state, register and reset tests
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.
task automatic run_tests_link(input string name, output bit found);
  found = 1'b0;
endtask
