// Polls the sequencer while a POST runs. Stages must record in order, each once.
task automatic watch_recording(input int unsigned limit, output bit done);
  logic [31:0] data;
  logic [4:0] recorded_before;
  int unsigned waited;
  recorded_before = '0;
  waited = 0;
  done = 1'b0;
  while (waited < limit) begin
    rd(SEQ_STATUS, data);
    waited += 3;
    check(((data[20:16] + 5'd1) & data[20:16]) == 0, $sformatf(
          "stages recorded out of order: RECORDED %b", data[20:16]));
    check((data[20:16] & recorded_before) == recorded_before, "a recorded stage lost its flag");
    recorded_before = data[20:16];
    if (post_done === 1'b1) begin
      done = 1'b1;
      post_done_cycle = cycle;
      return;
    end
  end
endtask

// RESULT BANK RECORDS AND KEYED CLEAR
task automatic test_bank_records();
  logic [31:0] data;
  logic err;
  bit done;

  power_on_reset();
  engines_setup();
  check_bank("after power-on reset");

  // every stage disabled
  tlm.stg_en = 5'b00000;
  seq_configure();
  post_start_key();
  tlm.post();
  wait_post_done(200, done);
  check(done, "POST with every stage disabled did not finish");
  figure("post_all_skipped_cycles", post_done_cycle - post_start_cycle);
  check(post_pass === 1'b1, "post_pass_o low with every stage disabled");
  check_bank("all stages disabled");
  rd_check(SEQ_STATUS, {11'd0, 5'b11111, 5'd0, 3'd5, 4'd0, 1'b0, 1'b1, 1'b1, 1'b0}, 32'h001F_070F,
           "seq STATUS after POST");

  // records go back to NOT RUN when a POST on the missing memory engine starts
  tlm.stg_en = 5'b00100;
  tlm.wdog[MB_STG_MEM] = 3000;
  seq_configure();
  post_start_key();
  tlm.post();
  clocks(20);
  rd_check(REG_RUN, {9'd0, 3'(MB_STG_MEM), 3'd0, 1'b1, 16'd2} | mb_tlm_pkg::port_field(tlm.run_port),
           '1, "RUN at MEM");
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_MEM), 32'h0, '1, "MEM record NOT RUN while it runs");
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_LOGIC), 32'h0, '1, "LOGIC record NOT RUN");
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_IMG), 32'h0, '1, "IMG record NOT RUN");
  rd_check(REG_STAGE0, tlm.stage_rec[MB_STG_SUP], '1, "SUP record while MEM runs");
  rd_check(REG_PREV_RUN, 32'd1 | mb_tlm_pkg::port_field(tlm.prev_port), '1, "PREV_RUN while MEM runs");
  rd_check(REG_PEND, {1'b1, 7'd0, tlm.stage_rec[MB_STG_IMG][23:0]}, '1, "IMG in the pending slot");
  watch_recording(tlm.post_max + 100, done);
  check(done, "POST on the missing memory engine did not finish");
  figure("post_mem_wdog_cycles", post_done_cycle - post_start_cycle);
  check(
      post_done_cycle - post_start_cycle >= tlm.post_min &&
        post_done_cycle - post_start_cycle <= tlm.post_max + 3,
      $sformatf(
      "POST took %0d cycles, model allows %0d to %0d",
      post_done_cycle - post_start_cycle,
      tlm.post_min,
      tlm.post_max
      ));
  check(post_pass === 1'b0, "post_pass_o high after a watchdog failure");
  check_bank("memory watchdog");

  // the first failure is kept over the next run's
  tlm.wdog[MB_STG_MEM] = 100;
  seq_configure();
  post_start_key();
  tlm.post();
  wait_post_done(tlm.post_max + 100, done);
  check(done, "third POST did not finish");
  check_bank("second failure");

  // the bank clears only on a privileged full-word key
  apb.write_err(REG_BANK_CLR, 32'hA, PROT_USER, err);
  tlm.flt_event(MB_SRC_ACCESS, MB_CODE_ACCESS, 8'(MB_WIN_REG));
  apb.write_strb(REG_BANK_CLR, 32'hA, 4'b0001, PROT_PRIV, err);
  wr(REG_BANK_CLR, 32'h5);
  check_bank("refused clears");
  wr(REG_BANK_CLR, 32'hA);
  tlm.bank_clear();
  check_bank("keyed clear");

  // numbering starts again from the cleared bank
  post_start_key();
  tlm.post();
  wait_post_done(tlm.post_max + 100, done);
  check_bank("POST after clear");

  // a clear during a POST keeps it recording and numbered as cleared
  tlm.wdog[MB_STG_MEM] = 2000;
  seq_configure();
  post_start_key();
  tlm.post();
  clocks(40);
  wr(REG_BANK_CLR, 32'hA);
  tlm.run_number = 0;
  tlm.prev_number = 0;
  tlm.run_port = mb_tlm_pkg::PORT_STRAP;
  tlm.prev_port = mb_tlm_pkg::PORT_STRAP;
  tlm.first = mb_tlm_pkg::first_record(MB_STG_MEM, tlm.stage_rec[MB_STG_MEM]);
  foreach (tlm.prev_rec[s]) tlm.prev_rec[s] = '0;
  tlm.stage_rec[MB_STG_SUP] = '0;
  tlm.stage_rec[MB_STG_CLK] = '0;
  wait_post_done(tlm.post_max + 100, done);
  check(done, "POST with a clear in its middle did not finish");
  check_bank("clear in mid-run");
  check_flt("end of bank_records");
endtask

// RESULT BANK THROUGH A WARM RESET IN MID-RUN, RECOVERY AND THE STRAP POST
task automatic test_bank_warm();
  logic [31:0] data;
  bit done;
  int unsigned recovered_number;
  logic [31:0] recovered[MB_NUM_STAGES];

  power_on_reset();
  engines_setup();

  // MEM and IMG fail on their watchdogs while LOGIC is still running
  tlm.stg_en = 5'b11100;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_CLK);
  tlm.wdog[MB_STG_MEM]   = 100;
  tlm.wdog[MB_STG_LOGIC] = 40_000;
  tlm.wdog[MB_STG_IMG]   = 300;
  seq_configure();
  post_start_key();
  tlm.post();
  clocks(
      ((tlm.fail_time[MB_STG_IMG] > tlm.fail_time[MB_STG_MEM]) ? tlm.fail_time[MB_STG_IMG] :
          tlm.fail_time[MB_STG_MEM]) + mb_tlm_pkg::ABORT_TIMEOUT + 400);
  rd_check(REG_PEND, {1'b1, 7'd0, tlm.stage_rec[MB_STG_IMG][23:0]}, '1, "PEND before warm reset");
  rd_check(REG_RUN, {9'd0, 3'(MB_STG_LOGIC), 3'd0, 1'b1, 16'd1} | mb_tlm_pkg::port_field(tlm.run_port),
           '1, "RUN before warm reset");

  // warm reset while LOGIC runs, strap high so a new POST follows the recovery
  tlm.interrupt(MB_STG_LOGIC, 1'b1);
  post_en = 1'b1;
  warm_reset(6, 0);
  recovered_number = tlm.run_number;
  foreach (recovered[s]) recovered[s] = tlm.stage_rec[s];
  tlm.print_bank("tlm recovered");

  // the strap POST finds the recovered set and moves it to PREV
  clocks(30);
  rd(REG_RUN, data);
  check_eq("RUN.NUMBER of the strap POST", data[15:0], recovered_number + 1);
  check_eq("RUN.ACTIVE of the strap POST", data[16], 1'b1);
  rd_check(REG_PREV_RUN, recovered_number | mb_tlm_pkg::port_field(tlm.run_port), '1,
           "PREV_RUN after recovery");
  for (int s = 0; s < MB_NUM_STAGES; s++) begin
    rd_check(REG_PREV_STAGE0 + 16'(4 * s), recovered[s], '1, $sformatf("recovered PREV_STAGE%0d", s
             ));
  end
  rd_check(REG_ABORT, tlm.abort, '1, "ABORT after recovery");
  rd_check(REG_FIRST, tlm.first, '1, "FIRST after recovery");
  check(err_n === 1'b0, "err_n_o released by the warm reset");

  // The strap POST is stopped in its SUP stage, which outlasts these reads
  // with or without mb_sup, because later stages depend on engines still
  // missing from mb_top.
  run_key(MB_TGT_POST, KEY_STOP);
  post_start_cycle = cycle;
  engines_setup();
  tlm.post(MB_STG_SUP, MB_CODE_ABORT_KEY);
  wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
  check(done, "strap POST after the warm reset did not stop");
  figure("strap_post_stop_cycles", post_done_cycle - post_start_cycle);
  check_bank("strap POST stopped after warm reset");
  post_en = 1'b0;
endtask
