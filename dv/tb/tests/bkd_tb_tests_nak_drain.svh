// ============================================================================
// bkd_tb_tests_nak_drain.svh : Counters of beats drained at an RDI exit
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

task automatic run_tests_nak_drain(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
