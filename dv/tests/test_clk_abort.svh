// LAST ABORT POINT OF THE CLOCK MONITOR
localparam int CLKA_WINDOW = 16;
localparam int CLKA_BEFORE = 12;
localparam int CLKA_CLK_PER_REF = 6;

longint clka_edge_cycle[longint];  // clk cycle in which each clk_ref edge falls
bit clka_logging;

// A process of the test, because a dynamic array takes no nonblocking write.
task automatic clka_log_edges();
  while (clka_logging) begin
    @(posedge clk_ref);
    clka_edge_cycle[ref_cycle+1] = longint'(cycle);
  end
endtask

// clka_forget(oldest): drops the edges ahead of oldest
function automatic void clka_forget(input longint oldest);
  longint index;
  while (clka_edge_cycle.first(index) != 0 && index < oldest) clka_edge_cycle.delete(index);
endfunction

// clka_planned_last_abort(settle): the last ABORTED cycle of a run that
// settles at clk_ref edge settle, planned on the clk edges ahead from the
// current clk_ref edge, CLKA_CLK_PER_REF to a clk_ref cycle
function automatic longint clka_planned_last_abort(input longint settle);
  longint plan_cycle[longint];
  for (longint n = ref_cycle; n <= settle + 1; n++)
    plan_cycle[n] = clka_edge_cycle[ref_cycle] + CLKA_CLK_PER_REF * (n - ref_cycle);
  return mb_tlm_pkg::clk_last_abort(settle, plan_cycle);
endfunction

