`include "test_post_full.svh"

// TEST SELECTION
task automatic run_test_post(input string name, output bit found);
  found = 1'b1;
  case (name)
    "post_full_pass": test_post_full_pass();
    "post_full_rail": test_post_full_rail();
    "post_full_clock": test_post_full_clock();
    "post_full_mem": test_post_full_mem();
    "post_full_logic": test_post_full_logic();
    "post_full_image": test_post_full_image();
    "post_full_dr3_supply": test_post_full_dr3_supply();
    "post_full_dr3_warm": test_post_full_dr3_warm();
    "post_budget": test_post_budget();
    default: found = 1'b0;
  endcase
endtask
