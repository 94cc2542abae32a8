`include "test_clk.svh"
`include "test_clk_hold.svh"
`include "test_clk_abort.svh"
`include "test_clk_xing.svh"
`include "test_clk_busy.svh"
`include "test_clk_start.svh"

// TEST SELECTION
task automatic run_test_clk(input string name, output bit found);
  found = 1'b0;
  if (clk_model == null) clk_model = new(BUILD);
  fork
    `TB_TEST(clk_post_pass)
    `TB_TEST(clk_lock_boundary)
    `TB_TEST(clk_degraded)
    `TB_TEST(clk_loss)
    `TB_TEST(clk_drift)
    `TB_TEST(clk_dr9)
    `TB_TEST(clk_dr10)
    `TB_TEST(clk_dr11)
    `TB_TEST(clk_source_gap)
    `TB_TEST(clk_warm)
    `TB_TEST(clk_warm_order)
    `TB_TEST(clk_lone_reset)
    `TB_TEST(clk_xing_lone_ack)
    `TB_TEST(clk_lone_sweep)
    `TB_TEST(clk_config)
    `TB_TEST(clk_load)
    `TB_TEST(clk_held_stop)
    `TB_TEST(clk_abort_point)
    `TB_TEST(clk_busy_write)
    `TB_TEST(clk_busy_sweep)
    `TB_TEST(clk_reset_start)
    `TB_TEST(clk_warm_start)
    `TB_TEST(clk_lone_reset_start)
  join
endtask
