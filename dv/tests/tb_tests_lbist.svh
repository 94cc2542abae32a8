`include "test_lbist.svh"
`include "test_lbist_ctrl.svh"

// TEST SELECTION
task automatic run_test_lbist(input string name, output bit found);
  found = 1'b0;
  if (lbt == null) lbt = new(BUILD);
  fork
    `TB_TEST(lbist_sw)
    `TB_TEST(lbist_timeline)
    `TB_TEST(lbist_post)
    `TB_TEST(lbist_stuck)
    `TB_TEST(lbist_modes)
    `TB_TEST(lbist_wrong_key)
    `TB_TEST(lbist_idle)
    `TB_TEST(lbist_chain_len)
    `TB_TEST(lbist_diag)
    `TB_TEST(lbist_selfcheck)
    `TB_TEST(lbist_sig_access)
    `TB_TEST(lbist_preempt)
    `TB_TEST(lbist_dr2)
    `TB_TEST(lbist_dr4)
    `TB_TEST(lbist_dr6)
    `TB_TEST(lbist_warm_slice)
    `TB_TEST(lbist_late_ack)
    `TB_TEST(lbist_iso_timeout)
    `TB_TEST(lbist_tables)
    `TB_TEST(lbist_cfg_codes)
    `TB_TEST(lbist_warm_iso)
    `TB_TEST(lbist_rts_withdraw)
    `TB_TEST(lbist_post_stop)
    `TB_TEST(lbist_exit_stop)
    `TB_TEST(lbist_fail_stop)
    `TB_TEST(lbist_fail_timeout)
    `TB_TEST(lbist_post_timeout_pair)
  join
endtask
