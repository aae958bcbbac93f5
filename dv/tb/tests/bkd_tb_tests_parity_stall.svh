// ============================================================================
// bkd_tb_tests_parity_stall.svh : Stall requests near a parity window end
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

task automatic run_tests_parity_stall(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
