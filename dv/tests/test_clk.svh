// CLOCK MONITOR REGISTERS
localparam logic [15:0] CLKM_CTRL = 16'h4000;
localparam logic [15:0] CLKM_STATUS = 16'h4004;
localparam logic [15:0] CLKM_RESULT = 16'h4008;
localparam logic [15:0] CLKM_CFG0 = 16'h4020;
localparam logic [15:0] CLKM_EXPECT0 = 16'h4024;
localparam logic [15:0] CLKM_BAND0 = 16'h4028;
localparam logic [15:0] CLKM_TIMEOUT0 = 16'h402C;
localparam logic [15:0] CLKM_STATE0 = 16'h4030;
localparam int CLKM_STRIDE = 32'h20;

localparam logic [15:0] CLKM_IMG_BASE = 16'h8000;
localparam logic [15:0] CLKM_IMG_LEN = 16'h8004;

localparam logic [4:0] CLKM_STG_CLK = 5'b00010;
localparam logic [4:0] CLKM_STG_CLK_IMG = 5'b10010;

// Reference clock plan, one period per monitored clock
localparam real CLKM_PERIOD_NS[4] = '{1000.0 / 96.0, 1000.0 / 48.0, 5.0, 25.0};
localparam real CLKM_NEVER_NS = 1.0e9;  // lock delay that never ends inside a test

mb_tlm_pkg::mb_tlm_clk clk_model;

function automatic logic [15:0] clkm_reg(input logic [15:0] base, input int k);
  return base + 16'(CLKM_STRIDE * k);
endfunction

// REFERENCE CYCLES AND PORT MONITORS
// Ports are sampled on the falling edge of clk_ref, so a value seen with
// ref_cycle = n is the one the flops took at rising edge n.
longint ref_cycle;
longint clkm_fb_fall_ref;
longint clkm_fb_rise_ref;
longint clkm_err_fall_ref;
longint clkm_err_rise_ref;
int unsigned clkm_fb_falls;
int unsigned clkm_fb_rises;
int unsigned clkm_err_falls;
int unsigned clkm_err_rises;
logic clkm_fb_seen;
logic clkm_err_seen;

always @(posedge clk_ref) ref_cycle <= ref_cycle + 1;

always @(negedge clk_ref) begin
  if (clkm_fb_seen === 1'b1 && fallback_req === 1'b0) begin
    clkm_fb_fall_ref <= ref_cycle;
    clkm_fb_falls <= clkm_fb_falls + 1;
  end
  if (clkm_fb_seen === 1'b0 && fallback_req === 1'b1) begin
    clkm_fb_rise_ref <= ref_cycle;
    clkm_fb_rises <= clkm_fb_rises + 1;
  end
  if (clkm_err_seen === 1'b1 && err_n === 1'b0) begin
    clkm_err_fall_ref <= ref_cycle;
    clkm_err_falls <= clkm_err_falls + 1;
  end
  if (clkm_err_seen === 1'b0 && err_n === 1'b1) begin
    clkm_err_rise_ref <= ref_cycle;
    clkm_err_rises <= clkm_err_rises + 1;
  end
  clkm_fb_seen <= fallback_req;
  clkm_err_seen <= err_n;
end

// Last rising edge of each monitored clock, as the clk_ref cycle it fell in.
// An edge that lands exactly on a clk_ref edge is marked, because the
// monitor may count it in either cycle.
longint clkm_last_edge_ref[MB_NCLK];
bit clkm_last_edge_tied[MB_NCLK];
longint clkm_lock_rise_ref[MB_NCLK];

for (genvar k = 0; k < MB_NCLK; k++) begin : g_clkm_edge
  always @(posedge mclk[k]) begin
    longint stamp_ps;
    stamp_ps = longint'($realtime * 1000.0 + 0.5);
    clkm_last_edge_ref[k] = ref_cycle;
    clkm_last_edge_tied[k] = ((stamp_ps - 15_625) % 62_500) == 0;
  end

  always @(posedge mclk_lock[k]) clkm_lock_rise_ref[k] = ref_cycle;
end

// COMMON STEPS
task automatic ref_clocks(input int unsigned n);
  repeat (n) @(posedge clk_ref);
endtask

// ref_mid(target): returns in the middle of clk_ref cycle target
task automatic ref_mid(input longint target, input string what);
  @(negedge clk_ref);
  check(ref_cycle <= target, $sformatf("%s: cycle %0d already past at %0d", what, target, ref_cycle));
  while (ref_cycle < target) @(negedge clk_ref);
endtask

// clkm_source(k, period, startup, lock): restarts one source with new settings
task automatic clkm_source(input int k, input real period_ns, input real startup_ns = 0.0,
                           input real lock_ns = 0.0);
  mclk_command(k, MCLK_STOP);
  #1;
  mclk_command(k, MCLK_CONFIGURE, period_ns, startup_ns, lock_ns);
  #1;
  mclk_command(k, MCLK_START);
  #1;
endtask

task automatic clkm_stop(input int k);
  mclk_command(k, MCLK_STOP);
  #1;
endtask

task automatic clkm_lock(input int k, input bit value);
  mclk_command(k, MCLK_LOCK, value ? 1.0 : 0.0);
  #1;
endtask

