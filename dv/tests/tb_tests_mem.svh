`include "test_mem.svh"
`include "test_rts.svh"

// TEST SELECTION
task automatic run_test_mem(input string name, output bit found);
  found = 1'b1;
  if (mem_model == null) mem_model = new(BUILD);
  case (name)
    "mem_post_pass": test_mem_post_pass();
    "mem_faults": test_mem_faults();
    "mem_coupling_wrap": test_mem_coupling_wrap();
    "mem_log_overflow": test_mem_log_overflow();
    "mem_budget": test_mem_budget();
    "mem_ucode": test_mem_ucode();
    "mem_transparent": test_mem_transparent();
    "mem_warm_march": test_mem_warm_march();
    "mem_warm_transparent": test_mem_warm_transparent();
    "rts_enable": test_rts_enable();
    "rts_rotation": test_rts_rotation();
    "rts_preempt": test_rts_preempt();
    "rts_preempt_iso": test_rts_preempt_iso();
    "rts_period": test_rts_period();
    "rts_dr2": test_rts_dr2();
    "rts_dr7": test_rts_dr7();
    "rts_supply": test_rts_supply();
    "rts_warm": test_rts_warm();
    default: found = 1'b0;
  endcase
`ifndef MB_TB_GATE
  if (found && name.substr(0, 2) == "rts") begin
    figure("rts_slice_episodes_checked", dut.u_tb_mem_inv_chk.episodes);
    check_eq("slice episodes that changed memory", dut.u_tb_mem_inv_chk.violations, 0);
  end
`endif
endtask