// clka_wait_loaded(what): the register change has reached the core and is committed
task automatic clka_wait_loaded(input string what);
  logic [31:0] data;
  int unsigned polls;
  polls = 0;
  do begin
    rd(CLKM_STATUS, data);
    polls++;
  end while (data[1] !== 1'b0 && polls < 200);
  check(data[1] === 1'b0, {what, ": STATUS.LOADING stays high"});
  ref_clocks(CLKA_WINDOW + 2);
endtask

// clka_rearm(what): clock 0 out of MON and back to OFF, lock low
task automatic clka_rearm(input string what);
  clkm_lock(0, 1'b0);
  if (clk_model.state[0] == clk_model.ST_MON) begin
    wr(clkm_reg(CLKM_CFG0, 0), 32'h0);
    clka_wait_loaded(what);
    wr(clkm_reg(CLKM_CFG0, 0), clk_model.cfg_word(0));
    clka_wait_loaded(what);
    clk_model.state[0] = clk_model.ST_OFF;
    clk_model.update_fallback();
  end
  check_eq({what, ": fallback_req_o before the run"}, fallback_req, 1'b1);
endtask

// clka_lock_edge(boundary): a clk_ref cycle from which a lock raised in its
// middle is seen half a window ahead of the next boundary
function automatic longint clka_lock_edge(input longint boundary);
  longint seen;
  seen = ref_cycle + 4;
  while ((seen - boundary) % CLKA_WINDOW != CLKA_WINDOW / 2) seen++;
  return seen - mb_tlm_pkg::CLK_LOCK_SYNC;
endfunction

// clka_predict(origin, boundary, lock_at): model run from run cycle 0 at
// origin; returns the clk_ref edge at which clock 0 enters MON
function automatic longint clka_predict(input longint origin, input longint boundary,
                                        input longint lock_at);
  clk_model.clear_stimulus();
  clk_model.first_boundary = int'((boundary - origin) % CLKA_WINDOW);
  if (clk_model.first_boundary < 0) clk_model.first_boundary += CLKA_WINDOW;
  clk_model.lock_seen[0] = int'(lock_at + mb_tlm_pkg::CLK_LOCK_SYNC - origin);
  clk_model.run(8_192);
  return origin + clk_model.end_cycle[0];
endfunction

// Clock 0 is the only enabled clock, a PLL whose lock is raised in the
// middle of a window. The run then ends at a boundary that the reference run
// has placed, whatever the start's crossing latency, and fallback_req_o
// confirms that end whenever the run is not aborted.
task automatic test_clk_abort_point();
  longint boundary;
  longint origin;
  longint lock_at;
  longint settle;
  longint last_span;
  int aborted;
  int kept;
  bit done;

  // clock 0 alone, a PLL locked by hand, clk kept on its own source
  clkm_reset(1'b0);
  clk_model.window = CLKA_WINDOW;
  for (int k = 0; k < clk_model.nclk; k++) clk_model.set_cfg(k, (k == 0) ? 32'h3 : 32'h0);
  clk_model.exp[0] = mb_tlm_pkg::clk_expected(longint'(CLKM_PERIOD_NS[0] * 1000.0), CLKA_WINDOW);
  clk_model.ready[0] = 1500;
  clk_model.lock[0] = 1000;
  clkm_program();
  clkm_plan_sources();
  clkm_source(0, CLKM_PERIOD_NS[0], 0.0, CLKM_NEVER_NS);
  tlm.stg_en = CLKM_STG_CLK;
  seq_configure();
  stop_key_calibrate();
  clka_logging = 1'b1;
  fork
    clka_log_edges();
  join_none

  // a whole run places the window boundaries
  clka_rearm("reference");
  clkm_clear_counts();
  post_start_key();
  ref_clocks(12);
  clkm_lock(0, 1'b1);
  clkm_post_wait("reference", 20_000);
  check(clkm_fb_falls == 1, "reference: fallback_req_o did not drop");
  settle = clkm_fb_fall_ref - 1;
  boundary = settle - 1 - mb_tlm_pkg::CLK_EVAL_DELAY;
  clk_model.clear_stimulus();
  clk_model.run(8_192);
  clkm_post_predict();
  check_bank("reference");
  last_span = mb_tlm_pkg::clk_done(settle, clka_edge_cycle) -
      mb_tlm_pkg::clk_last_abort(settle, clka_edge_cycle);
  figure("clk_abort_point_last_abort_to_done", last_span);

  aborted = 0;
  kept = 0;
  for (int offset = -CLKA_BEFORE; offset <= last_span; offset++) begin
    string what;
    longint point;
    longint rise;
    bit finished;
    logic [31:0] rec;

    what = $sformatf("CLK abort %0d cycles after its last ABORTED cycle", offset);
    clka_rearm(what);
    clkm_clear_counts();
    post_start_key();
    ref_clocks(12);
    origin = ref_cycle;
    lock_at = clka_lock_edge(boundary);
    settle = clka_predict(origin, boundary, lock_at);
    ref_mid(lock_at, what);
    clkm_lock(0, 1'b1);

    rise = clka_planned_last_abort(settle) + offset;
    stop_key_at(MB_TGT_POST, rise, what);
    clkm_post_wait(what, 20_000);
    clocks(200);

    // judged on the edges as they fell
    point = mb_tlm_pkg::clk_last_abort(settle, clka_edge_cycle);
    finished = (rise > point);
    if (finished) begin
      kept++;
      check(clkm_fb_falls == 1 && clkm_fb_fall_ref == settle + 1, $sformatf(
            "%s: fallback_req_o dropped at clk_ref edge %0d, expected %0d", what, clkm_fb_fall_ref,
            settle + 1));
      check(rise <= mb_tlm_pkg::clk_done(settle, clka_edge_cycle), {what, ": abort after done"});
    end else begin
      aborted++;
      check_eq({what, ": fallback_req_o drops"}, clkm_fb_falls, 0);
      clk_model.state[0] = clk_model.ST_OFF;
      clk_model.update_fallback();
      clk_model.result = mb_tlm_pkg::record(MB_ST_ABORTED, MB_UNIT_CLK, MB_CODE_NONE, 8'd0);
    end
    rec = clk_model.result;
    tlm.set_engine(MB_STG_CLK, rec[2:0], rec[7:4], rec[15:8], rec[23:16], 3000);
    tlm.post(MB_STG_CLK, MB_CODE_ABORT_KEY, 1'b0, finished);
    check(post_pass === tlm.post_pass, {what, ": post_pass_o"});
    check_bank(what);
    clkm_check_registers(what);
    clkm_check_faults(what);
    clka_forget(ref_cycle - 64);
  end
  clka_logging = 1'b0;
  figure("clk_abort_point_aborted", aborted);
  figure("clk_abort_point_kept", kept);
  check(aborted != 0 && kept != 0, "the stops did not straddle the last abort point");
endtask
