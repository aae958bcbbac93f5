// ============================================================================
// bkd_tb_tests_f2.svh : Format 2 and format corner tests
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.
task automatic run_tests_f2(input string name, output bit found);
  found = 1'b0;
endtask
