// ============================================================================
// bkd_tb_tests_lm_period.svh : LinkMgmt messages across Active periods
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

task automatic run_tests_lm_period(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
