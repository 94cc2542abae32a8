`include "test_post_full.svh"
`include "test_post_stop.svh"

// TEST SELECTION
task automatic run_test_post(input string name, output bit found);
  found = 1'b0;
  fork
    `TB_TEST(post_full_pass)
    `TB_TEST(post_full_rail)
    `TB_TEST(post_full_clock)
    `TB_TEST(post_full_mem)
    `TB_TEST(post_full_logic)
    `TB_TEST(post_full_image)
    `TB_TEST(post_full_dr3_supply)
    `TB_TEST(post_full_dr3_warm)
    `TB_TEST(post_budget)
    `TB_TEST(post_stop_img)
    `TB_TEST(post_stop_img_end)
    `TB_TEST(post_clk_wdog_stop)
  join
endtask
