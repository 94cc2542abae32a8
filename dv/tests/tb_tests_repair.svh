`include "test_repair.svh"
`include "test_repair_random.svh"

// TEST SELECTION
task automatic run_test_repair(input string name, output bit found);
  found = 1'b0;
  if (mem_model == null) mem_model = new(BUILD);
  fork
    // directed flow tests
    `TB_TEST(rep_smoke)
    // random fault maps
    `TB_TEST(rep_random)
    `TB_TEST(rep_random_order)
    `TB_TEST(rep_random_subset)
    `TB_TEST(rep_sram_model)
  join
endtask
