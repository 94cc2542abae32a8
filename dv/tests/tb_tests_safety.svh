`include "test_hung.svh"
`include "test_frozen.svh"

// TEST SELECTION
task automatic run_test_safety(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hung_lbist": test_hung_lbist();
    "hung_crc": test_hung_crc();
    "frozen_fatal": test_frozen_fatal();
    default: found = 1'b0;
  endcase
endtask
