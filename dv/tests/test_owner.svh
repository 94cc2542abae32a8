// OWNERS AND REFUSALS OF THE RUN ARBITER
mb_tlm_pkg::mb_tlm_arb arb;

localparam logic [3:0] OWN_IGNORED_TARGETS[3] = '{4'd6, 4'd9, 4'd15};

task automatic owner_check(input string what);
  rd_check(SEQ_OWNER, arb.owner_word(), 32'h0000_03FF, {what, ": OWNER"});
endtask

// owner_key(what, target): a keyed start, with the refusal the model predicts
task automatic owner_key(input string what, input logic [3:0] target, input logic [5:0] mode = '0);
  mb_tlm_pkg::arb_outcome_t outcome;
  outcome = arb.key(target);
  run_key(target, MB_KEY_START, mode);
  if (outcome == mb_tlm_pkg::ARB_REFUSED) tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(target));
  clocks(4);
  note($sformatf("%s: %s", what, outcome.name()));
endtask

task automatic owner_selfcheck(input string what);
  mb_tlm_pkg::arb_outcome_t outcome;
  outcome = arb.selfcheck();
  wr(REG_SELFCHK, {28'd0, MB_KEY_START});
  if (outcome == mb_tlm_pkg::ARB_REFUSED)
    tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, mb_tlm_pkg::ARB_SELFCHK_ITEM);
  clocks(4);
  note($sformatf("%s: %s", what, outcome.name()));
endtask

// owner_ignored(what): start keys with targets above the scheduler change nothing
task automatic owner_ignored(input string what);
  logic [31:0] status;
  logic [31:0] run;
  rd(REG_STATUS, status);
  rd(REG_RUN, run);
  foreach (OWN_IGNORED_TARGETS[i]) begin
    check(arb.key(OWN_IGNORED_TARGETS[i]) == mb_tlm_pkg::ARB_IGNORED, "model: target not ignored");
    run_key(OWN_IGNORED_TARGETS[i]);
  end
  clocks(4);
  rd_check(REG_STATUS, status, 32'h0007_00FF, {what, ": STATUS after ignored targets"});
  rd_check(REG_RUN, run, '1, {what, ": RUN after ignored targets"});
  owner_check({what, ": ignored targets"});
  check_flt({what, ": ignored targets"});
endtask

// owner_refusals(what): BUSY_REFUSED set by the refusals so far, then cleared
task automatic owner_refusals(input string what);
  rd_check(REG_STATUS, 32'h1 << ST_BUSY_REFUSED, 32'h1 << ST_BUSY_REFUSED, {what, ": BUSY_REFUSED"});
  wr(REG_STATUS, 32'h1 << ST_BUSY_REFUSED);
  check_flt(what);
endtask

// owner_image(image): a short good image at its own base
task automatic owner_image(output img_case_t image);
  img_case_t cases[$];
  img_read_cases(cases);
  img_pick(cases, "good03", image);
  img_load(image);
endtask

// owner_mem_program(m): two elements on one memory, up w0 then down r0
task automatic owner_mem_program(input int m);
  bit w[6];
  bit inv[6];
  mem_model.ucode_sel = 1'b1;
  mem_model.bg = 1;
  mem_model.mem_en = 16'(1 << m);
  w = '{1, 0, 0, 0, 0, 0};
  inv = '{0, 0, 0, 0, 0, 0};
  mem_model.ucode[0] = mb_tlm_pkg::mem_element(w, inv, 1, 0);
  w = '{0, 0, 0, 0, 0, 0};
  mem_model.ucode[1] = mb_tlm_pkg::mem_element(w, inv, 1, 1);
  for (int e = 2; e < 8; e++) mem_model.ucode[e] = '0;
  mem_model.ucode_len = 1;
  mem_write_config();
endtask

// owner_untouched(what, m): no test access on any other memory
task automatic owner_untouched(input string what, input int m);
  for (int k = 0; k < MB_NMEM; k++)
    if (k != m) check_eq($sformatf("%s: test accesses of memory %0d", what, k), mem_test_ops[k], 0);
endtask

// owner_watch_post(seen, other): engines seen owned by POST, and any other owner
task automatic owner_watch_post(output bit seen[mb_tlm_pkg::NSTG], output bit other);
  logic [31:0] data;
  bit done;
  foreach (seen[e]) seen[e] = 1'b0;
  other = 1'b0;
  while (post_done !== 1'b1 && cycle - post_start_cycle < 400_000) begin
    rd(SEQ_OWNER, data);
    if (post_done === 1'b1) break;
    for (int e = 0; e < mb_tlm_pkg::NSTG; e++) begin
      if (data[2*e+:2] == MB_OWN_POST) seen[e] = 1'b1;
      else if (data[2*e+:2] != MB_OWN_NONE) other = 1'b1;
    end
    if (BUILD == 0 && rts_busy === 1'b1 && post_done !== 1'b1) begin
      fail("slice started during the POST");
      break;
    end
  end
  wait_post_done(20, done);
  check(done, "POST did not finish");
endtask

// POST OWNS MEM, LOGIC AND IMG
task automatic test_owner_post();
  img_case_t image;
  logic [31:0] img_rec;
  bit seen[mb_tlm_pkg::NSTG];
  bit other;
  int m;
  int unsigned rises;
  int unsigned ops;
  int unsigned convs;

  m = (BUILD == 1) ? 2 : 9;
  rts_begin();
  arb = new(BUILD);
  owner_mem_program(m);
  mem_fill_random(m);
  for (int k = 0; k < MB_NMEM; k++) mem_destructive[k] = mem_model.mem_en[k];
  mem_model.run_destructive();

  lbt.power_on_reset();
  lbt_load(lbt_case_name("short"));
  lbt_program();
  lbt_mon_clear();
  lbt.run(MB_OWN_POST);

  owner_image(image);
  wr(IMG_BASE_REG, image.base);
  wr(IMG_LEN_REG, image.len);
  ahb_clear();
  img_key_cycle = 0;
  img_rec = mb_tlm_pkg::img_result(image.crc, image.trailer);

  tlm.stg_en = 5'b11100;
  seq_configure();
  mem_model.stage(tlm, 1000);
  tlm.set_engine(MB_STG_LOGIC, lbt.result[22:20], MB_UNIT_LBIST, lbt.result[15:8], lbt.result[7:0],
                 1000);
  tlm.set_engine(MB_STG_IMG, img_rec[2:0], img_rec[7:4], img_rec[15:8], img_rec[23:16], 1000);
  if (BUILD == 0) begin
    rts_model.item_en = 32'(1) << (16 + m);
    rts_model.mem_words = 32;
    rts_write_config();
  end

  // keyed POST, then the requests that meet it
  check(arb.key(MB_TGT_POST) == mb_tlm_pkg::ARB_GRANTED, "model: POST refused");
  post_start_key();
  arb.post_stage(MB_ENG_MBIST);
  arb.post_stage(MB_ENG_CRC);
  owner_key("IMG during POST", MB_TGT_IMG);
  owner_selfcheck("self-check during POST");
  owner_key("LBIST during POST", MB_TGT_LBIST);
  owner_refusals("requests during POST");
  owner_ignored("POST");
  rises = rts_busy_rises;
  if (BUILD == 0) begin
    owner_key("scheduler during POST", MB_TGT_SCHED);
    rd_check(REG_STATUS, (32'h1 << ST_POST_BUSY) | (32'h1 << ST_SCHED_ON), 32'h0007_0000,
             "POST_BUSY and SCHED_ON");
    rts_window(1'b1);
  end

  owner_watch_post(seen, other);
  figure("owner_post_cycles", post_done_cycle - post_start_cycle);
  check(seen[MB_ENG_MBIST] && seen[MB_ENG_LBIST] && seen[MB_ENG_CRC], $sformatf(
        "OWNER never showed POST on MBIST %0d, LBIST %0d, CRC %0d", seen[MB_ENG_MBIST],
        seen[MB_ENG_LBIST], seen[MB_ENG_CRC]));
  check(!seen[MB_ENG_SUP] && !seen[MB_ENG_CLK], "a disabled stage's engine was owned");
  check(!other, "OWNER showed another owner during the POST");
  arb.post_end();

  // records and results against the models
  tlm.post();
  check(post_pass === tlm.post_pass, "post_pass_o");
  check_bank("POST");
  rd_check(MBI_RESULT, mem_model.result_word(), '1, "MEM RESULT");
  rd_check(MBI_FAIL_MAP, mem_model.fail_map_word(), '1, "MEM FAIL_MAP");
  owner_untouched("POST", m);
  mem_sb_settle(m);
  mem_compare_macro(m, "after the POST");
  lbt_check_result("POST LOGIC");
  lbt_check_signatures("POST LOGIC", lbt.run_doms);
  for (int d = 0; d < MB_NDOM; d++) lbt_check_exit($sformatf("POST domain %0d", d), d);
  for (int d = 2; d < MB_NDOM; d++)
    check(lbt_iso_rise[d] > lbt_iso_fall[d-2], $sformatf(
          "POST isolated domain %0d before domain %0d was released", d, d - 2));
  img_check_bus("POST IMG", image.base, image.len, 0);
  rd_check(IMG_CRC_REG, image.crc, '1, "POST IMG_CRC");
  check_flt("POST");

  // the slice that waited for the POST
  if (BUILD == 0) begin
    while (rts_busy !== 1'b1 && cycle < post_done_cycle + 40) @(posedge clk);
    check(rts_busy === 1'b1, "no slice after the POST ended");
    check_eq("slices up to the first one after the POST", rts_busy_rises - rises, 1);
    check(arb.slice(MB_ENG_MBIST), "model: slice refused");
    owner_check("slice after the POST");
    wait (rts_busy === 1'b0);
    arb.done(MB_ENG_MBIST);
    rts_window(1'b0);
    rts_wait_idle("slice after the POST");
    rts_check_slices("slice after the POST");
    rts_check_state("slice after the POST");
    run_key(MB_TGT_SCHED, KEY_STOP);
    arb.stop();
    clocks(4);
  end
  owner_check("after the POST");
  check_flt("after the POST");

  // second POST with LOGIC alone
  ops = mem_test_ops[m];
  convs = adc_convs.size();
  ahb_clear();
  tlm.stg_en = 5'b01000;
  seq_configure();
  lbt_mon_clear();
  lbt.run(MB_OWN_POST);
  tlm.set_engine(MB_STG_LOGIC, lbt.result[22:20], MB_UNIT_LBIST, lbt.result[15:8], lbt.result[7:0],
                 1000);
  check(arb.key(MB_TGT_POST) == mb_tlm_pkg::ARB_GRANTED, "model: second POST refused");
  post_start_key();
  owner_watch_post(seen, other);
  arb.post_end();
  tlm.post();
  check(post_pass === tlm.post_pass, "post_pass_o of the second POST");
  check_bank("POST with LOGIC alone");
  lbt_check_result("LOGIC alone");
  check(seen[MB_ENG_LBIST], "OWNER never showed POST on LBIST in the second POST");
  for (int e = 0; e < mb_tlm_pkg::NSTG; e++)
    if (e != MB_ENG_LBIST) check(!seen[e], $sformatf("disabled stage: engine %0d owned", e));
  check(!other, "OWNER showed another owner during the second POST");
  check_eq("test accesses in the second POST", mem_test_ops[m] - ops, 0);
  check_eq("image transfers in the second POST", ahb_log.size(), 0);
  check_eq("conversions in the second POST", adc_convs.size() - convs, 0);
  owner_check("after the second POST");
  check_flt("after the second POST");
endtask

// SOFTWARE OWNERS BESIDE EACH OTHER
task automatic test_owner_software();
  img_case_t image;
  bit done;
  int m;
  int unsigned rises;
  longint unsigned sw_done;

  m = (BUILD == 1) ? 1 : 4;
  rts_begin();
  arb = new(BUILD);
  mem_model.mem_en = 16'(1 << m);
  mem_write_config();
  mem_fill_random(m);
  for (int k = 0; k < MB_NMEM; k++) mem_destructive[k] = mem_model.mem_en[k];
  mem_model.run_destructive();
  if (BUILD == 0) begin
    rts_model.item_en = 32'(1) << (16 + m);
    rts_model.mem_words = 16;
    rts_write_config();
  end
  wr(REG_STATUS, 32'h0000_00FF);

  owner_key("software MBIST", MB_TGT_MBIST);
  owner_check("software MBIST");
  rd_check(REG_STATUS, 32'h1 << ST_SW_BUSY, 32'h0003_0000, "SW_BUSY");
  rd_check(MBI_STATUS, 32'h1, 32'h1, "March engine busy");

  owner_key("second MBIST", MB_TGT_MBIST);
  owner_key("POST beside MBIST", MB_TGT_POST);
  owner_refusals("refusals beside MBIST");

  // self-check beside the March run
  owner_selfcheck("self-check beside MBIST");
  owner_check("self-check beside MBIST");
  clocks(mb_tlm_pkg::LB_SELFCHK_CYCLES + 8);
  arb.done(MB_ENG_LBIST);
  rd_check(REG_STATUS, 32'h1 << ST_CHK_DONE, 32'h0000_0030, "CHK_DONE and CHK_FAIL beside MBIST");
  wr(REG_STATUS, 32'h0000_0030);
  owner_ignored("software MBIST");
  owner_check("after the refusals");

  // the image reader beside the March run, and a second image key
  owner_image(image);
  check(arb.key(MB_TGT_IMG) == mb_tlm_pkg::ARB_GRANTED, "model: IMG refused");
  img_start(image.base, image.len);
  owner_key("second IMG", MB_TGT_IMG);
  owner_check("IMG beside MBIST");
  owner_refusals("second IMG");
  img_wait_done(40_000, "IMG beside MBIST");
  arb.done(MB_ENG_CRC);
  img_check_bus("IMG beside MBIST", image.base, image.len, 0);
  img_check_result("IMG beside MBIST", mb_tlm_pkg::img_result(image.crc, image.trailer),
                   image.crc, image.trailer, 0, 32'd0);
  owner_check("after IMG");

  // scheduler enabled beside the software run
  rises = rts_busy_rises;
  if (BUILD == 0) begin
    owner_key("scheduler beside MBIST", MB_TGT_SCHED);
    rts_window(1'b1);
    clocks(300);
    rd_check(SCHED_SLICES, 32'h0, '1, "SLICES while software owns the March engine");
    rd_check(SCHED_STATUS, 32'h7, 32'h0000_000F, "scheduler STATUS with a request waiting");
    check_eq("slices while software owns the March engine", rts_busy_rises - rises, 0);

    // a waiting request is withdrawn with the window and comes back with it
    rts_window(1'b0);
    clocks(4);
    rd_check(SCHED_STATUS, 32'h1, 32'h0000_000F, "scheduler STATUS with the window closed");
    rts_window(1'b1);
    clocks(8);
    rd_check(SCHED_STATUS, 32'h7, 32'h0000_000F, "scheduler STATUS with the window open again");
    rd_check(SCHED_SLICES, 32'h0, '1, "SLICES after a withdrawn request");
  end

  lbt_wait_status(ST_SW_DONE, mem_model.run_ops() + 20_000, done);
  check(done, "software March run did not end");
  sw_done = cycle;
  arb.done(MB_ENG_MBIST);
  rd_check(REG_STATUS, 32'h4, ST_SW_EVENTS, "SW_DONE and SW_FAIL of the March run");
  wr(REG_STATUS, ST_SW_EVENTS);
  rd_check(MBI_LOG_STAT, mem_model.log_stat_word(), '1, "March LOG_STAT");
  mem_model.events(tlm);
  mem_sb_settle(m);
  owner_untouched("software MBIST", m);

  if (BUILD == 0) begin
    while (rts_busy !== 1'b1 && cycle < sw_done + 400) @(posedge clk);
    check(rts_busy === 1'b1, "no slice once the software run ended");
    check(arb.slice(MB_ENG_MBIST), "model: slice refused");
    owner_check("slice after the software run");
    wait (rts_busy === 1'b0);
    arb.done(MB_ENG_MBIST);
    rts_window(1'b0);
    rts_wait_idle("slice after the software run");
    rts_check_slices("slice after the software run");
    rts_check_state("slice after the software run");
    run_key(MB_TGT_SCHED, KEY_STOP);
    arb.stop();
    clocks(4);
  end else begin
    rd_check(MBI_RESULT, mem_model.result_word(), '1, "March RESULT");
    rd_check(MBI_FAIL_MAP, mem_model.fail_map_word(), '1, "March FAIL_MAP");
  end
  mem_compare_macro(m, "after the software run");
  owner_check("after the software run");

  // wrong key in a second March run
  wr(REG_STATUS, 32'h0000_00FF);
  owner_key("March run to be stopped", MB_TGT_MBIST);
  owner_check("March run to be stopped");
  clocks(2_000);
  run_key(MB_TGT_MBIST, 4'h3);
  arb.stop();
  lbt_wait_status(ST_SW_DONE, 2_000, done);
  check(done, "stopped March run did not end");
  arb.done(MB_ENG_MBIST);
  rd_check(MBI_RESULT, {9'd0, MB_ST_ABORTED, MB_UNIT_MBIST, 16'd0}, '1, "RESULT of a stopped run");
  rd_check(REG_STATUS, 32'hC, ST_SW_EVENTS, "SW_DONE and SW_FAIL of a stopped run");
  rd_check(MBI_STATUS, 32'h0, 32'h1, "March engine busy after the stop");
  mem_sb_forget(m);
  mem_overwritten[m] = 1'b0;
  owner_check("at the end");
  check_flt("software owners");
endtask

// SLICE OWNERS
task automatic test_owner_slice();
  img_case_t image;
  logic [31:0] data;
  int dom;
  int seg;
  int m;
  longint unsigned start;
  check(BUILD == 0, "owner_slice needs the scheduler of the large build");
  if (BUILD != 0) return;
  dom = 1;
  m = 14;
  rts_begin();
  mem_capture = -1;
  arb = new(BUILD);
  lbt.power_on_reset();
  lbt_load(lbt_case_name("short"));
  lbt_program();
  mem_fill_random(m);

  // logic slice
  wr(SCHED_ITEM_EN, 32'(1) << dom);
  owner_key("scheduler", MB_TGT_SCHED);
  rd(SCHED_DOM_STATE0 + 16'(4 * dom), data);
  seg = int'(data[1:0]);
  while (!lbt.mask_service[seg]) seg = (seg + 1) % 4;
  lbt_mon_clear();
  lbt.run(MB_OWN_SLICE, LBT_CONTINUE, dom, seg);
  rts_slices.delete();
  rts_window(1'b1);

  // The window closes as the first slice ends, to keep a second one from starting.
  fork
    begin
      wait (rts_busy === 1'b1);
      wait (rts_busy === 1'b0);
      rts_win = 1'b0;
    end
  join_none
  start = cycle;
  while (rts_busy !== 1'b1 && cycle - start < 200) @(posedge clk);
  check(rts_busy === 1'b1, "logic slice did not start");
  check(arb.slice(MB_ENG_LBIST), "model: logic slice refused");

  owner_image(image);
  check(arb.key(MB_TGT_IMG) == mb_tlm_pkg::ARB_GRANTED, "model: IMG refused");
  img_start(image.base, image.len);
  clocks(2);
  check(rts_busy === 1'b1, "logic slice ended before the image run started");
  owner_check("IMG beside a logic slice");
  rd_check(REG_STATUS, (32'h1 << ST_SCHED_ON) | (32'h1 << ST_SW_BUSY), 32'h0007_0000,
           "STATUS levels in a logic slice");

  owner_key("LBIST during a slice", MB_TGT_LBIST);
  owner_key("MBIST during a slice", MB_TGT_MBIST);
  owner_key("POST during a slice", MB_TGT_POST);
  owner_selfcheck("self-check during a slice");
  owner_refusals("refusals during a logic slice");
  owner_ignored("logic slice");

  img_wait_done(40_000, "IMG beside a logic slice");
  arb.done(MB_ENG_CRC);
  img_check_bus("IMG beside a logic slice", image.base, image.len, 0);
  img_check_result("IMG beside a logic slice", mb_tlm_pkg::img_result(image.crc, image.trailer),
                   image.crc, image.trailer, 0, 32'd0);

  while ((rts_busy === 1'b1 || rts_win === 1'b1) && cycle - start < 200_000) @(posedge clk);
  check(rts_busy === 1'b0, "logic slice did not end");
  check_eq("logic slices", rts_slices.size(), 1);
  arb.done(MB_ENG_LBIST);
  clocks(8);
  rd_check(SCHED_LAST, {1'b1, 2'b00, 5'(dom), 1'b0, lbt.result}, '1, "LAST of the logic slice");
  lbt_check_result("logic slice");
  lbt_check_signatures("logic slice", '{dom});
  lbt_check_ports("logic slice", '{dom});
  for (int d = 0; d < MB_NDOM; d++) begin
    if (d == dom) continue;
    check(lbt_iso_rise[d] < 0 && lbt_shift[d] == 0 && lbt_rst_pulses[d] == 0, $sformatf(
          "logic slice of domain %0d reached domain %0d", dom, d));
  end
  owner_untouched("logic slice", -1);
  owner_check("after the logic slice");

  // memory slice
  rd(SCHED_COVERED, data);
  rts_model.covered = data;
  rts_model.item_en = 32'(1) << (16 + m);
  rts_model.mem_words = 24;
  rts_model.slices = 1;
  rts_slices.delete();
  rts_write_config();
  mem_capture = MEM_CAPTURE_ALL;
  mem_trace.delete();
  lbt_mon_clear();
  rts_window(1'b1);
  wait (rts_busy === 1'b1);
  check(arb.slice(MB_ENG_MBIST), "model: memory slice refused");
  owner_check("memory slice");
  wait (rts_busy === 1'b0);
  arb.done(MB_ENG_MBIST);
  rts_window(1'b0);
  rts_wait_idle("memory slice");
  for (int d = 0; d < MB_NDOM; d++)
    check(lbt_iso_rise[d] < 0, $sformatf("memory slice isolated domain %0d", d));
  owner_untouched("memory slice", m);
  rts_check_slices("memory slice");
  rts_check_state("memory slice");

  run_key(MB_TGT_SCHED, KEY_STOP);
  arb.stop();
  clocks(4);
  owner_check("after the stop key");
  rd_check(REG_STATUS, 32'h0, 32'h0007_0000, "STATUS levels after the stop key");
  check_flt("slice owners");
endtask

// SOFTWARE LOGIC RUNS REFUSED AT START, AND THE SELF-CHECK BY RUN KEY
localparam logic [5:0] OWN_RUN_MODE_3 = 6'b000011;
localparam logic [5:0] OWN_KEY_SELFCHK = 6'b010000;

task automatic test_lbist_sw_start();
  int dom;
  lbt_setup(lbt_case_name("short"));
  arb = new(BUILD);
  dom = (BUILD == 1) ? 0 : 2;
  lbt.mask_sw = 4'h3;
  lbt_program_run();

  lbt_set_domains(4'b0000);
  lbt_sw_run("no_domain");
  if (BUILD == 0) begin
    lbt_set_domains(4'b0111);
    lbt_sw_run("three_domains");
  end else begin
    lbt_set_domains(4'b0010);
    lbt_sw_run("domain_outside_build");
  end
  lbt_set_domains(4'(1 << dom));
  lbt_sw_run("run_mode_3", OWN_RUN_MODE_3);
  lbt.mask_sw = 4'h0;
  lbt_program_run();
  lbt_sw_run("empty_software_mask");
  lbt.mask_sw = 4'h3;
  lbt_program_run();

  // a continue of two lanes that stopped at different intervals
  if (BUILD == 0) begin
    lbt_set_domains(4'b0001, 2);
    lbt_sw_run("lane0_two_intervals");
    lbt_set_domains(4'b0010, 3);
    lbt_sw_run("lane1_three_intervals");
    lbt_set_domains(4'b0011);
    lbt_sw_run("pair_continue_apart", LBT_CONTINUE);
  end
  owner_check("after the refused runs");

  // compare self-check through the run key, then with fault insertion
  lbt_set_domains(BUILD == 1 ? 4'b0001 : 4'b1010);
  lbt_sw_run("selfcheck_by_key", OWN_KEY_SELFCHK);
  rd_check(REG_STATUS, 32'h0, 32'h0000_0030, "CHK_DONE after a self-check by run key");
  lbt_sw_run("selfcheck_fault_by_key", OWN_KEY_SELFCHK | LBT_FAULT);
  check(lbt.result[15:8] == MB_CODE_SELFCHK, "model: self-check with fault insertion passed");
  owner_check("after the self-checks");
endtask

// IMAGE CONFIGURATION ERRORS IN THE IMG STAGE
task automatic test_img_post_config();
  string names[4] = '{"reset_length", "odd_length", "unaligned_base", "past_the_top"};
  logic [31:0] bases[4] = '{32'h0000_0000, 32'h0000_0100, 32'h0000_0102, 32'hFFFF_FF00};
  logic [31:0] lengths[4] = '{32'h0000_0000, 32'h0000_0106, 32'h0000_0100, 32'h0000_0104};
  bit done;
  power_on_reset();
  engines_setup();
  arb = new(BUILD);
  foreach (names[i]) begin
    string what;
    logic [31:0] rec;
    what = {"IMG stage, ", names[i]};
    check(mb_tlm_pkg::img_cfg_bad(bases[i], lengths[i]), {
          what, ": model does not call it a configuration error"});
    rec = mb_tlm_pkg::record(MB_ST_FAIL, MB_UNIT_CRC, MB_CODE_IMG_CFG, 8'd0);
    wr(IMG_BASE_REG, bases[i]);
    wr(IMG_LEN_REG, lengths[i]);
    ahb_clear();
    tlm.stg_en = 5'b10000;
    seq_configure();
    tlm.set_engine(MB_STG_IMG, rec[2:0], rec[7:4], rec[15:8], rec[23:16], 2);
    check(arb.key(MB_TGT_POST) == mb_tlm_pkg::ARB_GRANTED, "model: POST refused");
    post_start_key();
    wait_post_done(200, done);
    check(done, {what, ": POST did not finish"});
    arb.post_end();
    tlm.post();
    mb_tlm_pkg::eng_post_events(tlm);
    check(post_pass === 1'b0, {what, ": post_pass_o high"});
    check_bank(what);
    check_flt(what);
    check_eq({what, ": bus transfers"}, ahb_log.size(), 0);
    check(err_n === 1'b1, {what, ": err_n_o low for a configuration error"});
    owner_check(what);
  end
endtask
