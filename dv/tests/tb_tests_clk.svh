`include "test_clk.svh"

// TEST SELECTION
task automatic run_test_clk(input string name, output bit found);
  found = 1'b1;
  if (clk_model == null) clk_model = new(BUILD);
  case (name)
    "clk_post_pass": test_clk_post_pass();
    "clk_lock_boundary": test_clk_lock_boundary();
    "clk_degraded": test_clk_degraded();
    "clk_loss": test_clk_loss();
    "clk_drift": test_clk_drift();
    "clk_dr9": test_clk_dr9();
    "clk_dr10": test_clk_dr10();
    "clk_dr11": test_clk_dr11();
    "clk_source_gap": test_clk_source_gap();
    "clk_warm": test_clk_warm();
    "clk_config": test_clk_config();
    "clk_load": test_clk_load();
    default: found = 1'b0;
  endcase
endtask
