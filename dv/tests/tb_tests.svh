// Every test is a fork branch of its own, which Verilator turns into a C++
// function of its own. A case statement put the whole test library into one
// function, which took the C++ compiler over twenty minutes to optimize.
// The flag is set before the test's first timing control.
`define TB_TEST(test) begin if (name == `"test`") begin found = 1'b1; test_``test(); end end

// A coverage model can hold one group of tests (+define+MB_TB_GROUP with one
// of the MB_TB_GROUP_* defines) on a machine short of memory. Without a
// group every test is present.
`ifndef MB_TB_GROUP
`define MB_TB_GROUP_core
`define MB_TB_GROUP_mem_clk
`define MB_TB_GROUP_lbist_post
`define MB_TB_GROUP_sched
`endif

`include "test_apb.svh"
`include "test_keys.svh"
`include "test_flt.svh"
`include "test_bank.svh"
`include "test_reset.svh"
`include "test_post.svh"
`include "test_random.svh"
`include "test_cover.svh"
`include "tb_tests_eng.svh"
`include "tb_tests_mem.svh"
`include "tb_tests_repair.svh"
`include "tb_tests_clk.svh"
`include "tb_tests_lbist.svh"
`include "tb_tests_post.svh"
`include "tb_tests_safety.svh"
`include "tb_tests_sched.svh"
`include "test_service.svh"
`include "test_regs.svh"
`include "test_sources.svh"
`include "test_bank_points.svh"
`include "tb_tests_jtag.svh"

// TEST SELECTION
task automatic run_test(input string name);
  bit found;
  found = 1'b0;
`ifdef MB_TB_GROUP_core
  fork
    `TB_TEST(smoke)
    `TB_TEST(apb_protocol)
    `TB_TEST(keys_stops)
    `TB_TEST(keys_software)
    `TB_TEST(flt_w1c)
    `TB_TEST(flt_err)
    `TB_TEST(bank_records)
    `TB_TEST(bank_warm)
    `TB_TEST(reset_warm_traffic)
    `TB_TEST(reset_por_traffic)
    `TB_TEST(reset_warm_key)
    `TB_TEST(xstart)
    `TB_TEST(post_skipped)
    `TB_TEST(post_missing)
    `TB_TEST(apb_random)
    `TB_TEST(cover_mbist_regs)
    `TB_TEST(cover_mbist_ucode)
    `TB_TEST(cover_config_regs)
    `TB_TEST(regs_reset)
    `TB_TEST(regs_walk)
    `TB_TEST(regs_status_irq)
    `TB_TEST(regs_ro_results)
    `TB_TEST(flt_sources)
    `TB_TEST(flt_sources_engines)
    `TB_TEST(flt_sources_rts)
    `TB_TEST(flt_iso_no_hang)
    `TB_TEST(bank_warm_points)
  join
  if (!found) run_test_eng(name, found);
  if (!found) run_test_safety(name, found);
  if (!found) run_test_service(name, found);
  if (!found) run_test_jtag(name, found);
`endif
`ifdef MB_TB_GROUP_mem_clk
  if (!found) run_test_clk(name, found);
  if (!found) run_test_mem(name, found);
  if (!found) run_test_repair(name, found);
`endif
`ifdef MB_TB_GROUP_sched
  if (!found) run_test_sched(name, found);
`endif
`ifdef MB_TB_GROUP_lbist_post
  if (!found) run_test_lbist(name, found);
  if (!found) run_test_post(name, found);
`endif
  if (!found) begin
    $display("ERROR: unknown test %s", name);
    $display("TEST FAILED");
    $fatal(1, "unknown test");
  end
endtask
