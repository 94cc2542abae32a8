// SCHEDULER REGISTERS USED HERE
localparam logic [15:0] LBT_RTS_STATUS = 16'h9000;
localparam logic [15:0] LBT_RTS_SLICES = 16'h9018;
localparam int LBT_RTS_ST_REQ = 2;
localparam int LBT_RTS_ST_BUSY = 3;

// lbt_table_fill(seed, golden, xmask, salt): distinct values in every entry of window 7
task automatic lbt_table_fill(output logic [31:0] seeds[16], output logic [63:0] goldens[16],
                              output logic [63:0] xmasks[16], input logic [31:0] salt);
  for (int e = 0; e < 16; e++) begin
    seeds[e]   = salt ^ {4{8'(e)}} ^ 32'h5A00_00A5;
    goldens[e] = {salt ^ 32'h0F1E_2D3C ^ 32'(e << 24), ~salt ^ 32'(e * 32'h0101)};
    xmasks[e]  = {~salt ^ 32'(e << 8), salt ^ 32'(e * 32'h0100_0001)};
  end
endtask

// lbt_table_check(what, seeds, goldens, xmasks): every word of window 7 reads back
task automatic lbt_table_check(input string what, input logic [31:0] seeds[16],
                               input logic [63:0] goldens[16], input logic [63:0] xmasks[16]);
  logic [63:0] mask;
  mask = (lbt.nchain >= 64) ? '1 : ((64'd1 << lbt.nchain) - 1);
  for (int e = 0; e < 16; e++) begin
    rd_check(LBT_SEED + 16'(4 * e), seeds[e], '1, $sformatf("%s: SEED%0d", what, e));
    rd_check(LBT_GOLDEN + 16'(8 * e), goldens[e][31:0], '1, $sformatf("%s: GOLDEN%0d low", what, e));
    rd_check(LBT_GOLDEN + 16'(8 * e + 4), goldens[e][63:32], '1, $sformatf(
             "%s: GOLDEN%0d high", what, e));
  end
  for (int i = 0; i < 4 * MB_NDOM; i++) begin
    rd_check(LBT_XMASK + 16'(8 * i), xmasks[i][31:0] & mask[31:0], '1, $sformatf(
             "%s: XMASK%0d low", what, i));
    rd_check(LBT_XMASK + 16'(8 * i + 4), xmasks[i][63:32] & mask[63:32], '1, $sformatf(
             "%s: XMASK%0d high", what, i));
  end
endtask

task automatic lbt_table_write(input logic [31:0] seeds[16], input logic [63:0] goldens[16],
                               input logic [63:0] xmasks[16]);
  for (int e = 0; e < 16; e++) begin
    wr(LBT_SEED + 16'(4 * e), seeds[e]);
    lbt_wr64(LBT_GOLDEN + 16'(8 * e), goldens[e]);
  end
  for (int i = 0; i < 4 * MB_NDOM; i++) lbt_wr64(LBT_XMASK + 16'(8 * i), xmasks[i]);
endtask

// TESTS

// Seeds, goldens and X-masks read back in every bit, and hold while a run is busy
task automatic test_lbist_tables();
  logic [31:0] seeds  [16];
  logic [63:0] goldens[16];
  logic [63:0] xmasks [16];
  logic [31:0] data;
  int dom;

  // reset contents
  power_on_reset();
  if (lbt == null) lbt = new(BUILD);
  lbt.power_on_reset();
  lbt_load(lbt_case_name("reset"));
  for (int i = 0; i < 4 * MB_NDOM; i++) begin
    check_eq($sformatf("model: reset XMASK%0d", i), lbt.xmask[i][31:0] | lbt.xmask[i][63:32], 0);
    rd_check(LBT_XMASK + 16'(8 * i), 32'h0, '1, $sformatf("reset XMASK%0d low", i));
    rd_check(LBT_XMASK + 16'(8 * i + 4), 32'h0, '1, $sformatf("reset XMASK%0d high", i));
  end

  // a pattern and its complement, so every bit is written both ways
  lbt_table_fill(seeds, goldens, xmasks, 32'hC33C_9669);
  lbt_table_write(seeds, goldens, xmasks);
  lbt_table_check("pattern", seeds, goldens, xmasks);
  for (int e = 0; e < 16; e++) begin
    seeds[e]   = ~seeds[e];
    goldens[e] = ~goldens[e];
    xmasks[e]  = ~xmasks[e];
  end
  lbt_table_write(seeds, goldens, xmasks);
  lbt_table_check("complement", seeds, goldens, xmasks);

  // writes while the engine is busy are dropped, so the run still meets its goldens
  lbt_load(lbt_case_name("short"));
  lbt_program();
  dom = (BUILD == 1) ? 0 : 3;
  lbt_set_domains(4'(1 << dom));
  lbt_sw_start('0);
  while (iso_req[dom] !== 1'b1) @(posedge clk);
  rd(LBT_STATUS, data);
  check_eq("STATUS.BUSY in the run", data[LBT_ST_BUSY], 1'b1);
  lbt_table_fill(seeds, goldens, xmasks, 32'h0FF0_A55A);
  lbt_table_write(seeds, goldens, xmasks);
  rd(LBT_STATUS, data);
  check_eq("STATUS.BUSY after the writes", data[LBT_ST_BUSY], 1'b1);
  for (int e = 0; e < 16; e++) begin
    seeds[e]   = lbt.seed[e];
    goldens[e] = lbt.golden[e];
  end
  for (int i = 0; i < 4 * MB_NDOM; i++) xmasks[i] = lbt.xmask[i];
  lbt_table_check("written while busy", seeds, goldens, xmasks);
  lbt_sw_finish("busy_writes");
  lbt_table_check("after the run", seeds, goldens, xmasks);
endtask

// Start-time and in-run configuration errors that no other test reaches
task automatic test_lbist_cfg_codes();
  bit done;
  int dom;
  int rec;
  logic [25:0] rec_saved;

  lbt_setup(lbt_case_name("short"));
  lbt.mask_sw = 4'hF;
  lbt_program_run();

  // two lanes at different points cannot continue together
  if (BUILD == 0) begin
    lbt_set_domains(4'b0001, 2);
    lbt_sw_run("lane0_two_intervals");
    lbt_set_domains(4'b0010, 3);
    lbt_sw_run("lane1_three_intervals");
    lbt_set_domains(4'b0011, 0);
    lbt_sw_run("continue_apart", LBT_CONTINUE);
    check_eq("model: continue of lanes apart", lbt.result[15:8], MB_CODE_LB_CFG);
  end

  // a record with zero patterns fails the run through the exit path
  dom = (BUILD == 1) ? 0 : 2;
  rec = lbt.seg_start[0];
  rec_saved = lbt.rec[rec];
  wr(LBT_RECORD + 16'(4 * rec), {6'd0, rec_saved[25:16], 16'd0});
  lbt_set_domains(4'(1 << dom));
  lbt_sw_start('0);
  lbt.result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_CFG, 8'h00};
  lbt.source = MB_SRC_LOGIC_CFG;
  lbt_wait_status(ST_SW_DONE, 5000, done);
  check(done, "zero-pattern run did not finish");
  lbt_check_result("zero_patterns");
  check(lbt_clamp_rise[dom] >= 0, "zero_patterns: the domain was never isolated");
  check_eq("zero_patterns: shift cycles", lbt_shift[dom], 0);
  lbt_check_exit("zero_patterns", dom);
  lbt_check_events("zero_patterns");
  wr(LBT_RECORD + 16'(4 * rec), {6'd0, rec_saved});

  // the LOGIC stage of a POST with an empty POST mask
  lbt.mask_post = 4'h0;
  lbt_program_run();
  tlm.stg_en = 5'b01000;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_NONE);
  lbt_mon_clear();
  lbt.run(MB_OWN_POST);
  check_eq("model: POST with an empty mask", lbt.result[15:8], MB_CODE_LB_CFG);
  tlm.set_engine(MB_STG_LOGIC, lbt.result[22:20], MB_UNIT_LBIST, lbt.result[15:8], lbt.result[7:0],
                 100);
  seq_configure();
  post_start_key();
  tlm.post();
  tlm.flt_event(lbt.source, lbt.result[15:8], lbt.result[7:0]);
  wait_post_done(5000, done);
  check(done, "POST with an empty POST mask did not finish");
  check(post_pass === 1'b0, "post_pass_o high with an empty POST mask");
  check_bank("POST with an empty mask");
  check_flt("POST with an empty mask");
  lbt_check_result("post_empty_mask");
  for (int d = 0; d < MB_NDOM; d++)
    check(lbt_iso_rise[d] < 0, $sformatf("post_empty_mask: domain %0d isolated", d));
endtask

// A warm reset while a request waits for its acknowledge, and a run that waits for the release
task automatic test_lbist_warm_iso();
  int dom;
  int doms[$];
  bit done;
  logic [31:0] data;
  longint unsigned start;

  lbt_setup(lbt_case_name("short"));
  dom = (BUILD == 1) ? 0 : 2;
  doms.push_back(dom);
  lbt_set_domains(4'(1 << dom));
  lbt_ack_never[dom] = 1'b1;
  lbt_reset_excuse[dom] = 1'b1;
  lbt_sw_start('0);
  while (iso_req[dom] !== 1'b1) @(posedge clk);
  clocks(6);

  // warm reset: the request is held, then withdrawn without a domain reset
  lbt_mon_clear();
  @(negedge clk);
  rst_n = 1'b0;
  clocks(6);
  check(iso_req[dom] === 1'b1 && clamp[dom] === 1'b0, "request not held through the warm reset");
  @(negedge clk);
  rst_n = 1'b1;
  tlm.warm_reset();
  lbt.warm_reset();

  // The acknowledge now rises late and stays up, which holds off the release.
  lbt_ack_force[dom] = 1'b1;
  clocks(8);
  check(iso_req[dom] === 1'b0, "request not withdrawn after the warm reset");
  check(clamp[dom] === 1'b0 && test_mode[dom] === 1'b0, "withdrawn domain clamped");
  check_eq("withdrawn domain: resets", lbt_rst_pulses[dom], 0);

  // a run of the withdrawn domain started meanwhile waits without isolating, and a stop ends it
  lbt_mon_clear();
  lbt_set_domains(4'(1 << dom));
  run_key(MB_TGT_LBIST);
  clocks(40);
  rd(LBT_STATUS, data);
  check_eq("waiting run: STATUS.BUSY", data[LBT_ST_BUSY], 1'b1);
  for (int d = 0; d < MB_NDOM; d++)
    check(lbt_iso_rise[d] < 0, $sformatf("waiting run: domain %0d requested", d));
  lbt_stop("warm_wait_stop");
  check_eq("warm_wait_stop: resets", lbt_rst_pulses[dom], 0);
  lbt_check_events("warm_wait_stop");

  // the acknowledge falls and the domain runs again
  lbt_ack_force[dom] = 1'b0;
  lbt_ack_never[dom] = 1'b0;
  clocks(8);
  lbt_reset_excuse[dom] = 1'b0;
  lbt_load(lbt_case_name("short"));
  lbt_program();
  lbt_set_domains(4'(1 << dom));
  lbt_sw_run("after_warm_withdraw");

  // an acknowledge that never falls fails the next run at its isolation timeout
  lbt.iso_timeout = 40;
  lbt_program_run();
  lbt_ack_force[dom] = 1'b1;
  clocks(8);
  lbt_sw_start('0);
  lbt.result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_ISO_TO, 8'(dom)};
  lbt.source = MB_SRC_LOGIC;
  lbt_wait_status(ST_SW_DONE, 400, done);
  check(done, "run with the acknowledge held high did not end");
  lbt_check_result("ack_held_high");
  check(lbt_iso_rise[dom] < 0, "ack_held_high: request raised while the acknowledge was high");
  lbt_check_events("ack_held_high");
  lbt_ack_force[dom] = 1'b0;
  start = cycle;
  while (iso_ack[dom] !== 1'b0 && cycle - start < 100) @(posedge clk);
  clocks(8);
  check(iso_req[dom] === 1'b0 && clamp[dom] === 1'b0, "ack_held_high: isolation left up");
endtask

// A slice request withdrawn before its grant, and one granted as its window closes
task automatic test_lbist_rts_withdraw();
  int dom;
  bit busy_seen;
  logic [31:0] data;
  longint unsigned closed;
  longint unsigned start;

  check(BUILD == 0, "lbist_rts_withdraw needs the scheduler of the large build");
  lbt_setup(lbt_case_name("short"));
  dom = 1;

  // a software run holds mb_lbist when the scheduler is enabled behind it
  lbt_set_domains(4'b0001);
  lbt_sw_start('0);
  while (iso_req[0] !== 1'b1) @(posedge clk);
  lbt_sched_on(4'(1 << dom));

  // The window moves on falling edges, away from the sampling edge of the checkers.
  @(negedge clk);
  rts_win = 1'b1;
  busy_seen = 1'b0;
  for (int i = 0; i < 20; i++) begin
    @(posedge clk);
    if (rts_busy === 1'b1) busy_seen = 1'b1;
  end
  rd(LBT_RTS_STATUS, data);
  check_eq("waiting slice: STATUS", data[3:0], 4'b0111);
  @(negedge clk);
  rts_win = 1'b0;
  for (int i = 0; i < 20; i++) begin
    @(posedge clk);
    if (rts_busy === 1'b1) busy_seen = 1'b1;
  end
  check(!busy_seen, "withdrawn slice raised rts_busy_o");
  rd(LBT_RTS_STATUS, data);
  check_eq("withdrawn slice: STATUS", data[3:0], 4'b0001);
  rd_check(LBT_RTS_SLICES, 32'd0, '1, "withdrawn slice: SLICES");
  rd_check(LBT_RTS_LAST, 32'd0, '1, "withdrawn slice: LAST");
  lbt_sw_finish("sw_under_scheduler");

  // A window of four cycles closes in the cycle of the request, which is
  // withdrawn. One of five closes in the cycle of the grant, and that slice
  // is preempted at once.
  for (int open = mb_tlm_pkg::RTS_REQ_CYCLES; open <= mb_tlm_pkg::RTS_REQ_CYCLES + 1; open++) begin
    string what;
    bit slice;
    slice = mb_tlm_pkg::mb_tlm_rts::window_slice(open);
    what = $sformatf("window of %0d cycles", open);
    lbt_mon_clear();
    @(negedge clk);
    rts_win = 1'b1;
    repeat (open) @(negedge clk);
    rts_win = 1'b0;
    closed = cycle + 1;
    start = cycle;
    while (rts_busy !== 1'b1 && cycle - start < 8) @(posedge clk);
    check(rts_busy === slice, $sformatf("%s: rts_busy_o %b", what, rts_busy));
    while (rts_busy === 1'b1 && cycle - start < 200) @(posedge clk);
    if (slice) begin
      figure("window_close_to_busy_low", cycle - closed);
      check(cycle - closed <= mb_tlm_pkg::RTS_RELEASE_LIMIT, $sformatf(
            "%s: rts_busy_o low %0d cycles after the window closed", what, cycle - closed));
    end
    clocks(4);
    rd_check(LBT_RTS_SLICES, 32'(slice), '1, {what, ": SLICES"});
    rd_check(LBT_RTS_PREEMPTS, 32'(slice), '1, {what, ": PREEMPTS"});
    rd_check(LBT_RTS_LAST, slice ? {1'b1, 2'b00, 5'(dom), 1'b0, MB_ST_ABORTED, MB_UNIT_LBIST,
                                    MB_CODE_NONE, 8'h00} : 32'h0, '1, {what, ": LAST"});
    check(iso_req[dom] === 1'b0 && clamp[dom] === 1'b0 && test_mode[dom] === 1'b0,
          {what, ": domain not released"});
    if (!slice) check(lbt_iso_rise[dom] < 0, {what, ": isolation requested without a slice"});
    clocks(8);
  end
  lbt_sched_off();
  check_flt("after the slices");
endtask

// A stop key while the first pair of a POST leaves, before the second pair is isolated
task automatic test_lbist_post_stop();
  bit done;
  longint unsigned start;

  check(BUILD == 0, "lbist_post_stop needs the two pairs of the large build");
  lbt_setup(lbt_case_name("short"));
  tlm.stg_en = 5'b01000;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_NONE);
  tlm.set_engine(MB_STG_LOGIC, MB_ST_PASS, MB_UNIT_LBIST, MB_CODE_NONE, 8'd0, 1000);
  seq_configure();
  lbt_mon_clear();
  post_start_key();

  // the exit reset of the first pair, then the stop
  start = cycle;
  while (dom_rst_n[0] !== 1'b0 && cycle - start < 400_000) @(posedge clk);
  check(dom_rst_n[0] === 1'b0, "the first pair never reached its exit reset");
  run_key(MB_TGT_POST, KEY_STOP);
  tlm.post(MB_STG_LOGIC, MB_CODE_ABORT_KEY);
  wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
  check(done, "POST stopped between the pairs did not finish");
  check(post_pass === 1'b0, "post_pass_o after a stopped POST");
  check_bank("stop between the pairs");
  check_flt("stop between the pairs");
  lbt.result = {MB_ST_ABORTED, MB_UNIT_LBIST, MB_CODE_NONE, 8'h00};
  lbt_check_result("stop between the pairs");
  for (int d = 0; d < 2; d++) lbt_check_exit("stop between the pairs", d);
  for (int d = 2; d < MB_NDOM; d++)
    check(lbt_iso_rise[d] < 0, $sformatf("domain %0d isolated after the stop", d));
endtask

// STOP KEY ACROSS THE END OF A RUN
// The abort reaches the engine in every cycle from the last shift of a
// software run to the cycle after its done. The run leaves at the earlier
// of the abort and its own end, runs the whole exit path, and reports
// ABORTED for an abort up to the cycle before done.
// Assigns at once, unlike irq_rise_cycle: the exit test reads the stamp at
// the edge that writes it (see the lint waiver).
longint lbt_irq_rise;
logic   lbt_prev_irq;

always @(posedge clk) begin
  if (irq === 1'b1 && lbt_prev_irq !== 1'b1) lbt_irq_rise = cycle;
  lbt_prev_irq = irq;
end

task automatic test_lbist_exit_stop();
  int dom;
  int doms[$];
  int first;
  int last;
  int aborted;
  longint clamp_to_leave;
  longint leave;
  longint start;
  bit done;

  lbt_setup(lbt_case_name("short"));
  lbt.mask_sw = 4'hF;
  lbt_program_run();
  dom = (BUILD == 1) ? 0 : 2;
  doms = '{dom};
  lbt_set_domains(4'(1 << dom));
  wr(REG_IRQ_EN, 32'h1 << ST_SW_DONE);

  // a whole run gives the cycle at which the run leaves, counted from its clamps
  lbt_irq_rise = -1;
  lbt_sw_run("reference");
  leave = lbt_rst_fall[dom] - mb_tlm_pkg::LB_EXIT_SCAN_OFF;
  clamp_to_leave = leave - lbt_clamp_rise[dom];
  check_eq("reference: done to irq_o", 32'(lbt_irq_rise - leave - lbt.exit_done()),
           SW_DONE_TO_IRQ);
  first = int'(lbt_last_shift[dom] - leave);
  last = lbt.exit_done() + 1;
  figure("lbist_exit_stop_last_shift_to_leave", -first);

  stop_key_calibrate();

  aborted = 0;
  for (int offset = first; offset <= last; offset++) begin
    string what;
    longint rise;
    longint from;
    what = $sformatf("abort %0d cycles after the run leaves", offset);
    lbt_irq_rise = -1;
    lbt_sw_start('0);
    start = cycle;
    while (lbt_clamp_rise[dom] < 0 && cycle - start < 2_000) @(posedge clk);
    check(lbt_clamp_rise[dom] >= 0, {what, ": domain never clamped"});
    leave = lbt_clamp_rise[dom] + clamp_to_leave;
    rise = leave + offset;
    stop_key_at(MB_TGT_LBIST, rise, what);
    lbt_wait_status(ST_SW_DONE, 400, done);
    check(done, {what, ": software run did not finish"});
    from = lbt.exit_abort(rise, leave);
    if (lbt.result[22:20] == MB_ST_ABORTED) aborted++;

    // exit path at the ports, whole and ahead of done
    if (offset > 0) lbt_check_ports(what, doms);
    else lbt_check_exit(what, dom);
    check_eq({what, ": leave to the exit reset"}, 32'(lbt_rst_fall[dom] - from),
             mb_tlm_pkg::LB_EXIT_SCAN_OFF);
    check_eq({what, ": leave to irq_o"}, 32'(lbt_irq_rise - from),
             lbt.exit_done() + SW_DONE_TO_IRQ);

    // result and software run record, and after the last compare the lanes
    lbt_check_result(what);
    if (offset > 0) begin
      lbt_check_signatures(what, doms);
      lbt_check_lanes(what, doms);
    end
    lbt_check_events(what);
  end
  figure("lbist_exit_stop_aborted", aborted);
  check_eq("stops that gave ABORTED", aborted, lbt.exit_done() - first);
  check(err_n === 1'b1, "err_n_o asserted by a stopped run");
endtask

// FAILURE IN THE CYCLE OF A STOP OR RUN TIMEOUT
// Two runs fail on their own, one on a record of zero patterns and one on
// the isolation timeout. The stop key's abort, or the run timeout, is swept
// across the failing cycle. Before it the run ends ABORTED or on the run
// timeout, and from it on with its own failure and that failure's event
// alone.
localparam int LBF_CHAIN = 6;  // programmed chain length of the zero-record runs
localparam int LBF_ISO_TIMEOUT = 60;
localparam int LBF_BEFORE = 6;
localparam int LBF_AFTER = 4;
localparam int LBF_COUNT_EARLY = -3;  // run timeout count against iso_req_o
localparam int LBF_COUNT_LATE = 2;
localparam int LBF_ISO_SLACK = 3;  // isolation timeout against iso_req_o, either way

// lbf_flt_fresh(): an empty fault collector and model, so each point counts its own events
task automatic lbf_flt_fresh();
  wr(FLT_STATUS, 32'h0000_FFFF);
  wr(FLT_CTRL, 32'h1);
  flt_first_empty();
  tlm.flt_clear(16'hFFFF);
  foreach (tlm.flt_count[i]) tlm.flt_count[i] = 0;
endtask

// lbf_check_single(what): RESULT is one row of the results table, and only
// that row's source has counted, once for a failure and never otherwise
task automatic lbf_check_single(input string what);
  logic [31:0] result;
  logic [31:0] first;
  logic [ 2:0] status;
  logic [ 7:0] code;
  logic [ 7:0] item;
  int source;
  int logic_events;
  int cfg_events;
  bit row;

  rd(LBT_RESULT, result);
  rd(FLT_FIRST, first);
  flt_count(MB_SRC_LOGIC, logic_events);
  flt_count(MB_SRC_LOGIC_CFG, cfg_events);
  status = result[22:20];
  code = result[15:8];
  item = result[7:0];
  case (code)
    MB_CODE_NONE: row = (status == MB_ST_PASS || status == MB_ST_ABORTED) && item == 8'd0;
    MB_CODE_LB_TIMEOUT, MB_CODE_LB_CFG: row = status == MB_ST_FAIL && item == 8'd0;
    MB_CODE_LB_ISO_TO: row = status == MB_ST_FAIL && item < 8'(MB_NDOM);
    default: row = 1'b0;
  endcase
  check(row, $sformatf("%s: RESULT 0x%06h is no row of the results table", what, result));

  source = (code == MB_CODE_LB_CFG) ? MB_SRC_LOGIC_CFG : MB_SRC_LOGIC;
  check_eq({what, ": MB_SRC_LOGIC events beside RESULT"}, logic_events,
           32'(status == MB_ST_FAIL && source == MB_SRC_LOGIC));
  check_eq({what, ": MB_SRC_LOGIC_CFG events beside RESULT"}, cfg_events,
           32'(status == MB_ST_FAIL && source == MB_SRC_LOGIC_CFG));
  if (status == MB_ST_FAIL)
    check_eq({what, ": flt FIRST beside RESULT"}, first, {1'b1, 7'h00, item, code, 4'h0, 4'(source)});
endtask

task automatic lbf_wait(input string what);
  bit done;
  lbt_wait_status(ST_SW_DONE, 2_000, done);
  check(done, {what, ": software run did not finish"});
  clocks(SW_DONE_TO_IRQ);
endtask

// lbf_judge(what, from, irq_after): irq_o dated from the leave, the result and its events
task automatic lbf_judge(input string what, input longint from, input longint irq_after);
  check_eq({what, ": leave to irq_o"}, 32'(lbt_irq_rise - from), 32'(irq_after));
  lbt_check_result(what);
  lbf_check_single(what);
  lbt_check_events(what);
endtask

// ZERO-PATTERN RECORD
// Segment 0 holds records of 2, 0 and 2 patterns, so the run leaves with
// MB_CODE_LB_CFG at the start of record 1. The programmed chains are
// shorter than the testbench's, which does no harm because the run never
// reaches a segment compare.
task automatic lbf_zero_setup(input int dom);
  int patterns[3] = '{2, 0, 2};
  lbt_setup(lbt_case_name("short"));

  // A short MIN_ACT lets err_n_o rise again between the points.
  wr(FLT_MIN_ACT, 32'd1);
  wr(REG_IRQ_EN, 32'h1 << ST_SW_DONE);
  lbt.chain_len[dom] = LBF_CHAIN;
  lbt.mask_sw = 4'b0001;
  lbt.seg_start[0] = 0;
  lbt.seg_count[0] = 3;
  for (int r = 0; r < 3; r++) lbt.rec[r] = {lbt.rec[r][25:16], 16'(patterns[r])};
  lbt_program();
  lbt_set_domains(4'(1 << dom));
  stop_key_calibrate();
endtask

task automatic lbf_zero_start(input string what, input int dom, input longint clamp_to_leave,
                              output longint leave);
  longint start;
  lbf_flt_fresh();
  lbt_irq_rise = -1;
  lbt_sw_start('0);
  start = cycle;
  while (lbt_clamp_rise[dom] < 0 && cycle - start < 2_000) @(posedge clk);
  check(lbt_clamp_rise[dom] >= 0, {what, ": domain never clamped"});
  leave = lbt_clamp_rise[dom] + clamp_to_leave;
endtask

// lbf_zero_judge(what, dom, from): the whole exit path, with its domain reset
task automatic lbf_zero_judge(input string what, input int dom, input longint from);
  lbt_check_exit(what, dom);
  check_eq({what, ": leave to the exit reset"}, 32'(lbt_rst_fall[dom] - from),
           mb_tlm_pkg::LB_EXIT_SCAN_OFF);
  lbf_judge(what, from, lbt.exit_done() + SW_DONE_TO_IRQ);
endtask

// lbf_zero_reference(dom, iso_to_leave, clamp_to_leave): a whole run dates its failing cycle
task automatic lbf_zero_reference(input int dom, output longint iso_to_leave,
                                  output longint clamp_to_leave);
  longint leave;
  lbf_zero_start("zero record reference", dom, 0, leave);
  check_eq("model: record of zero patterns", lbt.result[15:8], MB_CODE_LB_CFG);
  lbf_wait("zero record reference");
  leave = lbt_rst_fall[dom] - mb_tlm_pkg::LB_EXIT_SCAN_OFF;
  iso_to_leave = leave - lbt_iso_rise[dom];
  clamp_to_leave = leave - lbt_clamp_rise[dom];
  figure("lbist_fail_zero_record_iso_to_leave", iso_to_leave);
  lbt_check_ports("zero record reference", '{dom});
  lbf_zero_judge("zero record reference", dom, leave);
endtask

// ISOLATION TIMEOUT
// The domain never acknowledges, so every exit only withdraws the request.
// An early stop measures that exit from the leave to iso_req_o low and to
// irq_o. Done follows the leave alike for every cause, so irq_o dates the
// failing cycle of a whole run. The isolation timeout withdraws its request
// on a date of its own, which the whole run gives.
typedef struct {
  longint iso_to_leave;
  longint iso_low;  // leave of the engine to iso_req_o low
  longint fail_iso_low;  // the same for the isolation timeout's own exit
  longint irq_after;
} lbf_iso_dates_t;

task automatic lbf_iso_setup(input int dom);
  lbt_setup(lbt_case_name("short"));
  wr(FLT_MIN_ACT, 32'd1);
  wr(REG_IRQ_EN, 32'h1 << ST_SW_DONE);
  lbt.iso_timeout = LBF_ISO_TIMEOUT;
  lbt_program_run();
  lbt_set_domains(4'(1 << dom));
  lbt_ack_never[dom] = 1'b1;
  lbt_reset_excuse[dom] = 1'b1;
  stop_key_calibrate();
endtask

task automatic lbf_iso_end(input int dom);
  lbt_ack_never[dom] = 1'b0;
  lbt_reset_excuse[dom] = 1'b0;
  clocks(8);
  check(iso_req[dom] === 1'b0 && clamp[dom] === 1'b0, "isolation left up after the sweeps");
endtask

task automatic lbf_iso_start(input string what, input int dom, input longint iso_to_leave,
                             output longint leave);
  longint start;
  lbf_flt_fresh();
  lbt_irq_rise = -1;
  lbt_sw_start('0);
  lbt.result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_ISO_TO, 8'(dom)};
  lbt.source = MB_SRC_LOGIC;
  start = cycle;
  while (lbt_iso_rise[dom] < 0 && cycle - start < 200) @(posedge clk);
  check(lbt_iso_rise[dom] >= 0, {what, ": no isolation request"});
  leave = lbt_iso_rise[dom] + iso_to_leave;
endtask

// lbf_iso_judge(what, dom, from, leave, dates): a withdrawal alone, and the
// result. The isolation timeout withdraws the request on its own date even
// in a run that has already left, so the earlier of the two dates holds.
task automatic lbf_iso_judge(input string what, input int dom, input longint from,
                             input longint leave, input lbf_iso_dates_t dates);
  longint iso_fall;
  iso_fall = from + dates.iso_low;
  if (leave + dates.fail_iso_low < iso_fall) iso_fall = leave + dates.fail_iso_low;
  check(lbt_clamp_rise[dom] < 0 && lbt_rst_pulses[dom] == 0, {what, ": domain clamped or reset"});
  check_eq({what, ": leave to iso_req_o low"}, 32'(lbt_iso_fall[dom] - from), 32'(iso_fall - from));
  lbf_judge(what, from, dates.irq_after);
endtask

// lbf_iso_reference(dom, dates): an early stop, then a whole run
task automatic lbf_iso_reference(input int dom, output lbf_iso_dates_t dates);
  string what;
  longint leave;
  longint rise;

  what = "isolation early stop";
  lbf_iso_start(what, dom, LBF_ISO_TIMEOUT, leave);
  rise = lbt_iso_rise[dom] + LBF_ISO_TIMEOUT / 2;
  stop_key_at(MB_TGT_LBIST, rise, what);
  lbf_wait(what);
  void'(lbt.exit_abort(rise, leave));
  dates.iso_low = lbt_iso_fall[dom] - rise;
  dates.irq_after = lbt_irq_rise - rise;
  dates.fail_iso_low = dates.iso_low;
  figure("lbist_fail_withdraw_to_iso_low", dates.iso_low);
  figure("lbist_fail_withdraw_to_irq", dates.irq_after);
  lbf_iso_judge(what, dom, rise, leave, dates);

  what = "isolation reference";
  lbf_iso_start(what, dom, LBF_ISO_TIMEOUT, leave);
  lbf_wait(what);
  leave = lbt_irq_rise - dates.irq_after;
  dates.iso_to_leave = leave - lbt_iso_rise[dom];
  dates.fail_iso_low = lbt_iso_fall[dom] - leave;
  figure("lbist_fail_iso_to_leave", dates.iso_to_leave);
  figure("lbist_fail_iso_timeout_to_iso_low", dates.fail_iso_low);
  check(dates.iso_to_leave >= LBF_ISO_TIMEOUT - LBF_ISO_SLACK &&
          dates.iso_to_leave <= LBF_ISO_TIMEOUT + LBF_ISO_SLACK, $sformatf(
        "%s: failed %0d cycles after iso_req_o, ISO_TIMEOUT %0d", what, dates.iso_to_leave,
        LBF_ISO_TIMEOUT));
  lbf_iso_judge(what, dom, leave, leave, dates);
endtask

// Stop key across the failing cycle of both runs
task automatic test_lbist_fail_stop();
  int dom;
  int failed;
  longint iso_to_leave;
  longint clamp_to_leave;
  lbf_iso_dates_t dates;

  // zero-pattern record
  dom = (BUILD == 1) ? 0 : 2;
  lbf_zero_setup(dom);
  lbf_zero_reference(dom, iso_to_leave, clamp_to_leave);
  failed = 0;
  for (int offset = -LBF_BEFORE; offset <= LBF_AFTER; offset++) begin
    string what;
    longint leave;
    longint rise;
    longint from;
    what = $sformatf("zero record, abort %0d cycles after the failing cycle", offset);
    lbf_zero_start(what, dom, clamp_to_leave, leave);
    rise = leave + offset;
    stop_key_at(MB_TGT_LBIST, rise, what);
    lbf_wait(what);
    from = lbt.exit_abort(rise, leave);
    if (lbt.result[22:20] == MB_ST_FAIL) failed++;
    lbf_zero_judge(what, dom, from);
  end
  check_eq("zero record: stops that kept the failure", failed, LBF_AFTER + 1);

  // isolation timeout
  dom = (BUILD == 1) ? 0 : 3;
  lbf_iso_setup(dom);
  lbf_iso_reference(dom, dates);
  failed = 0;
  for (int offset = -LBF_BEFORE; offset <= LBF_AFTER; offset++) begin
    string what;
    longint leave;
    longint rise;
    longint from;
    what = $sformatf("isolation timeout, abort %0d cycles after the failing cycle", offset);
    lbf_iso_start(what, dom, dates.iso_to_leave, leave);
    rise = leave + offset;
    stop_key_at(MB_TGT_LBIST, rise, what);
    lbf_wait(what);
    from = lbt.exit_abort(rise, leave);
    if (lbt.result[22:20] == MB_ST_FAIL) failed++;
    lbf_iso_judge(what, dom, from, leave, dates);
  end
  check_eq("isolation timeout: stops that kept the failure", failed, LBF_AFTER + 1);
  lbf_iso_end(dom);
endtask

// Run timeout across the failing cycle of both runs. A timeout that runs
// out well before it dates the count against iso_req_o.
task automatic test_lbist_fail_timeout();
  int dom;
  int failed;
  int count_zero;
  int count_iso;
  int at;
  int early;
  longint iso_to_leave;
  longint clamp_to_leave;
  lbf_iso_dates_t dates;
  longint leave;
  string what;

  // zero-pattern record
  dom = (BUILD == 1) ? 0 : 2;
  lbf_zero_setup(dom);
  lbf_zero_reference(dom, iso_to_leave, clamp_to_leave);
  what = "zero record, early timeout";
  early = int'(iso_to_leave) / 2;
  lbt.timeout = early;
  wr(LBT_TIMEOUT, early);
  lbf_zero_start(what, dom, clamp_to_leave, leave);
  lbf_wait(what);
  count_zero = int'(lbt_rst_fall[dom] - mb_tlm_pkg::LB_EXIT_SCAN_OFF - lbt_iso_rise[dom]) - early;
  figure("lbist_fail_timeout_count_against_iso_req", count_zero);
  check(count_zero >= LBF_COUNT_EARLY && count_zero <= LBF_COUNT_LATE, $sformatf(
        "%s: timeout ran out %0d cycles off iso_req_o and TIMEOUT", what, count_zero));
  lbf_zero_judge(what, dom, lbt.exit_timeout(lbt_iso_rise[dom] + early + count_zero, leave));

  at = int'(iso_to_leave) - count_zero;
  failed = 0;
  for (int offset = -LBF_BEFORE; offset <= LBF_AFTER; offset++) begin
    longint from;
    what = $sformatf("zero record, timeout %0d cycles after the failing cycle", offset);
    lbt.timeout = at + offset;
    wr(LBT_TIMEOUT, lbt.timeout);
    lbf_zero_start(what, dom, clamp_to_leave, leave);
    lbf_wait(what);
    from = lbt.exit_timeout(lbt_iso_rise[dom] + longint'(lbt.timeout) + count_zero, leave);
    if (lbt.result[15:8] == MB_CODE_LB_CFG) failed++;
    lbf_zero_judge(what, dom, from);
  end
  check_eq("zero record: timeouts that kept the failure", failed, LBF_AFTER + 1);

  // isolation timeout
  dom = (BUILD == 1) ? 0 : 3;
  lbf_iso_setup(dom);
  lbf_iso_reference(dom, dates);
  what = "isolation, early timeout";
  early = LBF_ISO_TIMEOUT / 2;
  lbt.timeout = early;
  wr(LBT_TIMEOUT, early);
  lbf_iso_start(what, dom, dates.iso_to_leave, leave);
  lbf_wait(what);
  count_iso = int'(lbt_iso_fall[dom] - dates.iso_low - lbt_iso_rise[dom]) - early;
  check_eq({what, ": timeout count against iso_req_o, as in the zero record run"}, count_iso,
           count_zero);
  lbf_iso_judge(what, dom, lbt.exit_timeout(lbt_iso_rise[dom] + early + count_iso, leave), leave,
                dates);

  at = int'(dates.iso_to_leave) - count_iso;
  failed = 0;
  for (int offset = -LBF_BEFORE; offset <= LBF_AFTER; offset++) begin
    longint from;
    what = $sformatf("isolation timeout, run timeout %0d cycles after the failing cycle", offset);
    lbt.timeout = at + offset;
    wr(LBT_TIMEOUT, lbt.timeout);
    lbf_iso_start(what, dom, dates.iso_to_leave, leave);
    lbf_wait(what);
    from = lbt.exit_timeout(lbt_iso_rise[dom] + longint'(lbt.timeout) + count_iso, leave);
    if (lbt.result[15:8] == MB_CODE_LB_ISO_TO) failed++;
    lbf_iso_judge(what, dom, from, leave, dates);
  end
  check_eq("isolation timeout: run timeouts that kept the failure", failed, LBF_AFTER + 1);
  lbf_iso_end(dom);
endtask

// RUN TIMEOUT ACROSS THE FIRST PAIR OF A POST
// A passing POST of one interval per pair dates the cycle in which the first
// pair leaves. The timeout is then swept so that the count runs out from
// LBP_BEFORE cycles before that cycle to LBP_AFTER after it, while the first
// pair is still in its exit reset. Every point fails the LOGIC stage on the
// timeout, and the second pair is never isolated.
localparam int LBP_BEFORE = 8;
localparam int LBP_AFTER = 8;
localparam int LBP_POST_LIMIT = 5_000;

// lbp_setup(): segment 0 alone in the POST mask, cut to its first record, so
// the goldens are that record's signatures
task automatic lbp_setup();
  power_on_reset();
  if (lbt == null) lbt = new(BUILD);
  lbt.power_on_reset();
  lbt_load(lbt_case_name("short"));
  lbt.mask_post = 4'b0001;
  lbt.seg_count[0] = 1;
  for (int d = 0; d < MB_NDOM; d++) lbt.golden[d] = lbt.misr_after(0, d, 0);
  lbt_program();
  wr(FLT_MIN_ACT, 32'd1);
  tlm.stg_en = 5'b01000;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_NONE);
  seq_configure();
endtask

// lbp_post(what, timeout, start): one POST, dated by the first pair's request
task automatic lbp_post(input string what, input int unsigned timeout, output longint start);
  bit done;
  lbt.timeout = timeout;
  wr(LBT_TIMEOUT, timeout);
  lbf_flt_fresh();
  lbt_mon_clear();
  lbt.run(MB_OWN_POST);
  post_start_key();
  wait_post_done(LBP_POST_LIMIT, done);
  check(done, {what, ": POST did not finish"});
  check(lbt_iso_rise[0] >= 0 && lbt_rst_fall[0] >= 0, {what, ": the first pair never left"});
  start = lbt_iso_rise[0] - mb_tlm_pkg::LB_START_TO_ISO_REQ;
endtask

// lbp_judge(what, from): bank, faults and result, the first pair leaving in
// cycle from, and isolation of the model's domains alone
task automatic lbp_judge(input string what, input longint from);
  bit isolated[MB_NDOM];
  tlm.set_engine(MB_STG_LOGIC, lbt.result[22:20], MB_UNIT_LBIST, lbt.result[15:8],
                 lbt.result[7:0], 100);
  tlm.post();
  if (lbt.source >= 0) tlm.flt_event(lbt.source, lbt.result[15:8], lbt.result[7:0]);
  check(post_pass === (lbt.result[22:20] == MB_ST_PASS), $sformatf(
        "%s: post_pass_o is %b", what, post_pass));
  check_bank(what);
  check_flt(what);
  lbt_check_result(what);
  lbf_check_single(what);

  foreach (lbt.run_doms[i]) isolated[lbt.run_doms[i]] = 1'b1;
  for (int d = 0; d < MB_NDOM; d++) begin
    if (isolated[d]) begin
      lbt_check_exit(what, d);
    end else begin
      check(lbt_iso_rise[d] < 0, $sformatf("%s: iso_req_o of domain %0d rose", what, d));
      check(lbt_clamp_rise[d] < 0 && lbt_rst_pulses[d] == 0, $sformatf(
            "%s: domain %0d clamped or reset", what, d));
    end
  end
  for (int d = 0; d < 2; d++)
    check_eq($sformatf("%s: leave to the exit reset of domain %0d", what, d),
             32'(lbt_rst_fall[d] - from), mb_tlm_pkg::LB_EXIT_SCAN_OFF);
endtask

task automatic test_lbist_post_timeout_pair();
  longint start;
  longint own_leave;  // start to the first pair leaving on its own
  longint from;
  int leave_timeout;
  int timed_out;
  string what;

  check(BUILD == 0, "lbist_post_timeout_pair needs the two pairs of the large build");
  lbp_setup();

  // without a timeout the stage passes and dates the first pair's leave
  what = "POST without a timeout";
  lbp_post(what, 0, start);
  check_eq("model: POST of one interval per pair", lbt.result,
           {MB_ST_PASS, MB_UNIT_LBIST, MB_CODE_NONE, 8'h00});
  own_leave = lbt_rst_fall[0] - mb_tlm_pkg::LB_EXIT_SCAN_OFF - start;
  leave_timeout = int'(own_leave) - mb_tlm_pkg::LB_TIMEOUT_LEAVE;
  figure("lbist_post_timeout_pair_first_leave", own_leave);
  figure("lbist_post_timeout_pair_leave_timeout", leave_timeout);
  lbp_judge(what, lbt.post_timeout(start, start + own_leave));
  lbt_check_signatures(what, lbt.run_doms);
  for (int d = 0; d < MB_NDOM; d++)
    check_eq($sformatf("%s: domain %0d shift cycles", what, d), lbt_shift[d], lbt.shift_cycles[d]);
  for (int d = 2; d < MB_NDOM; d++)
    check(lbt_iso_rise[d] > lbt_iso_fall[d-2], $sformatf(
          "%s: domain %0d isolated before domain %0d was released", what, d, d - 2));

  // The count runs out in the pair's own last cycle at offset 0.
  timed_out = 0;
  for (int offset = -LBP_BEFORE; offset <= LBP_AFTER; offset++) begin
    what = $sformatf("POST with TIMEOUT %0d, %0d from the first pair's leave",
                     leave_timeout + offset, offset);
    lbp_post(what, leave_timeout + offset, start);
    from = lbt.post_timeout(start, start + own_leave);
    check(from >= 0, {what, ": the count outlasts the first pair, beyond the model"});
    if (lbt.result[15:8] == MB_CODE_LB_TIMEOUT) timed_out++;
    lbp_judge(what, from);
  end
  check_eq("timeouts that failed the LOGIC stage", timed_out, LBP_BEFORE + LBP_AFTER + 1);
endtask
