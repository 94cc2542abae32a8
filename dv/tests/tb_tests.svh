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
  case (name)
    "smoke": test_smoke();
    "apb_protocol": test_apb_protocol();
    "keys_stops": test_keys_stops();
    "keys_software": test_keys_software();
    "flt_w1c": test_flt_w1c();
    "flt_err": test_flt_err();
    "bank_records": test_bank_records();
    "bank_warm": test_bank_warm();
    "reset_warm_traffic": test_reset_warm_traffic();
    "reset_por_traffic": test_reset_por_traffic();
    "reset_warm_key": test_reset_warm_key();
    "xstart": test_xstart();
    "post_skipped": test_post_skipped();
    "post_missing": test_post_missing();
    "apb_random": test_apb_random();
    default: begin
      bit found;
      found = 1'b0;
      run_test_eng(name, found);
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
    end
  endcase
endtask
