`include "test_window.svh"
`include "test_owner.svh"

// TEST SELECTION
task automatic run_test_sched(input string name, output bit found);
  found = 1'b0;
  if (mem_model == null) mem_model = new(BUILD);
  if (lbt == null) lbt = new(BUILD);
  if (clk_model == null) clk_model = new(BUILD);
  fork
    `TB_TEST(rts_close_cycle)
    `TB_TEST(rts_held_ack)
    `TB_TEST(rts_spacing)
    `TB_TEST(rts_prepared)
    `TB_TEST(rts_clock_fault)
    `TB_TEST(rts_mixed_rotation)
    `TB_TEST(owner_post)
    `TB_TEST(owner_software)
    `TB_TEST(owner_slice)
    `TB_TEST(lbist_sw_start)
    `TB_TEST(img_post_config)
  join
`ifndef MB_TB_GATE
  if (found && name.substr(0, 2) == "rts") begin
    figure("rts_slice_episodes_checked", dut.u_tb_mem_inv_chk.episodes);
    check_eq("slice episodes that changed memory", dut.u_tb_mem_inv_chk.violations, 0);
  end
`endif
endtask
