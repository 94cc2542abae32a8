`include "test_mem.svh"
`include "test_rts.svh"
`include "test_rts_reads.svh"
`include "test_mem_log.svh"

// TEST SELECTION
task automatic run_test_mem(input string name, output bit found);
  found = 1'b0;
  if (mem_model == null) mem_model = new(BUILD);
  fork
    `TB_TEST(mem_post_pass)
    `TB_TEST(mem_faults)
    `TB_TEST(mem_coupling_wrap)
    `TB_TEST(mem_log_overflow)
    `TB_TEST(mem_budget)
    `TB_TEST(mem_ucode)
    `TB_TEST(mem_transparent)
    `TB_TEST(mem_warm_march)
    `TB_TEST(mem_warm_transparent)
    `TB_TEST(mem_log_saturate)
    `TB_TEST(rts_enable)
    `TB_TEST(rts_rotation)
    `TB_TEST(rts_preempt)
    `TB_TEST(rts_preempt_iso)
    `TB_TEST(rts_period)
    `TB_TEST(rts_dr2)
    `TB_TEST(rts_dr7)
    `TB_TEST(rts_supply)
    `TB_TEST(rts_warm)
    `TB_TEST(rts_state_reads)
  join
`ifndef MB_TB_GATE
  if (found && name.substr(0, 2) == "rts") begin
    figure("rts_slice_episodes_checked", dut.u_tb_mem_inv_chk.episodes);
    check_eq("slice episodes that changed memory", dut.u_tb_mem_inv_chk.violations, 0);
  end
`endif
endtask
