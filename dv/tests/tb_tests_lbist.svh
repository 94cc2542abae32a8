`include "test_lbist.svh"

// TEST SELECTION
task automatic run_test_lbist(input string name, output bit found);
  found = 1'b1;
  if (lbt == null) lbt = new(BUILD);
  case (name)
    "lbist_sw": test_lbist_sw();
    "lbist_timeline": test_lbist_timeline();
    "lbist_post": test_lbist_post();
    "lbist_stuck": test_lbist_stuck();
    "lbist_modes": test_lbist_modes();
    "lbist_wrong_key": test_lbist_wrong_key();
    "lbist_idle": test_lbist_idle();
    "lbist_chain_len": test_lbist_chain_len();
    "lbist_diag": test_lbist_diag();
    "lbist_selfcheck": test_lbist_selfcheck();
    "lbist_sig_access": test_lbist_sig_access();
    "lbist_preempt": test_lbist_preempt();
    "lbist_dr2": test_lbist_dr2();
    "lbist_dr4": test_lbist_dr4();
    "lbist_dr6": test_lbist_dr6();
    "lbist_warm_slice": test_lbist_warm_slice();
    "lbist_late_ack": test_lbist_late_ack();
    "lbist_iso_timeout": test_lbist_iso_timeout();
    default: found = 1'b0;
  endcase
endtask
