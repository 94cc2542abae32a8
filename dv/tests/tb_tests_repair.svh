`include "test_repair.svh"
`ifdef MB_TB_GROUP_lbist_post
`include "test_repair_budget.svh"
`endif
`include "test_repair_random.svh"
`include "test_rep_window.svh"

// TEST SELECTION
task automatic run_test_repair(input string name, output bit found);
  found = 1'b0;
  if (mem_model == null) mem_model = new(BUILD);
  fork
    // directed flow tests
    `TB_TEST(rep_maps)
    `TB_TEST(rep_back_to_back)
    `TB_TEST(rep_lane_ends)
    `TB_TEST(rep_rp2)
    `TB_TEST(rep_rp3)
    `TB_TEST(rep_rp4)
    `TB_TEST(rep_rp5)
    `TB_TEST(rep_cut_warm)
    `TB_TEST(rep_cut_stop)
    `TB_TEST(rep_cut_supply)
    `TB_TEST(rep_fn_load)
    `TB_TEST(rep_load_run)
    `TB_TEST(rep_load_bad_ucode)
    `TB_TEST(rep_sw_writes)
    `TB_TEST(rep_transparent)
    `TB_TEST(rep_irq)
    `TB_TEST(rep_repaired_stop)
    `TB_TEST(rep_fn_window)
    `TB_TEST(rep_fn_fault)
    `TB_TEST(rep_fn_flow)
    `TB_TEST(rep_fn_post)
    `TB_TEST(rep_fn_retry)
    `TB_TEST(rep_fn_stop)
    `TB_TEST(rep_fn_flow_stop)
`ifdef MB_TB_GROUP_lbist_post
    `TB_TEST(post_budget_repair)
`endif
    // random fault maps
    `TB_TEST(rep_random)
    `TB_TEST(rep_random_order)
    `TB_TEST(rep_random_subset)
    `TB_TEST(rep_random_spares)
    `TB_TEST(rep_random_link)
    `TB_TEST(rep_random_budget)
    `TB_TEST(rep_sram_model)
  join
endtask
