`include "test_hung.svh"

// TEST SELECTION
task automatic run_test_safety(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hung_lbist": test_hung_lbist();
    "hung_crc": test_hung_crc();
    default: found = 1'b0;
  endcase
endtask
