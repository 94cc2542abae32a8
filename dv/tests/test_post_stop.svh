localparam logic [15:0] STOP_IMG_TRAILER = 16'h8014;
localparam logic [15:0] STOP_IMG_ERR_ADDR = 16'h8018;
localparam int STOP_MEM_LIMIT = 100_000;

// A stop key while the image check runs beside the MEM stage
task automatic test_post_stop_img();
  logic [15:0] readonly[4] = '{FULL_IMG_STATUS, FULL_IMG_CRC, STOP_IMG_TRAILER, STOP_IMG_ERR_ADDR};
  logic [31:0] held[4];
  logic [31:0] data;
  bit done;

  power_on_reset();
  engines_setup();
  check(engine_present[MB_STG_MEM] && engine_present[MB_STG_IMG],
        "post_stop_img needs the memory and image engines");
  tlm.stg_en = 5'b10100;
  tlm.set_parent(MB_STG_MEM, MB_STG_NONE);
  tlm.set_parent(MB_STG_IMG, MB_STG_NONE);
  tlm.wdog[MB_STG_MEM] = STOP_MEM_LIMIT;
  seq_configure();

  post_start_key();
  clocks(300);
  rd(SEQ_STATUS, data);
  check(data[SEQ_ST_ACTIVE] === 1'b1, "POST not active");
  check_eq("seq STATUS.STAGE while MEM runs", data[10:8], MB_STG_MEM);
  rd(FULL_IMG_STATUS, data);
  check_eq("IMG_STATUS.BUSY while the image is read", data[0], 1'b1);

  // both running stages record the stop
  run_key(MB_TGT_POST, KEY_STOP);
  tlm.post(MB_STG_MEM, MB_CODE_ABORT_KEY);
  wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
  check(done, "stopped POST never finished");
  figure("stop_img_post_cycles", post_done_cycle - post_start_cycle);
  check(post_pass === 1'b0, "post_pass_o after a stopped POST");
  check_bank("stop in MEM and IMG");
  check_flt("stop in MEM and IMG");
  rd(FULL_IMG_STATUS, data);
  check_eq("IMG_STATUS.BUSY after the stop", data[0], 1'b0);
  check_eq("IMG_STATUS.DONE after the stop", data[1], 1'b1);
  check_eq("IMG_STATUS.STATUS after the stop", data[4:2], MB_ST_ABORTED);

  // the read-only registers of the image reader ignore writes
  foreach (readonly[i]) rd(readonly[i], held[i]);
  foreach (readonly[i]) wr(readonly[i], ~held[i]);
  foreach (readonly[i]) rd_check(readonly[i], held[i], '1, "image register after a write");
endtask

// IMAGE CHECK ENDING AS THE STOP ARRIVES
localparam int STOP_SWEEP_BEFORE = 32;  // stop offsets before the calibrated end of the image, two bursts
localparam int STOP_SWEEP_AFTER = 3;
localparam int STOP_IMG_WORDS = 64;
localparam logic [31:0] STOP_IMG_TRAILER_VALUE = 32'hA663_59F1;  // CRC-32 of 252 zero bytes

// A 256-byte image of zeros that passes, read beside a long MEM stage
task automatic post_stop_short_image();
  power_on_reset();
  engines_setup();
  for (int w = 0; w < STOP_IMG_WORDS - 1; w++) ahb.poke(32'(4 * w), 32'h0);
  ahb.poke(32'(4 * (STOP_IMG_WORDS - 1)), STOP_IMG_TRAILER_VALUE);
  wr(FULL_IMG_BASE, 32'h0);
  wr(FULL_IMG_LEN, 32'(4 * STOP_IMG_WORDS));
  tlm.set_engine(MB_STG_IMG, MB_ST_PASS, MB_UNIT_CRC, MB_CODE_NONE, 8'd0, 100);
  tlm.stg_en = 5'b10100;
  tlm.set_parent(MB_STG_MEM, MB_STG_NONE);
  tlm.set_parent(MB_STG_IMG, MB_STG_NONE);
  tlm.wdog[MB_STG_MEM] = STOP_MEM_LIMIT;
  seq_configure();
endtask

// A stop key swept across the end of the image check
task automatic test_post_stop_img_end();
  logic [31:0] data;
  longint unsigned key;
  int finish;
  int kept;
  int aborted;
  bit done;

  // the end of the image without a stop, as seen by polling
  post_stop_short_image();
  post_start_key();
  key = cycle;
  do rd(FULL_IMG_STATUS, data); while (data[1] !== 1'b1 && cycle - key < 2000);
  check_eq("calibration: IMG_STATUS.DONE", data[1], 1'b1);
  finish = int'(cycle - key);
  figure("short_image_key_to_done_seen", finish);
  run_key(MB_TGT_POST, KEY_STOP);
  tlm.post(MB_STG_MEM, MB_CODE_ABORT_KEY, 1'b1);
  wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
  check(done, "calibration POST did not stop");
  check_bank("calibration");

  // Each stop keeps the image's own result or records ABORTED, as IMG_STATUS tells.
  kept = 0;
  aborted = 0;
  for (int offset = (finish > STOP_SWEEP_BEFORE) ? finish - STOP_SWEEP_BEFORE : 0;
       offset <= finish + STOP_SWEEP_AFTER; offset++) begin
    string what;
    bit finished;
    what = $sformatf("stop %0d cycles after the key", offset);
    post_stop_short_image();
    post_start_key();
    key = cycle;
    while (cycle - key < longint'(offset)) @(posedge clk);
    run_key(MB_TGT_POST, KEY_STOP);
    wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
    check(done, {what, ": POST did not stop"});
    rd(FULL_IMG_STATUS, data);
    check(data[4:2] == MB_ST_PASS || data[4:2] == MB_ST_ABORTED, $sformatf(
          "%s: IMG_STATUS.STATUS %0d", what, data[4:2]));
    finished = (data[4:2] == MB_ST_PASS);
    if (finished) kept++;
    else aborted++;
    tlm.post(MB_STG_MEM, MB_CODE_ABORT_KEY, finished);
    check_bank(what);
    check_flt(what);
  end
  figure("stops_with_image_result", kept);
  figure("stops_with_image_aborted", aborted);
  check(kept != 0 && aborted != 0, "the stops did not straddle the end of the image");
endtask

// CLK STAGE WATCHDOG MEETING A STOP
localparam int WDOG_STOP_LIMIT = 400;  // clk_ref cycles, far inside the lock timeout of clock 0
localparam int WDOG_STOP_BEFORE = 12;  // two clk_ref cycles ahead of the last ABORTED cycle
localparam int WDOG_STOP_PLAN = 10;  // clk_ref cycles ahead of the expiry

// wdog_stop_ref(clk_cycle): the clk_ref cycle in which clk edge clk_cycle falls
function automatic longint wdog_stop_ref(input longint clk_cycle);
  longint index;
  if (clka_edge_cycle.last(index) == 0) return -1;
  while (clka_edge_cycle[index] >= clk_cycle) begin
    if (clka_edge_cycle.prev(index) == 0) return -1;
  end
  return index;
endfunction

// wdog_stop_clear(what): empty bank, no watchdog fault, err_n_o high
task automatic wdog_stop_clear(input string what);
  wr(REG_BANK_CLR, {28'd0, MB_KEY_START});
  tlm.register_write(REG_BANK_CLR, {28'd0, MB_KEY_START}, 1'b0);
  wr(FLT_STATUS, 32'h1 << MB_SRC_WDOG);
  tlm.flt_clear(16'h1 << MB_SRC_WDOG);
  flt_first_empty();
  if (err_n !== 1'b1) wait_err_n(1'b1, 200, what);
endtask

// wdog_stop_key(key_ref, phase): a POST key one clk edge after a clk_ref
// edge. Every start then crosses to clk_ref alike, so the expiry keeps its
// distance from the key. Returns the clk_ref cycle of the key's access and
// the clk edges from that clk_ref edge to the access.
task automatic wdog_stop_key(output longint key_ref, output longint phase);
  @(posedge clk_ref);
  @(posedge clk);
  post_start_key();
  @(posedge clk);
  key_ref = wdog_stop_ref(longint'(key_access_cycle));
  phase = (key_ref < 0) ? -1 : longint'(key_access_cycle) - clka_edge_cycle[key_ref];
endtask

// The CLK stage alone with a limit of 400, and clock 0 a PLL whose lock never
// rises. A run without a stop dates done from its watchdog event and the
// expiry from done. The stop is then swept over every clk cycle from two
// clk_ref cycles before the last ABORTED cycle to done. The stage must record
// what the engine reports, and a watchdog failure must raise its fatal event
// even when the stop has already aborted the stage.
task automatic test_post_clk_wdog_stop();
  logic [31:0] expiry;
  logic [31:0] data;
  longint key_ref;
  longint phase;
  longint ref_phase;
  longint settle;
  longint lead;
  longint event_cycle;
  longint done;
  longint span;
  int aborted;
  int expired;

  if (clk_model == null) clk_model = new(BUILD);

  // clock 0 alone, clk kept on its own source
  clkm_reset(1'b0);
  for (int k = 0; k < clk_model.nclk; k++) clk_model.set_cfg(k, (k == 0) ? 32'h3 : 32'h0);
  clkm_program();
  clkm_plan_sources();
  clkm_source(0, CLKM_PERIOD_NS[0], 0.0, CLKM_NEVER_NS);
  ref_clocks(clk_model.window + 2);
  tlm.stg_en = CLKM_STG_CLK;
  tlm.wdog[MB_STG_CLK] = WDOG_STOP_LIMIT;
  seq_configure();
  stop_key_calibrate();
  clka_logging = 1'b1;
  fork
    clka_log_edges();
  join_none
  ref_clocks(4);

  // engine result at the expiry
  clkm_model_plain();
  clk_model.lock_seen[0] = mb_tlm_pkg::CLK_NEVER;
  clk_model.run(WDOG_STOP_LIMIT);
  expiry = clk_model.result;
  check_eq("model: status at the limit", expiry[2:0], MB_ST_FAIL);
  check_eq("model: code at the limit", expiry[15:8], MB_CODE_WDOG);

  // reference run without a stop
  wdog_stop_clear("reference");
  wdog_stop_key(key_ref, ref_phase);
  tlm.set_engine(MB_STG_CLK, expiry[2:0], expiry[7:4], expiry[15:8], expiry[23:16], 3000);
  tlm.post();
  clkm_post_wait("reference", 20_000);
  clocks(8);
  check(post_pass === tlm.post_pass, "reference: post_pass_o");
  check_bank("reference");
  clkm_check_registers("reference");
  clkm_check_faults("reference");
  rd(FLT_FIRST_TIME, data);
  event_cycle = longint'(flt_cycle(data));
  check_eq("reference: err_n_o fall after the watchdog event", 32'(err_fall_cycle - event_cycle),
           32'd2);

  // The event follows done by one cycle, and done is four clk edges after
  // the clk_ref edge that sends the result.
  done = event_cycle - 1;
  settle = -1;
  for (longint n = key_ref; n < key_ref + 2 * WDOG_STOP_LIMIT; n++) begin
    if (clka_edge_cycle.exists(n + 1) &&
        clka_edge_cycle[n+1] + mb_tlm_pkg::CLK_DONE_EDGES == done)
      settle = n;
  end
  check(settle >= 0, $sformatf(
        "reference: done in cycle %0d is not %0d clk edges after a clk_ref edge", done,
        mb_tlm_pkg::CLK_DONE_EDGES));
  if (settle < 0) begin
    clka_logging = 1'b0;
    return;
  end
  lead = settle - key_ref;
  figure("post_clk_wdog_stop_key_to_expiry_ref_cycles", lead);

  // start crossing, cycle S and the limit at the least
  check(lead >= WDOG_STOP_LIMIT + 6, $sformatf(
        "reference: expiry %0d clk_ref cycles after the key, ahead of the start and the limit",
        lead));
  span = mb_tlm_pkg::clk_done(settle, clka_edge_cycle) -
      mb_tlm_pkg::clk_last_abort(settle, clka_edge_cycle);
  figure("post_clk_wdog_stop_last_abort_to_done", span);

  aborted = 0;
  expired = 0;
  for (longint offset = -WDOG_STOP_BEFORE; offset <= span; offset++) begin
    string what;
    longint point;
    longint rise;
    int count_before;
    int count_after;
    int unsigned falls_before;
    bit failed;
    logic [31:0] rec;

    what = $sformatf("stop %0d cycles after the last ABORTED cycle", offset);
    wdog_stop_clear(what);
    flt_count(MB_SRC_WDOG, count_before);
    falls_before = err_falls;
    wdog_stop_key(key_ref, phase);
    check_eq({what, ": clk edges from the clk_ref edge to the key"}, 32'(phase), 32'(ref_phase));
    settle = key_ref + lead;

    // stop planned on the clk edges ahead
    ref_mid(settle - WDOG_STOP_PLAN, what);
    rise = clka_planned_last_abort(settle) + offset;
    stop_key_at(MB_TGT_POST, rise, what);
    clkm_post_wait(what, 20_000);
    clocks(8);

    // engine result judged on the edges as they fell
    point = mb_tlm_pkg::clk_last_abort(settle, clka_edge_cycle);
    done = mb_tlm_pkg::clk_done(settle, clka_edge_cycle);
    check(rise <= done, {what, ": stop after done"});
    rd(CLKM_RESULT, data);
    check_eq({what, ": clock RESULT.STATUS"}, data[22:20],
             (rise > point) ? MB_ST_FAIL : MB_ST_ABORTED);

    // the stage follows the engine's own result
    failed = (data[22:20] == MB_ST_FAIL);
    if (failed) begin
      expired++;
      clk_model.run(WDOG_STOP_LIMIT);
    end else begin
      aborted++;
      clk_model.state[0] = clk_model.ST_OFF;
      clk_model.result = mb_tlm_pkg::record(MB_ST_ABORTED, MB_UNIT_CLK, MB_CODE_NONE, 8'd0);
    end
    rec = clk_model.result;
    tlm.set_engine(MB_STG_CLK, rec[2:0], rec[7:4], rec[15:8], rec[23:16], 3000);
    tlm.post(MB_STG_CLK, MB_CODE_ABORT_KEY, 1'b0, failed);
    check(post_pass === tlm.post_pass, {what, ": post_pass_o"});
    check_bank(what);
    clkm_check_registers(what);
    clkm_check_faults(what);

    // exactly one watchdog event for a failure, none for a stop
    flt_count(MB_SRC_WDOG, count_after);
    check_eq({what, ": MB_SRC_WDOG events"}, count_after - count_before, int'(failed));
    if (failed && count_after != count_before) begin
      rd(FLT_FIRST_TIME, data);
      event_cycle = longint'(flt_cycle(data));
      check_eq({what, ": watchdog event after done"}, 32'(event_cycle - done), 32'd1);
      check(err_falls == falls_before + 1 && err_fall_cycle == event_cycle + 2, $sformatf(
            "%s: err_n_o fell %0d times, %0d cycles after the watchdog event", what,
            err_falls - falls_before, err_fall_cycle - event_cycle));
    end else if (!failed) begin
      check(err_falls == falls_before && err_n === 1'b1, {what, ": err_n_o fell"});
    end
    clka_forget(ref_cycle - 64);
  end
  clka_logging = 1'b0;
  figure("post_clk_wdog_stop_aborted", aborted);
  figure("post_clk_wdog_stop_expired", expired);
  check(aborted != 0 && expired != 0, "the stops did not straddle the expiry");
endtask
