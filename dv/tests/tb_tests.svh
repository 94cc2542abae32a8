// Every test is a fork branch of its own, which Verilator turns into a C++
// function of its own. A case statement put the whole test library into one
// function, which took the C++ compiler over twenty minutes to optimize.
// The flag is set before the test's first timing control.
`define TB_TEST(test) begin if (name == `"test`") begin found = 1'b1; test_``test(); end end

`include "test_apb.svh"
`include "test_keys.svh"
`include "test_flt.svh"
`include "test_bank.svh"
`include "test_reset.svh"
`include "test_post.svh"
`include "test_random.svh"
`include "tb_tests_eng.svh"
`include "tb_tests_mem.svh"
`include "tb_tests_clk.svh"
`include "tb_tests_lbist.svh"
`include "tb_tests_post.svh"
`include "tb_tests_safety.svh"
`include "test_service.svh"

// TEST SELECTION
task automatic run_test(input string name);
  bit found;
  found = 1'b0;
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
  join
  if (!found) run_test_eng(name, found);
  if (!found) run_test_clk(name, found);
  if (!found) run_test_mem(name, found);
  if (!found) run_test_lbist(name, found);
  if (!found) run_test_post(name, found);
  if (!found) run_test_safety(name, found);
  if (!found) run_test_service(name, found);
  if (!found) begin
    $display("ERROR: unknown test %s", name);
    $display("TEST FAILED");
    $fatal(1, "unknown test");
  end
endtask
