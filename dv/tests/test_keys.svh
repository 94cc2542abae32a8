// Sequencer set-up that keeps a POST busy on the missing memory engine.
task automatic keys_setup_long_post(input int unsigned mem_limit);
  engines_setup();
  tlm.stg_en = 5'b00100;
  tlm.wdog[MB_STG_MEM] = mem_limit;
  seq_configure();
endtask

task automatic wait_seq_idle(input int unsigned limit, input string what);
  logic [31:0] data;
  int unsigned waited;
  waited = 0;
  do begin
    rd(SEQ_STATUS, data);
    waited += 3;
  end while (data[SEQ_ST_ACTIVE] && waited < limit);
  check(!data[SEQ_ST_ACTIVE], $sformatf("%s: POST still active after %0d cycles", what, waited));
endtask

// KEYS AND STOPS OF THE POWER-ON TEST
task automatic test_keys_stops();
  logic [31:0] data;
  logic err;
  bit done;

  power_on_reset();
  keys_setup_long_post(100_000);

  // no start without a privileged full-word key write
  apb.write_err(REG_RUN_CTRL, {24'd0, MB_TGT_POST, MB_KEY_START}, PROT_USER, err);
  check(err === 1'b1, "unprivileged key write without PSLVERR");
  tlm.flt_event(MB_SRC_ACCESS, MB_CODE_ACCESS, 8'(MB_WIN_REG));
  apb.write_strb(REG_RUN_CTRL, {24'd0, MB_TGT_POST, MB_KEY_START}, 4'b0001, PROT_PRIV, err);
  check(err === 1'b1, "partial key write without PSLVERR");
  apb.write_strb(REG_BANK_CLR, 32'hA, 4'b0001, PROT_PRIV, err);
  clocks(20);
  rd_check(SEQ_STATUS, 32'h0, 32'h0000_0003, "seq STATUS after refused key writes");
  rd_check(REG_STATUS, 32'h0, 32'h0003_0000, "POST_BUSY and SW_BUSY after refused key writes");
  check_bank("after refused key writes");
  check(post_done === 1'b0, "post_done_o after refused key writes");

  // keyed POST runs and a second one is refused with BUSY
  post_start_key();
  clocks(30);
  rd(SEQ_STATUS, data);
  check(data[SEQ_ST_ACTIVE] === 1'b1, "keyed POST not active");
  check_eq("seq STATUS.STAGE while MEM runs", data[10:8], MB_STG_MEM);
  rd_check(REG_RUN, {9'd0, 3'(MB_STG_MEM), 3'd0, 1'b1, 16'd1} | mb_tlm_pkg::port_field(tlm.start_port),
           '1, "RUN while MEM runs");
  rd_check(REG_STATUS, 32'h1 << ST_POST_BUSY, 32'h0003_0000, "STATUS.POST_BUSY");
  post_start_key();
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_POST));
  run_key(MB_TGT_LBIST);
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_LBIST));
  run_key(MB_TGT_MBIST);
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_MBIST));
  clocks(4);
  rd_check(REG_STATUS, 32'h1 << ST_BUSY_REFUSED, 32'h0000_0040, "STATUS.BUSY_REFUSED");
  rd_check(REG_RUN, 32'd1, 32'h0000_FFFF, "run number after refused POST");
  check_flt("refused starts");

  // a stop key ends the POST after the abort time-out of the running stage
  run_key(MB_TGT_POST, KEY_STOP);
  tlm.post(MB_STG_MEM, MB_CODE_ABORT_KEY);
  wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
  check(done, "stopped POST never finished");
  figure("stop_to_post_done_cycles", post_done_cycle - post_start_cycle);
  check(post_pass === 1'b0, "post_pass_o after a stopped POST");
  check_bank("after key stop");
  rd_check(REG_STATUS, 32'h3, 32'h0000_0003, "STATUS.POST_DONE and POST_FAIL");

  // a stop with nothing active changes nothing
  run_key(MB_TGT_POST, 4'h0);
  clocks(10);
  check_bank("after an idle stop");

  // every key value other than 0xA stops
  for (int key = 0; key < 16; key++) begin
    if (key == MB_KEY_START) continue;
    tlm.stg_en = 5'b00100;
    post_start_key();
    clocks(20);
    run_key(4'(key % 5), 4'(key));
    tlm.post(MB_STG_MEM, MB_CODE_ABORT_KEY);
    wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
    check(done, $sformatf("POST not stopped by key 0x%h", key));
    check_bank($sformatf("after stop key 0x%h", key));
  end
  check_flt("after the key sweep");
endtask

// SOFTWARE RUNS, OWNERS AND THE SELF-CHECK KEY
task automatic test_keys_software();
  logic [31:0] data;
  int unsigned waited;

  power_on_reset();
  engines_setup();

  // software LBIST is granted and owns mb_lbist
  run_key(MB_TGT_LBIST);
  clocks(4);
  rd_check(SEQ_OWNER, 32'(MB_OWN_SW) << (2 * MB_ENG_LBIST), 32'h0000_03FF, "OWNER after LBIST key");
  rd_check(REG_STATUS, 32'h1 << ST_SW_BUSY, 32'h0003_0000, "STATUS.SW_BUSY");

  // POST and a second LBIST are refused while it runs, MBIST is not
  post_start_key();
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_POST));
  run_key(MB_TGT_LBIST);
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_LBIST));
  run_key(MB_TGT_MBIST);
  clocks(4);
  rd_check(SEQ_OWNER,
           (32'(MB_OWN_SW) << (2 * MB_ENG_LBIST)) | (32'(MB_OWN_SW) << (2 * MB_ENG_MBIST)),
           32'h0000_03FF, "OWNER with LBIST and MBIST");
  rd_check(REG_RUN, 32'h0, '1, "RUN after a refused POST");
  check_flt("software runs");

  // the self-check needs mb_lbist, so it is refused with item 0x0F
  wr(REG_SELFCHK, {27'd0, 1'b0, MB_KEY_START});
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'h0F);
  clocks(4);
  check_flt("refused self-check");

  // run stop aborts both, and the time-out releases the missing engines
  run_key(MB_TGT_LBIST, KEY_STOP);
  waited = 0;
  do begin
    rd(SEQ_OWNER, data);
    waited += 3;
  end while (data[9:0] != 0 && waited < mb_tlm_pkg::ABORT_TIMEOUT + 100);
  check_eq("OWNER after run stop", data[9:0], 0);
  figure("software_abort_release_cycles", waited);
  if (!engine_present[MB_STG_MEM] && !engine_present[MB_STG_LOGIC]) begin
    check(waited >= mb_tlm_pkg::ABORT_TIMEOUT - 8, $sformatf(
          "missing engines released after %0d cycles, before the abort time-out", waited));
  end
  rd_check(REG_STATUS, (32'h1 << ST_SW_DONE) | (32'h1 << ST_SW_FAIL), 32'h0003_000C,
           "STATUS after aborted software runs");

  // Self-check without fault insertion, granted now and stopped by its own
  // key. A present mb_lbist may finish first and must then pass.
  wr(REG_SELFCHK, {27'd0, 1'b0, MB_KEY_START});
  clocks(4);
  if (!engine_present[MB_STG_LOGIC]) begin
    rd_check(SEQ_OWNER, 32'(MB_OWN_SW) << (2 * MB_ENG_LBIST), 32'h0000_03FF, "OWNER in self-check");
  end
  wr(REG_SELFCHK, {27'd0, 1'b0, KEY_STOP});
  waited = 0;
  do begin
    rd(SEQ_OWNER, data);
    waited += 3;
  end while (data[9:0] != 0 && waited < mb_tlm_pkg::ABORT_TIMEOUT + 100);
  check_eq("OWNER after self-check stop", data[9:0], 0);
  if (engine_present[MB_STG_LOGIC]) begin
    rd(REG_STATUS, data);
    check_eq("STATUS.CHK_DONE after the self-check", data[4], 1'b1);
    figure("selfcheck_fail_flag", data[5]);
    if (data[5]) tlm.flt_event(MB_SRC_SELFCHK, MB_CODE_SELFCHK, 8'd0);
  end else begin
    rd_check(REG_STATUS, 32'h3 << 4, 32'h0000_0030,
             "STATUS.CHK_DONE and CHK_FAIL after self-check stop");
  end
  check_flt("after the self-check");
endtask
