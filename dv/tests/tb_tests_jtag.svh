`include "test_jtag.svh"
`include "test_jtag_cross.svh"
`include "test_jtag_runs.svh"
`include "test_jtag_random.svh"
`include "test_jtag_rules.svh"

// TEST SELECTION
task automatic run_test_jtag(input string name, output bit found);
  found = 1'b0;
  fork
    `TB_TEST(jtag_tap)
    `TB_TEST(jtag_clocks)
    `TB_TEST(jtag_lock)
    `TB_TEST(jtag_reset_sweep)
    `TB_TEST(jtag_clk_stopped)
    `TB_TEST(jtag_bad_scan)
    `TB_TEST(jtag_order)
    `TB_TEST(jtag_reset_traffic)
    `TB_TEST(jtag_tck_stop)
    `TB_TEST(jtag_targets)
    `TB_TEST(jtag_owner)
    `TB_TEST(jtag_apb_random)
    `TB_TEST(jtag_apb_sweep)
    `TB_TEST(jtag_opcodes)
    `TB_TEST(jtag_scan_rules)
    `TB_TEST(jtag_unmapped)
    `TB_TEST(jtag_warm_flags)
    `TB_TEST(jtag_por_release)
    `TB_TEST(jtag_key_port)
    `TB_TEST(jtag_frozen_key)
    `TB_TEST(jtag_owner_race)
    `TB_TEST(jtag_por_pending)
    `TB_TEST(jtag_read_pairs)
    `TB_TEST(jtag_guards)
    `TB_TEST(jtag_warm_read)
    `TB_TEST(jtag_tck_commit)
    `TB_TEST(jtag_key_mode)
    `TB_TEST(jtag_bank_race)
    `TB_TEST(jtag_sched_owner)
    `TB_TEST(jtag_release_key)
    `TB_TEST(jtag_ack_race)
    `TB_TEST(jtag_capture_race)
  join
endtask
