// POST WITH EVERY STAGE DISABLED
task automatic test_post_skipped();
  bit done;

  power_on_reset();
  engines_setup();
  tlm.stg_en = 5'b00000;
  seq_configure();
  for (int run = 0; run < 3; run++) begin
    post_start_key();
    tlm.post();
    wait_post_done(200, done);
    check(done, "POST with every stage disabled did not finish");
    figure("post_all_skipped_cycles", post_done_cycle - post_start_cycle);
    check(post_pass === 1'b1, "post_pass_o low with every stage disabled");
    check_bank($sformatf("all stages disabled, run %0d", run + 1));
    check_eq("post_done_o stays high", post_done, 1'b1);
  end
  rd_check(REG_STATUS, 32'h1, 32'h0003_0003, "STATUS after skipped POSTs");
  check_flt("all stages disabled");

  // the strap POST after a warm reset, stopped in its SUP stage
  post_en = 1'b1;
  warm_reset(6, 12);
  rd_check(REG_RUN, {9'd0, 3'(MB_STG_SUP), 3'd0, 1'b1, 16'd4}, '1, "RUN in the strap POST");
  run_key(MB_TGT_POST, KEY_STOP);
  engines_setup();
  tlm.post(MB_STG_SUP, MB_CODE_ABORT_KEY);
  watch_recording(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
  check(done, "strap POST did not stop");
  post_en = 1'b0;
  check_bank("strap POST stopped in SUP");
endtask

// POST THROUGH THE REAL UNITS WITH ENGINES THAT DO NOT ANSWER
task automatic post_missing_case(input string name, input logic [4:0] enables,
                                 input int unsigned sup_limit, input int unsigned mem_limit,
                                 input int unsigned img_limit, input int logic_parent,
                                 input int unsigned logic_limit = 2_097_152);
  logic [31:0] data;
  bit done;
  bit pend_seen;

  tlm.config_defaults();
  tlm.stg_en = enables;
  tlm.set_parent(MB_STG_LOGIC, logic_parent);
  tlm.wdog[MB_STG_SUP]   = sup_limit;
  tlm.wdog[MB_STG_MEM]   = mem_limit;
  tlm.wdog[MB_STG_IMG]   = img_limit;
  tlm.wdog[MB_STG_LOGIC] = logic_limit;
  seq_configure();
  post_start_key();
  tlm.post();
  tlm.print_bank(name);
  check(!tlm.hangs, {name, ": model predicts a hang, the case is wrong"});
  watch_recording(tlm.post_max + 200, done);
  check(done, {name, ": POST did not finish"});
  figure({name, "_cycles"}, post_done_cycle - post_start_cycle);
  check(
      post_done_cycle - post_start_cycle >= tlm.post_min &&
        post_done_cycle - post_start_cycle <= tlm.post_max + 3,
      $sformatf(
      "%s: POST took %0d cycles, model allows %0d to %0d",
      name,
      post_done_cycle - post_start_cycle,
      tlm.post_min,
      tlm.post_max
      ));
  check(post_pass === tlm.post_pass, {name, ": post_pass_o"});
  check_bank(name);
  check_flt(name);
  rd(SEQ_STATUS, data);
  check_eq({name, ": seq STATUS.STAGE"}, data[10:8], 5);
  check_eq({name, ": seq STATUS.RECORDED"}, data[20:16], 5'b11111);
  check_eq({name, ": seq STATUS.PASS"}, data[SEQ_ST_PASS], tlm.post_pass);
endtask

task automatic test_post_missing();
  power_on_reset();
  engines_setup();

  // reset parents: SUP fails on its watchdog and every child is skipped
  post_missing_case("sup_wdog", 5'b11111, 300, 262_144, 1_048_576, MB_STG_MEM);

  // MEM fails first, LOGIC is skipped, IMG fails later beside it
  post_missing_case("mem_then_img", 5'b11100, 32_768, 300, 2_000, MB_STG_MEM);

  // IMG fails first and waits in the pending slot for MEM and LOGIC
  post_missing_case("img_then_mem", 5'b11100, 32_768, 3_000, 100, MB_STG_MEM);

  // LOGIC without a parent also fails, after MEM
  post_missing_case("logic_no_parent", 5'b11100, 32_768, 200, 5_000, MB_STG_NONE, 400);

  // watchdog faults leave the error asserted
  check(err_n === 1'b0, "err_n_o high after watchdog failures");
endtask