// clkm_plan_sources(): every source at its reference rate, locked, no delays
task automatic clkm_plan_sources();
  for (int k = 0; k < MB_NCLK; k++) begin
    clkm_source(k, CLKM_PERIOD_NS[k], 0.0, 0.0);
    if (k >= 2) clkm_lock(k, 1'b1);
  end
endtask

task automatic clkm_reset(input bit mux = 1'b1);
  clk_stopped = 1'b0;
  clk_mux_en  = mux;
  power_on_reset();
  clk_model.power_on_reset();
  clkm_clear_counts();
  wr(FLT_MIN_ACT, 32'd16);
endtask

task automatic clkm_clear_counts();
  clkm_fb_falls  = 0;
  clkm_fb_rises  = 0;
  clkm_err_falls = 0;
  clkm_err_rises = 0;
endtask

// clkm_program(): the model's configuration into window 4, committed together
task automatic clkm_program();
  logic [31:0] data;
  int unsigned polls;
  wr(CLKM_CTRL, clk_model.ctrl_word(1'b1));
  for (int k = 0; k < clk_model.nclk; k++) begin
    wr(clkm_reg(CLKM_CFG0, k), clk_model.cfg_word(k));
    wr(clkm_reg(CLKM_EXPECT0, k), clk_model.expect_word(k));
    wr(clkm_reg(CLKM_BAND0, k), clk_model.band_word(k));
    wr(clkm_reg(CLKM_TIMEOUT0, k), clk_model.timeout_word(k));
  end
  wr(CLKM_CTRL, clk_model.ctrl_word(1'b0));
  polls = 0;
  do begin
    rd(CLKM_STATUS, data);
    polls++;
  end while (data[1] !== 1'b0 && polls < 200);
  check(data[1] === 1'b0, "clock monitor STATUS.LOADING stays high after programming");
endtask

// clkm_image(): an 8-byte boot image that passes (CRC-32 of four zero bytes)
task automatic clkm_image();
  ahb.poke(32'h0, 32'h0000_0000);
  ahb.poke(32'h4, 32'h2144_DF1C);
  wr(CLKM_IMG_BASE, 32'h0);
  wr(CLKM_IMG_LEN, 32'h8);
endtask

// clkm_post_start(enables, wdog): keyed POST with the stages given
task automatic clkm_post_start(input logic [4:0] enables, input int wdog = 8_192);
  tlm.stg_en = enables;
  tlm.wdog[MB_STG_CLK] = wdog;
  seq_configure();
  post_start_key();
endtask

// clkm_post_predict(img): the POST prediction from the clock model's result
task automatic clkm_post_predict(input bit img = 1'b0);
  logic [31:0] rec;
  rec = clk_model.result;
  tlm.set_engine(MB_STG_CLK, rec[2:0], rec[7:4], rec[15:8], rec[23:16], 3000);
  if (img) tlm.set_engine(MB_STG_IMG, MB_ST_PASS, MB_UNIT_CRC, MB_CODE_NONE, 8'd0, 100);
  tlm.post();
endtask

task automatic clkm_post_wait(input string what, input int unsigned limit = 300_000);
  bit done;
  wait_post_done(limit, done);
  check(done, {what, ": POST did not finish"});
endtask

// wait_fallback_fall(limit, what): waits for fallback_req_o to drop
task automatic wait_fallback_fall(input int unsigned limit, input string what, output bit seen);
  int unsigned falls;
  int unsigned waited;
  falls  = clkm_fb_falls;
  waited = 0;
  while (clkm_fb_falls == falls && waited < limit) begin
    @(negedge clk_ref);
    waited++;
  end
  seen = (clkm_fb_falls != falls);
  check(seen, {what, ": fallback_req_o did not drop"});
endtask

// clk_period_ns(): measured period of clk over 24 cycles
task automatic clk_period_ns(output real period);
  realtime start;
  @(posedge clk);
  start = $realtime;
  repeat (24) @(posedge clk);
  period = ($realtime - start) / 24.0;
endtask

task automatic check_clk_rate(input real expected_ns, input string what);
  real period;
  clk_period_ns(period);
  check(period > expected_ns * 0.99 && period < expected_ns * 1.01, $sformatf(
        "%s: clk period %.3f ns, expected %.3f ns", what, period, expected_ns));
endtask

// clkm_check_registers(what): RESULT, STATUS and STATE against the model
task automatic clkm_check_registers(input string what);
  logic [31:0] data;
  rd_check(CLKM_RESULT, clk_model.result_word(), '1, {what, ": clock RESULT"});
  rd(CLKM_STATUS, data);
  check_eq({what, ": clock STATUS.BUSY"}, data[0], 1'b0);
  check_eq({what, ": clock STATUS.FALLBACK"}, data[2], clk_model.fallback);
  check_eq({what, ": clock STATUS.PASSED"}, data[11:8], clk_model.passed_mask());
  check_eq({what, ": clock STATUS.FAILED"}, data[15:12], clk_model.failed_mask());
  for (int k = 0; k < clk_model.nclk; k++) begin
    rd(clkm_reg(CLKM_STATE0, k), data);
    check_eq($sformatf("%s: STATE%0d.STATE", what, k), data[2:0], clk_model.state[k]);
    check_eq($sformatf("%s: STATE%0d.CODE", what, k), data[15:8], clk_model.code[k]);
    if (clk_model.state[k] == clk_model.ST_MON) begin
      check(mb_tlm_pkg::clk_band(int'(data[31:16]), clk_model.exp[k], clk_model.fail[k],
                                 clk_model.drift[k]) == 0,
            $sformatf("%s: STATE%0d.COUNT %0d outside the drift band of %0d", what, k,
                      data[31:16], clk_model.exp[k]));
    end
  end
endtask

// Fault status, first fault and error output against the model
task automatic clkm_check_faults(input string what, input bit counts = 1'b1);
  check_flt(what, counts);
  check_eq({what, ": clk_degraded_o"}, clk_degraded, tlm.flt_status[MB_SRC_CLK] ||
           clk_model.result[2:0] == MB_ST_DEGRADED);
  check_eq({what, ": fallback_req_o"}, fallback_req, clk_model.fallback);
endtask

// Stimulus for the model of a run in which clock 0 passes first on its own
// lock and every other clock is locked and in band from the start.
function automatic void clkm_model_plain();
  clk_model.clear_stimulus();
  clk_model.first_boundary = 0;
endfunction

// clkm_child_age0(): run cycle in which children of clock 0 enter CHECK
function automatic int clkm_child_age0();
  mb_tlm_pkg::mb_tlm_clk probe;
  probe = new(clk_model.build);
  probe.window = clk_model.window;
  for (int k = 0; k < probe.nclk; k++) begin
    probe.set_cfg(k, (k == 0) ? 32'h3 : 32'h0);
    probe.ready[k] = clk_model.ready[k];
    probe.lock[k]  = clk_model.lock[k];
  end
  probe.clear_stimulus();
  probe.run(1 << 20);
  return probe.end_cycle[0] + 1;
endfunction

// PASSING STAGE WITH START-UP AND LOCK DELAYS
task automatic test_clk_post_pass();
  bit seen;
  longint lock_ref;
  longint key_ref;
  longint earliest;
  longint latest;

  clkm_reset(1'b1);
  check_eq("fallback_req_o after reset", fallback_req, 1'b1);
  check_clk_rate(1000.0 / 16.0, "clk before the CLK stage");
  clkm_program();

  // sources: every clock restarts with its own start-up delay
  clkm_source(0, CLKM_PERIOD_NS[0], 3_000.0, 20_000.0);
  clkm_source(1, CLKM_PERIOD_NS[1], 5_000.0, 0.0);
  if (BUILD == 0) begin
    clkm_source(2, CLKM_PERIOD_NS[2], 1_000.0, 0.0);
    clkm_source(3, CLKM_PERIOD_NS[3], 40_000.0, 0.0);
  end
  key_ref = ref_cycle;
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);

  wait_fallback_fall(4_000, "passing stage", seen);
  lock_ref = clkm_lock_rise_ref[0];
  figure("clk_pass_lock_after_key_ref_cycles", lock_ref - key_ref);
  figure("clk_pass_fallback_drop_after_lock_ref_cycles", clkm_fb_fall_ref - lock_ref);

  // the first qualified window opens after the lock is seen
  earliest = clk_model.fallback_drop_min(lock_ref);
  latest   = clk_model.fallback_drop_max(lock_ref);
  check(clkm_fb_fall_ref >= earliest && clkm_fb_fall_ref <= latest, $sformatf(
        "fallback_req_o dropped %0d clk_ref cycles after the lock, expected %0d to %0d",
        clkm_fb_fall_ref - lock_ref, earliest - lock_ref, latest - lock_ref));
  check(lock_ref - key_ref >= 360 && lock_ref - key_ref <= 376, "clock 0 lock delay");

  // clock 2 locks well inside its own timeout
  if (BUILD == 0) begin
    ref_clocks(300);
    clkm_lock(2, 1'b1);
    @(posedge clk);
  end
  clocks(8);
  check_clk_rate(1000.0 / 96.0, "clk after the fallback dropped");

  clkm_model_plain();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait("passing stage");
  check_eq("post_pass_o", post_pass, 1'b1);
  check_bank("passing stage");
  clkm_check_registers("passing stage");
  clkm_check_faults("passing stage");
  check_eq("err_n_o after a passing stage", err_n, 1'b1);
  check_clk_rate(1000.0 / 96.0, "clk after the stage");
endtask

// LOCK AND READY TIMEOUT BOUNDARIES
// Clock 1 is a child of clock 0, which feeds clk. Its age 0 is the first
// cycle with fallback_req_o low, so its lock and its windows can be placed
// exactly against the timeouts.
task automatic clk_boundary_case(input string what, input bit pll, input int lock_age,
                                 input int ready, input int lock);
  bit seen;
  longint age0;
  longint end_ref;
  int model_age0;
  logic [31:0] rec;

  clkm_reset(1'b1);
  clk_model.set_cfg(1, pll ? 32'h07 : 32'h05);
  clk_model.ready[1] = ready;
  clk_model.lock[1]  = lock;
  clkm_program();
  clkm_plan_sources();
  clkm_source(1, CLKM_PERIOD_NS[1], 0.0, pll ? CLKM_NEVER_NS : 0.0);
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);

  wait_fallback_fall(4_000, what, seen);
  age0 = clkm_fb_fall_ref;
  if (pll) begin
    ref_mid(age0 + lock_age - mb_tlm_pkg::CLK_LOCK_SYNC, what);
    clkm_lock(1, 1'b1);
  end

  clkm_model_plain();
  model_age0 = clkm_child_age0();
  clk_model.lock_seen[1] = pll ? model_age0 + lock_age : 0;
  clk_model.run(8_192);
  clkm_post_predict();
  clk_model.fault_events(tlm);
  clkm_post_wait(what);
  rec = clk_model.result;
  note($sformatf("%s: model %s", what, mb_tlm_pkg::record_text(rec)));

  // the stage result crosses back and the POST ends within a few clk_ref cycles
  end_ref = age0 + (clk_model.run_end - model_age0);
  figure({what, "_post_done_after_stage_end_ref_cycles"}, ref_cycle - end_ref);
  check(ref_cycle > end_ref && ref_cycle <= end_ref + mb_tlm_pkg::CLK_DONE_REF_MAX, $sformatf(
        "%s: POST done %0d clk_ref cycles after the predicted end of the stage", what,
        ref_cycle - end_ref));

  // a failure of clock 1 sets the clk_ref fatal flop one cycle after FAIL
  if (rec[2:0] == MB_ST_DEGRADED) begin
    longint expected;
    expected = age0 + (clk_model.end_cycle[1] - model_age0) + 1;
    check(clkm_err_falls != 0, {what, ": err_n_o did not fall"});
    check(clkm_err_fall_ref == expected, $sformatf(
          "%s: err_n_o fell at age %0d of clock 1, expected %0d", what, clkm_err_fall_ref - age0,
          expected - age0));
    figure({what, "_err_n_age"}, clkm_err_fall_ref - age0);
  end else begin
    check(err_n === 1'b1, {what, ": err_n_o low after a passing stage"});
  end
  clocks(16);
  check_bank(what);
  clkm_check_registers(what);
  clkm_check_faults(what);
endtask

task automatic test_clk_lock_boundary();
  int ready_close;

  // close of the first qualified window of clock 1, in its own age
  ready_close = clk_model.child_first_boundary_age() + clk_model.window;

  // lock seen in the cycle of age LOCK passes, one cycle later fails
  clk_boundary_case("lock_at_timeout", 1'b1, 300, 1536, 300);
  check_eq("lock at LOCK: stage status", clk_model.result[2:0], MB_ST_PASS);
  clk_boundary_case("lock_after_timeout", 1'b1, 301, 1536, 300);
  check_eq("lock at LOCK+1: code", clk_model.result[15:8], MB_CODE_CLK_LOCK_TO);

  // a window closing in the cycle of age READY passes, one cycle later fails
  clk_boundary_case("ready_at_timeout", 1'b0, 0, ready_close, 0);
  check_eq("ready at READY: stage status", clk_model.result[2:0], MB_ST_PASS);
  clk_boundary_case("ready_after_timeout", 1'b0, 0, ready_close - 1, 0);
  check_eq("ready at READY-1: code", clk_model.result[15:8], MB_CODE_CLK_READY_TO);
endtask

// FAILING CLOCK IN THE STAGE: DEGRADED, LATER STAGES RUN, ERROR THROUGH clk_ref
task automatic test_clk_degraded();
  logic [31:0] data;
  int victim;
  longint event_cycle;
  longint clear_ref;

  victim = MB_NCLK - 1;
  clkm_reset(1'b1);
  clkm_program();
  clkm_plan_sources();
  clkm_stop(victim);
  clkm_image();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK_IMG);

  clkm_model_plain();
  clk_model.good_from[victim] = mb_tlm_pkg::CLK_NEVER;
  clk_model.run(8_192);
  check_eq("model: degraded stage code", clk_model.result[15:8], MB_CODE_CLK_READY_TO);
  clkm_post_predict(1'b1);
  clk_model.fault_events(tlm);
  clkm_post_wait("degraded stage");
  check_eq("post_pass_o with a degraded clock", post_pass, 1'b1);
  check_bank("degraded stage");
  clkm_check_registers("degraded stage");
  clkm_check_faults("degraded stage");

  // the error came through the clk_ref flop, before the clk-side event
  rd(FLT_FIRST_TIME, data);
  event_cycle = flt_cycle(data);
  check(err_fall_cycle < event_cycle, $sformatf(
        "err_n_o fell in clk cycle %0d, not before the CLK event in cycle %0d", err_fall_cycle,
        event_cycle));
  figure("clk_err_n_lead_over_event_clk_cycles", event_cycle - err_fall_cycle);
  rd(FLT_ERR, data);
  check_eq("flt ERR.ERR_N after the clock failure", data[0], 1'b0);

  // a clear while the clock is still in FAIL is ignored
  wr(FLT_STATUS, 32'h1 << MB_SRC_CLK);
  clocks(64);
  tlm.flt_clear(16'h1 << MB_SRC_CLK, 16'h1 << MB_SRC_CLK);
  check_flt("clear while the clock fails", 1'b0);
  check_eq("err_n_o after an ignored clear", err_n, 1'b0);

  // disabling the clock removes the cause, and the error waits for a clear
  clk_model.set_cfg(victim, 32'h0);
  clk_model.state[victim] = clk_model.ST_OFF;
  wr(clkm_reg(CLKM_CFG0, victim), 32'h0);
  ref_clocks(3 * clk_model.window);
  @(posedge clk);
  rd(FLT_CAUSE, data);
  check_eq("CLK cause after the clock is disabled", data[MB_SRC_CLK], 1'b0);
  check_eq("err_n_o with the cause gone and no clear", err_n, 1'b0);
  wr(FLT_STATUS, 32'h1 << MB_SRC_CLK);
  clear_ref = ref_cycle;
  tlm.flt_clear(16'h1 << MB_SRC_CLK);
  ref_clocks(16);
  check_eq("err_n_o after the clear", err_n, 1'b1);
  check(clkm_err_rises != 0 && clkm_err_rise_ref - clear_ref <= clk_model.fatal_clear_ref_max(6),
        $sformatf("err_n_o rose %0d clk_ref cycles after the clear", clkm_err_rise_ref - clear_ref));
  figure("clk_w1c_to_err_n_rise_ref_cycles", clkm_err_rise_ref - clear_ref);
  @(posedge clk);
  check_flt("cleared", 1'b0);
  rd(CLKM_STATUS, data);
  check_eq("clock STATUS.FATAL after the clear", data[3], 1'b0);
  check_eq("clk_degraded_o stays until warm reset", clk_degraded, 1'b1);
endtask

// LOSS OF CLOCK OVER RANDOM STOP PHASES AND RATES
task automatic clk_loss_case(input int round, input int victim, input int loss,
                             input real period_ns, input int unsigned delay,
                             input int unsigned phase_ps, inout int worst, inout int samples);
  int latency;
  int fb_latency;
  string what;

  what = $sformatf("loss round %0d clock %0d", round, victim);
  clkm_reset(1'b1);
  clk_model.loss = loss;
  for (int k = 0; k < clk_model.nclk; k++) begin
    real period;
    period = (k == victim) ? period_ns : CLKM_PERIOD_NS[k];
    clk_model.exp[k]   = mb_tlm_pkg::clk_expected(longint'(period * 1000.0), clk_model.window);
    clk_model.fail[k]  = clk_model.exp[k] / 20 + 3;
    clk_model.drift[k] = clk_model.exp[k] / 40 + 2;
    clk_model.ready[k] = 1000;
  end
  clkm_program();
  clkm_plan_sources();
  clkm_source(victim, period_ns, 0.0, 0.0);
  if (victim >= 2) clkm_lock(victim, 1'b1);
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clkm_post_wait(what);
  rd_check(CLKM_RESULT, {9'd0, MB_ST_PASS, MB_UNIT_CLK, 16'd0}, '1, {what, ": stage"});

  // Stop at a random point of a clk_ref cycle, early enough in the window
  // that the loss detector and not the band check of the cut window fires.
  ref_clocks(delay);
  #(phase_ps * 1ps);
  clkm_clear_counts();
  clkm_stop(victim);
  ref_clocks(loss + 16);
  check(clkm_err_falls != 0, {what, ": err_n_o did not fall"});
  latency = int'(clkm_err_fall_ref - clkm_last_edge_ref[victim]);
  check((latency >= clk_model.loss_flag_min() && latency <= clk_model.loss_flag_max()) ||
            clkm_last_edge_tied[victim], $sformatf(
        "%s: flagged %0d clk_ref cycles after the last edge at LOSS %0d, expected %0d or %0d",
        what, latency, loss, clk_model.loss_flag_min(), clk_model.loss_flag_max()));
  check(latency <= mb_tlm_pkg::CLK_LOSS_LIMIT || loss < 56 || clkm_last_edge_tied[victim],
        $sformatf("%s: flagged after %0d clk_ref cycles", what, latency));
  if (victim == 0) begin
    check(clkm_fb_rises != 0, {what, ": fallback_req_o did not rise"});
    fb_latency = int'(clkm_fb_rise_ref - clkm_last_edge_ref[victim]);
    check_eq({what, ": fallback_req_o with err_n_o"}, fb_latency, latency);
  end
  if (loss == 56 && !clkm_last_edge_tied[victim]) begin
    if (latency > worst) worst = latency;
    samples++;
  end
  note($sformatf("%s: LOSS %0d, period %.3f ns, stop at %0d cycles and %0d ps, flagged after %0d",
                 what, loss, period_ns, delay, phase_ps, latency));

  clocks(40);
  clk_model.fail_clock(victim, MB_CODE_CLK_LOSS);
  rd_check(clkm_reg(CLKM_STATE0, victim), {16'd0, MB_CODE_CLK_LOSS, 5'd0, 3'd4}, 32'h0000_FF07,
           {what, ": STATE"});
endtask

task automatic test_clk_loss();
  int worst;
  int samples;
  int rounds;
  void'($urandom(seed));
  worst   = 0;
  samples = 0;
  rounds  = 12;
  for (int round = 0; round < rounds; round++) begin
    int victim;
    int loss;
    real period;
    victim = (round % 4 == 3) ? 0 : 1 + int'($urandom_range(MB_NCLK - 2));
    loss   = (round % 3 == 2) ? 4 + int'($urandom_range(52)) : 56;
    period = (victim == 0) ? CLKM_PERIOD_NS[0] : 5.0 + real'($urandom_range(95_000)) / 1000.0;
    clk_loss_case(round, victim, loss, period, $urandom_range(48), $urandom_range(62_499), worst,
                  samples);
  end
  check(samples >= 4, "too few loss samples at LOSS 56");
  figure("clk_loss_flag_worst_ref_cycles", worst);
  check(worst <= mb_tlm_pkg::CLK_LOSS_LIMIT, $sformatf(
        "worst loss flag after %0d clk_ref cycles, target %0d", worst, mb_tlm_pkg::CLK_LOSS_LIMIT));
endtask

// DRIFT ALARM AND BAND FAILURE IN MONITORING
task automatic test_clk_drift();
  logic [31:0] data;
  int victim;
  real drift_period;
  real fail_period;

  victim = 1;
  clkm_reset(1'b1);
  clkm_program();
  clkm_plan_sources();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clkm_model_plain();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait("drift: first stage");
  check_bank("drift: first stage");

  // 12 counts fast: outside the drift band of 7, inside the fail band of 19
  drift_period = CLKM_PERIOD_NS[victim] * real'(clk_model.exp[victim]) /
      real'(clk_model.exp[victim] + 12);
  mclk_command(victim, MCLK_PERIOD, drift_period);
  ref_clocks(4 * clk_model.window);
  @(posedge clk);
  rd(clkm_reg(CLKM_STATE0, victim), data);
  check_eq("drift: STATE.STATE", data[2:0], clk_model.ST_MON);
  check_eq("drift: STATE.DRIFT", data[3], 1'b1);
  check(mb_tlm_pkg::clk_band(int'(data[31:16]), clk_model.exp[victim], clk_model.fail[victim],
                             clk_model.drift[victim]) == 1, $sformatf(
        "drift: count %0d not in the drift band only", data[31:16]));
  rd(CLKM_STATUS, data);
  check_eq("drift: STATUS.DRIFT", data[16+victim], 1'b1);
  tlm.flt_event(MB_SRC_CLK_DRIFT, MB_CODE_CLK_DRIFT, 8'(victim));
  check_flt("drift alarm");
  check_eq("drift: err_n_o", err_n, 1'b1);
  check_eq("drift: clk_degraded_o", clk_degraded, 1'b0);
  rd(FLT_CAUSE, data);
  check_eq("drift: cause", data[MB_SRC_CLK_DRIFT], 1'b1);

  // back to rate: DRIFT falls at the next evaluation and the status clears
  mclk_command(victim, MCLK_PERIOD, CLKM_PERIOD_NS[victim]);
  ref_clocks(4 * clk_model.window);
  @(posedge clk);
  rd(clkm_reg(CLKM_STATE0, victim), data);
  check_eq("drift gone: STATE.DRIFT", data[3], 1'b0);
  wr(FLT_STATUS, 32'h1 << MB_SRC_CLK_DRIFT);
  tlm.flt_clear(16'h1 << MB_SRC_CLK_DRIFT);
  check_flt("drift cleared");

  // 30 counts fast is out of the fail band
  fail_period = CLKM_PERIOD_NS[victim] * real'(clk_model.exp[victim]) /
      real'(clk_model.exp[victim] + 30);
  mclk_command(victim, MCLK_PERIOD, fail_period);
  ref_clocks(4 * clk_model.window);
  @(posedge clk);
  rd(clkm_reg(CLKM_STATE0, victim), data);
  check_eq("band: STATE.STATE", data[2:0], clk_model.ST_FAIL);
  check_eq("band: STATE.CODE", data[15:8], MB_CODE_CLK_BAND);
  tlm.flt_event(MB_SRC_CLK, MB_CODE_CLK_BAND, 8'(victim));
  clk_model.fail_clock(victim, MB_CODE_CLK_BAND);
  rd(FLT_STATUS, data);
  check_eq("band: CLK status", data[MB_SRC_CLK], 1'b1);
  check_eq("band: err_n_o", err_n, 1'b0);
  check_eq("band: clk_degraded_o", clk_degraded, 1'b1);
  check_eq("band: fallback_req_o", fallback_req, 1'b0);
endtask

// DR9: THE CLOCK FEEDING clk STOPS, AND clk WITH IT
task automatic test_clk_dr9();
  logic [31:0] data;
  int latency;

  clkm_reset(1'b1);
  clk_model.loss = 56;
  clkm_program();
  clkm_plan_sources();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clkm_model_plain();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait("dr9: first stage");
  check_bank("dr9: first stage");
  check_clk_rate(1000.0 / 96.0, "dr9: clk before the stop");

  // clock 0 and clk die together; only clk_ref runs on
  @(posedge clk_ref);
  #(17ns);
  clkm_clear_counts();
  clkm_stop(0);
  clk_stopped = 1'b1;
  ref_clocks(80);
  check(clkm_err_falls != 0, "dr9: err_n_o did not fall with clk stopped");
  check(clkm_fb_rises != 0, "dr9: fallback_req_o did not rise with clk stopped");
  latency = int'(clkm_err_fall_ref - clkm_last_edge_ref[0]);
  figure("dr9_err_n_after_last_edge_ref_cycles", latency);
  figure("dr9_fallback_after_last_edge_ref_cycles", clkm_fb_rise_ref - clkm_last_edge_ref[0]);
  check(latency >= clk_model.loss_flag_min() && latency <= clk_model.loss_flag_max(), $sformatf(
        "dr9: err_n_o fell %0d clk_ref cycles after the last edge, expected %0d to %0d", latency,
        clk_model.loss_flag_min(), clk_model.loss_flag_max()));
  check(latency <= mb_tlm_pkg::CLK_LOSS_LIMIT, "dr9: err_n_o later than 64 clk_ref cycles");
  check_eq("dr9: fallback_req_o with err_n_o", clkm_fb_rise_ref, clkm_err_fall_ref);

  // clk comes back from the oscillator and the event is delivered
  clk_stopped = 1'b0;
  clocks(64);
  check_clk_rate(1000.0 / 16.0, "dr9: clk after the fallback");
  clk_model.fail_clock(0, MB_CODE_CLK_LOSS);
  tlm.flt_event(MB_SRC_CLK, MB_CODE_CLK_LOSS, 8'd0);
  clkm_check_faults("dr9: after clk restarts");
  rd(CLKM_STATUS, data);
  check_eq("dr9: STATUS.FATAL", data[3], 1'b1);

  // the fallback stays up after clock 0 passes a later stage
  clkm_source(0, CLKM_PERIOD_NS[0], 0.0, 0.0);
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clk_model.clear_stimulus();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait("dr9: second stage");
  check_bank("dr9: second stage");
  check_eq("dr9: fallback_req_o sticky", fallback_req, 1'b1);
  check_eq("dr9: model fallback sticky", clk_model.fallback, 1'b1);
  clkm_check_registers("dr9: second stage");
  check_clk_rate(1000.0 / 16.0, "dr9: clk stays on the oscillator");

  // with every clock in MON the clear goes through
  wr(FLT_STATUS, 32'h1 << MB_SRC_CLK);
  tlm.flt_clear(16'h1 << MB_SRC_CLK);
  clocks(24);
  check_flt("dr9: cleared", 1'b0);
  check_eq("dr9: err_n_o after the clear", err_n, 1'b1);
endtask

// DR10: clk SPEEDS UP MID-STAGE, A CHILD PLL LOCKS JUST INSIDE ITS TIMEOUT
task automatic test_clk_dr10();
  bit seen;
  int child;
  int limit;
  int model_age0;
  longint age0;

  child = (BUILD == 1) ? 1 : 2;
  clkm_reset(1'b1);
  if (BUILD == 1) begin
    clk_model.set_cfg(1, 32'h07);
    clk_model.ready[1] = 1536;
    clk_model.lock[1]  = 1024;
  end
  clkm_program();
  limit = clk_model.wdog_min();
  figure("dr10_clk_wdog_limit_ref_cycles", limit);
  clkm_plan_sources();
  clkm_source(child, CLKM_PERIOD_NS[child], 0.0, (child == 1) ? CLKM_NEVER_NS : 0.0);
  clkm_lock(child, 1'b0);
  clkm_image();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK_IMG, limit);

  wait_fallback_fall(4_000, "dr10", seen);
  age0 = clkm_fb_fall_ref;
  ref_mid(age0 + clk_model.lock[child] - 1 - mb_tlm_pkg::CLK_LOCK_SYNC, "dr10 lock");
  clkm_lock(child, 1'b1);

  clkm_model_plain();
  model_age0 = clkm_child_age0();
  clk_model.lock_seen[child] = model_age0 + clk_model.lock[child] - 1;
  clk_model.run(limit);
  clkm_post_predict(1'b1);
  check_eq("dr10: model predicts a pass", clk_model.result[2:0], MB_ST_PASS);
  clkm_post_wait("dr10");
  figure("dr10_stage_ref_cycles_after_fallback", ref_cycle - age0);
  check_bank("dr10");
  clkm_check_registers("dr10");
  clkm_check_faults("dr10");
  check_eq("dr10: post_pass_o", post_pass, 1'b1);
  check_clk_rate(1000.0 / 96.0, "dr10: clk after the stage");
endtask

// DR11: KEYED POST WITH clk AT 96 MHz AND AT 16 MHz, CLK RECORDS ONCE
task automatic clk_dr11_post(input string what, input real clk_ns);
  bit done;
  logic [31:0] data;
  check_clk_rate(clk_ns, {what, ": clk"});
  clkm_image();
  clkm_post_start(CLKM_STG_CLK_IMG);
  clkm_post_predict(1'b1);
  watch_recording(300_000, done);
  check(done, {what, ": POST did not finish"});
  check_bank(what);
  rd(SEQ_STATUS, data);
  check_eq({what, ": seq STATUS.RECORDED"}, data[20:16], 5'b11111);
  rd(SEQ_OWNER, data);
  check_eq({what, ": seq OWNER"}, data, 32'h0);
  rd(REG_STATUS, data);
  check_eq({what, ": BUSY_REFUSED"}, data[ST_BUSY_REFUSED], 1'b0);
endtask

task automatic test_clk_dr11();
  clkm_reset(1'b0);
  clkm_program();
  clkm_plan_sources();
  @(posedge clk);
  clkm_model_plain();
  clk_model.run(8_192);
  clk_dr11_post("dr11 at 96 MHz", 1000.0 / 96.0);
  clk_model.clear_stimulus();
  clk_model.run(8_192);
  clk_dr11_post("dr11 again at 96 MHz", 1000.0 / 96.0);

  // clock 0 fails so that clk stays on the oscillator for good
  clkm_reset(1'b1);
  clkm_program();
  clkm_plan_sources();
  clkm_stop(0);
  @(posedge clk);
  clkm_model_plain();
  clk_model.good_from[0] = mb_tlm_pkg::CLK_NEVER;
  clk_model.lock_seen[0] = mb_tlm_pkg::CLK_NEVER;
  clk_model.run(8_192);
  clk_model.fault_events(tlm);
  clk_dr11_post("dr11 at 16 MHz, clock 0 failing", 1000.0 / 16.0);
  clkm_source(0, CLKM_PERIOD_NS[0], 0.0, 0.0);
  @(posedge clk);
  clk_model.clear_stimulus();
  clk_model.run(8_192);
  clk_dr11_post("dr11 at 16 MHz, clock 0 back", 1000.0 / 16.0);
  check_eq("dr11: fallback_req_o stays high", fallback_req, 1'b1);
  check_flt("dr11 at 16 MHz");
endtask

// R2-5: THE SOURCE CLOCK FAILS WHILE A CHILD STILL WAITS FOR ITS LOCK
task automatic test_clk_source_gap();
  bit seen;
  int child;
  int latency;
  logic [31:0] data;
  longint age0;

  child = (BUILD == 1) ? 1 : 2;
  clkm_reset(1'b1);
  clk_model.loss = 56;
  if (BUILD == 1) begin
    clk_model.set_cfg(1, 32'h07);
    clk_model.ready[1] = 1536;
    clk_model.lock[1]  = 1024;
  end
  clkm_program();
  clkm_plan_sources();
  clkm_source(child, CLKM_PERIOD_NS[child], 0.0, (child == 1) ? CLKM_NEVER_NS : 0.0);
  clkm_lock(child, 1'b0);
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);

  wait_fallback_fall(4_000, "source gap", seen);
  age0 = clkm_fb_fall_ref;
  // Clock 0 stops six cycles after one of its boundaries, so the loss
  // detector fires before the next band check.
  ref_mid(age0 + clk_model.child_first_boundary_age() + 6, "source gap stop");
  clkm_clear_counts();
  clkm_stop(0);
  ref_clocks(80);
  rd(CLKM_STATUS, data);
  check_eq("source gap: stage still running", data[0], 1'b1);
  check(post_done === 1'b0, "source gap: POST ended before the child's lock");
  check(clkm_err_falls != 0, "source gap: err_n_o did not fall");
  check(clkm_fb_rises != 0, "source gap: fallback_req_o did not rise");
  latency = int'(clkm_err_fall_ref - clkm_last_edge_ref[0]);
  figure("source_gap_flag_after_last_edge_ref_cycles", latency);
  check(latency >= clk_model.loss_flag_min() && latency <= clk_model.loss_flag_max(), $sformatf(
        "source gap: flagged %0d clk_ref cycles after the last edge, expected %0d to %0d",
        latency, clk_model.loss_flag_min(), clk_model.loss_flag_max()));
  check_eq("source gap: fallback with err_n_o", clkm_fb_rise_ref, clkm_err_fall_ref);

  // the child locks later and passes; the stage reports the loss of clock 0
  ref_mid(age0 + 500, "source gap lock");
  clkm_lock(child, 1'b1);
  clkm_model_plain();
  clk_model.lock_seen[child] = clkm_child_age0() + 500 + mb_tlm_pkg::CLK_LOCK_SYNC;
  clk_model.mon_fail_at[0] = clkm_child_age0() + clk_model.child_first_boundary_age() + 6 +
      clk_model.loss_flag_min() - 1;
  clk_model.mon_fail_code[0] = MB_CODE_CLK_LOSS;
  clk_model.run(8_192);
  clkm_post_predict();
  clk_model.fault_events(tlm);
  clkm_post_wait("source gap");
  check_eq("source gap: model code", clk_model.result[15:8], MB_CODE_CLK_LOSS);
  check_bank("source gap");
  clkm_check_registers("source gap");
  clkm_check_faults("source gap");
endtask

// R2-3: WARM RESET IN MID-STAGE, THE clk_ref FATAL FLOP SURVIVES IT
task automatic clk_warm_case(input int offset);
  logic [31:0] data;
  int child;
  longint clear_ref;
  string what;

  what  = $sformatf("warm %0d", offset);
  child = (BUILD == 1) ? 1 : 2;
  clkm_reset(1'b1);
  if (BUILD == 1) begin
    clk_model.set_cfg(1, 32'h07);
    clk_model.ready[1] = 1536;
    clk_model.lock[1]  = 1024;
  end
  clkm_program();
  clkm_plan_sources();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clkm_model_plain();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait({what, ": first stage"});
  check_bank({what, ": first stage"});

  // the child fails in MON, so the error is asserted from clk_ref
  clkm_stop(child);
  ref_clocks(64);
  check_eq({what, ": err_n_o after the loss"}, err_n, 1'b0);
  clk_model.fail_clock(child, MB_CODE_CLK_LOSS);
  tlm.flt_event(MB_SRC_CLK, MB_CODE_CLK_LOSS, 8'(child));

  // a second stage re-checks the child, whose lock does not come
  clkm_source(child, CLKM_PERIOD_NS[child], 0.0, (child == 1) ? CLKM_NEVER_NS : 0.0);
  clkm_lock(child, 1'b0);
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clk_model.clear_stimulus();
  clk_model.lock_seen[child] = mb_tlm_pkg::CLK_NEVER;
  clk_model.run(8_192);
  clkm_post_predict();
  ref_clocks(300);
  rd(CLKM_STATUS, data);
  check_eq({what, ": stage running before the reset"}, data[0], 1'b1);

  // warm reset in the middle of the stage, at each clk edge of a clk_ref cycle
  tlm.interrupt(MB_STG_CLK, 1'b0);
  clkm_clear_counts();
  @(posedge clk_ref);
  clocks(offset);
  warm_reset(6, 12);
  clk_model.warm_reset();
  check_bank({what, ": after the reset"});
  check_eq({what, ": err_n_o kept through the reset"}, err_n, 1'b0);
  check_eq({what, ": fallback_req_o after the reset"}, fallback_req, 1'b1);
  rd(FLT_STATUS, data);
  check_eq({what, ": CLK status kept"}, data[MB_SRC_CLK], 1'b1);
  rd(CLKM_STATUS, data);
  check_eq({what, ": STATUS.FATAL kept"}, data[3], 1'b1);
  clkm_check_registers({what, ": after the reset"});
  clocks(200);
  check_eq({what, ": err_n_o still low without a clear"}, err_n, 1'b0);
  check(clkm_err_rises == 0, {what, ": err_n_o rose without a clear"});

  // no clock is in FAIL after the reset, so the clear releases the error
  @(posedge clk);
  wr(FLT_STATUS, 32'h1 << MB_SRC_CLK);
  clear_ref = ref_cycle;
  tlm.flt_clear(16'h1 << MB_SRC_CLK);
  ref_clocks(16);
  check_eq({what, ": err_n_o after the clear"}, err_n, 1'b1);
  check(clkm_err_rises != 0 && clkm_err_rise_ref - clear_ref <= clk_model.fatal_clear_ref_max(1),
        $sformatf("%s: err_n_o rose %0d clk_ref cycles after the clear", what,
                  clkm_err_rise_ref - clear_ref));
  if (offset == 0) figure("warm_w1c_to_err_n_rise_ref_cycles", clkm_err_rise_ref - clear_ref);
  @(posedge clk);
  rd(CLKM_STATUS, data);
  check_eq({what, ": STATUS.FATAL after the clear"}, data[3], 1'b0);
  check_flt({what, ": cleared"}, 1'b0);
endtask

task automatic test_clk_warm();
  for (int offset = 0; offset < 6; offset++) clk_warm_case(offset);
endtask

// WARM RESET ORDER: THE CORE ENTERS RESET WITH THE clk DOMAIN
// Up to the internal warm reset the core keeps running, its handshake with
// the clk side is not cleared and no stage result comes back.
task automatic test_clk_warm_order();
  logic [31:0] data;
  int child;
  bit entered;
  bit chan_early;
  bit fallback_early;
  bit done_early;

  child = (BUILD == 1) ? 1 : 2;
  clkm_reset(1'b1);
  if (BUILD == 1) begin
    clk_model.set_cfg(1, 32'h07);
    clk_model.ready[1] = 1536;
    clk_model.lock[1]  = 1024;
  end
  clkm_program();
  clkm_plan_sources();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clkm_model_plain();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait("warm order: first stage");
  check_bank("warm order: first stage");
  check_eq("warm order: fallback_req_o before the reset", fallback_req, 1'b0);

  // the child fails, and a second stage re-checks it on a lock that never comes
  clkm_stop(child);
  ref_clocks(64);
  clk_model.fail_clock(child, MB_CODE_CLK_LOSS);
  tlm.flt_event(MB_SRC_CLK, MB_CODE_CLK_LOSS, 8'(child));
  clkm_source(child, CLKM_PERIOD_NS[child], 0.0, (child == 1) ? CLKM_NEVER_NS : 0.0);
  clkm_lock(child, 1'b0);
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clk_model.clear_stimulus();
  clk_model.lock_seen[child] = mb_tlm_pkg::CLK_NEVER;
  clk_model.run(8_192);
  clkm_post_predict();
  ref_clocks(300);
  rd(CLKM_STATUS, data);
  check_eq("warm order: stage running before the reset", data[0], 1'b1);

  // every nanosecond up to the internal reset
  tlm.interrupt(MB_STG_CLK, 1'b0);
  entered = 1'b0;
  chan_early = 1'b0;
  fallback_early = 1'b0;
  done_early = 1'b0;
`ifdef MB_TB_GATE
  // The internal reset and the handshake are inside the RTL.
  $fatal(1, "clk_warm_order looks inside the RTL and does not run on a netlist");
`else
  fork
    warm_reset(6, 12);
    while (!entered) begin
      #1ns;
      if (dut.rst_clk_n === 1'b0) begin
        entered = 1'b1;
      end else begin
        chan_early |= (dut.u_clk.rst_chan_clk_n !== 1'b1);
        fallback_early |= (fallback_req !== 1'b0);
        done_early |= (dut.u_clk.done_o === 1'b1);
      end
    end
  join
`endif
  check(!chan_early, "warm order: handshake cleared before the internal reset");
  check(!fallback_early, "warm order: fallback_req_o rose before the internal reset");
  check(!done_early, "warm order: CLK stage ended before the internal reset");

  clk_model.warm_reset();
  check_bank("warm order: after the reset");
  check_eq("warm order: fallback_req_o after the reset", fallback_req, 1'b1);
  clkm_check_registers("warm order: after the reset");
endtask

// HANDSHAKE RESET WITH AN EVENT IN FLIGHT
// The monitor's handshake goes into reset one nanosecond after the core has
// sent a loss event, before the clk side can take it, as in a reset of the
// clk side alone. The core keeps the event pending and sends it once more
// after the handshake recovers. The top cannot reset one side alone, so the
// test forces the combined reset inside the monitor, which leaves the core
// and every other unit running.
task automatic test_clk_lone_reset();
  int child;
  int sent;
  bit done;

  child = (BUILD == 1) ? 1 : 2;
  clkm_reset(1'b1);
  if (BUILD == 1) begin
    clk_model.set_cfg(1, 32'h07);
    clk_model.ready[1] = 1536;
    clk_model.lock[1]  = 1024;
  end
  clkm_program();
  clkm_plan_sources();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clkm_model_plain();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait("lone reset: first stage");
  check_bank("lone reset: first stage");

`ifdef MB_TB_GATE
  $fatal(1, "clk_lone_reset forces a reset inside the RTL and does not run on a netlist");
`else
  // the child fails in MON and its event is cut off in flight
  sent = 0;
  done = 1'b0;
  clkm_stop(child);
  @(posedge dut.u_clk.u_core.evt_busy_q);
  #1ns;
  force dut.u_clk.rst_both_n = 1'b0;
  fork
    begin
      repeat (12) @(posedge clk);
      release dut.u_clk.rst_both_n;
      ref_clocks(200);
      done = 1'b1;
    end
    while (!done) begin
      @(posedge clk);
      if (dut.u_clk.flt_evt_o[0] === 1'b1) begin
        sent++;
        check_eq("lone reset: event item", dut.u_clk.flt_item_o[7:0], 8'(child));
      end
    end
  join
  check_eq("lone reset: loss events after the handshake reset", sent, 1);
`endif
endtask

// CONFIGURATION ERRORS, STAGE WATCHDOG AND STOP
task automatic clk_config_case(input string what, input logic [7:0] item);
  logic [31:0] data;
  clkm_image();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK_IMG);
  clk_model.clear_stimulus();
  clk_model.run(8_192);
  check_eq({what, ": model code"}, clk_model.result[15:8], MB_CODE_CLK_CFG);
  check_eq({what, ": model item"}, clk_model.result[23:16], item);
  clkm_post_predict(1'b1);
  clk_model.fault_events(tlm);
  clkm_post_wait(what, 20_000);
  check_bank(what);
  clkm_check_registers(what);
  clkm_check_faults(what);
  rd(FLT_CAUSE, data);
  check_eq({what, ": CLK_CFG cause after the event"}, data[MB_SRC_CLK_CFG], 1'b0);
endtask

task automatic test_clk_config();
  logic [31:0] data;
  int last;
  longint key_ref;

  last = MB_NCLK - 1;

  // reset values of the reference clock plan; clocks the build lacks read zero
  clkm_reset(1'b1);
  rd_check(CLKM_CTRL, clk_model.ctrl_word(), '1, "CTRL reset");
  rd_check(CLKM_RESULT, 32'h0, '1, "RESULT reset");
  for (int k = 0; k < 4; k++) begin
    if (k < clk_model.nclk) begin
      rd_check(clkm_reg(CLKM_CFG0, k), clk_model.cfg_word(k), '1, $sformatf("CFG%0d reset", k));
      rd_check(clkm_reg(CLKM_EXPECT0, k), clk_model.expect_word(k), '1, $sformatf(
               "EXPECT%0d reset", k));
      rd_check(clkm_reg(CLKM_BAND0, k), clk_model.band_word(k), '1, $sformatf("BAND%0d reset",
                                                                                 k));
      rd_check(clkm_reg(CLKM_TIMEOUT0, k), clk_model.timeout_word(k), '1, $sformatf(
               "TIMEOUT%0d reset", k));
      rd_check(clkm_reg(CLKM_STATE0, k), 32'h0, 32'h0000_FF0F, $sformatf("STATE%0d reset", k));
    end else begin
      wr(clkm_reg(CLKM_CFG0, k), 32'h37);
      wr(clkm_reg(CLKM_EXPECT0, k), 32'h7FFF);
      rd_check(clkm_reg(CLKM_CFG0, k), 32'h0, '1, $sformatf("CFG%0d of a missing clock", k));
      rd_check(clkm_reg(CLKM_EXPECT0, k), 32'h0, '1, $sformatf("EXPECT%0d of a missing clock", k));
    end
  end

  // global errors
  clkm_reset(1'b1);
  clk_model.window = 8;
  clkm_program();
  clk_config_case("window below 16", 8'hFF);

  clkm_reset(1'b1);
  clk_model.loss = 60;
  clkm_program();
  clk_config_case("loss above 56", 8'hFF);

  clkm_reset(1'b1);
  clk_model.source = 1;
  clk_model.set_cfg(1, 32'h0);
  clkm_program();
  clk_config_case("source disabled", 8'hFF);

  // per-clock errors, lowest clock named
  clkm_reset(1'b1);
  clk_model.set_cfg(last, {26'd0, 2'(last), 4'b0101});
  clkm_program();
  clk_config_case("parent is itself", 8'(last));

  clkm_reset(1'b1);
  if (BUILD == 1) begin
    clk_model.set_cfg(0, 32'h17);
    clk_model.set_cfg(1, 32'h05);
    clkm_program();
    clk_config_case("parent loop", 8'd0);
  end else begin
    clk_model.set_cfg(1, 32'h25);
    clk_model.set_cfg(2, 32'h17);
    clk_model.set_cfg(3, 32'h25);
    clkm_program();
    clk_config_case("parent loop", 8'd1);
  end

  // Watchdog: clock 0 never locks, so it is still in CHECK at the limit. clk
  // stays at 96 MHz, so a watchdog that counted clk would end six times early.
  clkm_reset(1'b0);
  clkm_program();
  clkm_plan_sources();
  clkm_source(0, CLKM_PERIOD_NS[0], 0.0, CLKM_NEVER_NS);
  clkm_image();
  @(posedge clk);
  key_ref = ref_cycle;
  clkm_post_start(CLKM_STG_CLK_IMG, 400);
  clkm_model_plain();
  clk_model.lock_seen[0] = mb_tlm_pkg::CLK_NEVER;
  clk_model.run(400);
  check_eq("watchdog: model code", clk_model.result[15:8], MB_CODE_WDOG);
  clkm_post_predict(1'b1);
  clkm_post_wait("watchdog", 20_000);
  figure("clk_wdog_400_key_to_post_done_ref_cycles", ref_cycle - key_ref);
  // the start may wait for the commit of the programming at a boundary
  check(ref_cycle - key_ref >= 400 && ref_cycle - key_ref <= 400 + clk_model.window + 16,
        $sformatf("watchdog: POST done %0d clk_ref cycles after the key, limit 400",
                  ref_cycle - key_ref));
  check_bank("watchdog");
  clkm_check_registers("watchdog");
  clkm_check_faults("watchdog");

  // stop key while clock 0 waits for its lock and the last clock has passed
  clkm_reset(1'b1);
  clkm_program();
  clkm_plan_sources();
  clkm_source(0, CLKM_PERIOD_NS[0], 0.0, CLKM_NEVER_NS);
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  ref_clocks(400);
  @(posedge clk);
  run_key(MB_TGT_POST, KEY_STOP);
  tlm.post(MB_STG_CLK, MB_CODE_ABORT_KEY);
  clkm_post_wait("stop", 20_000);
  check_bank("stop");
  clk_model.result = mb_tlm_pkg::record(MB_ST_ABORTED, MB_UNIT_CLK, MB_CODE_NONE, 8'd0);
  for (int k = 0; k < clk_model.nclk; k++) begin
    if (k == last && BUILD == 0) clk_model.state[k] = clk_model.ST_MON;
    else clk_model.state[k] = clk_model.ST_OFF;
  end
  clkm_check_registers("stop");
  clkm_check_faults("stop");
  rd(SEQ_OWNER, data);
  check_eq("stop: OWNER", data, 32'h0);
endtask

// REGISTER LOAD: HOLD STAGES, A WRITE IN A RUN WAITS FOR ITS END
task automatic test_clk_load();
  logic [31:0] data;
  int victim;
  int polls;
  logic [31:0] wrong_expect;

  victim = MB_NCLK - 1;
  clkm_reset(1'b1);
  wrong_expect = 32'(clk_model.exp[victim] / 2);
  clkm_program();
  clkm_plan_sources();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clkm_model_plain();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait("load: first stage");
  check_bank("load: first stage");

  // a wrong EXPECT staged with HOLD set is not committed
  wr(CLKM_CTRL, clk_model.ctrl_word(1'b1));
  wr(clkm_reg(CLKM_EXPECT0, victim), wrong_expect);
  ref_clocks(4 * clk_model.window);
  @(posedge clk);
  rd(CLKM_STATUS, data);
  check_eq("load: LOADING after the staged word", data[1], 1'b0);
  rd(clkm_reg(CLKM_STATE0, victim), data);
  check_eq("load: staged EXPECT left the clock in MON", data[2:0], clk_model.ST_MON);
  wr(clkm_reg(CLKM_EXPECT0, victim), clk_model.expect_word(victim));
  wr(CLKM_CTRL, clk_model.ctrl_word(1'b0));
  ref_clocks(3 * clk_model.window);
  @(posedge clk);
  clkm_check_registers("load: committed with HOLD clear");
  check_flt("load: no fault from staged words");

  // the victim fails and is checked again by a second stage
  clkm_stop(victim);
  ref_clocks(clk_model.loss + 16);
  clk_model.fail_clock(victim, MB_CODE_CLK_LOSS);
  tlm.flt_event(MB_SRC_CLK, MB_CODE_CLK_LOSS, 8'(victim));
  clkm_source(victim, CLKM_PERIOD_NS[victim], 0.0, 0.0);
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  polls = 0;
  do begin
    rd(CLKM_STATUS, data);
    polls++;
  end while (data[0] !== 1'b1 && polls < 100);
  check_eq("load: stage running before the write", data[0], 1'b1);

  // EXPECT written in the run applies only after it, then the clock fails
  wr(clkm_reg(CLKM_EXPECT0, victim), wrong_expect);
  rd(CLKM_STATUS, data);
  check_eq("load: stage still running after the write", data[0], 1'b1);
  clk_model.clear_stimulus();
  clk_model.run(8_192);
  check_eq("load: model result", clk_model.result[2:0], MB_ST_PASS);
  clkm_post_predict();
  clkm_post_wait("load: second stage");
  check_bank("load: second stage");
  rd_check(CLKM_RESULT, clk_model.result_word(), '1, "load: second stage RESULT");
  ref_clocks(4 * clk_model.window);
  @(posedge clk);
  clk_model.exp[victim] = int'(wrong_expect);
  clk_model.fail_clock(victim, MB_CODE_CLK_BAND);
  tlm.flt_event(MB_SRC_CLK, MB_CODE_CLK_BAND, 8'(victim));
  clkm_check_registers("load: after the commit");
  clkm_check_faults("load: after the commit");
endtask
