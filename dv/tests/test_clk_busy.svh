localparam logic [31:0] BUSY_EXPECT = 32'd300;  // clock 1 runs at 384 counts, far out of band
localparam logic [31:0] BUSY_TIMEOUT = 32'd100;  // READY below two windows, which no clock meets
localparam int BUSY_WORD_REF = 10;  // one register word with clk on the oscillator, late flops included

// Points of a write while STATUS.BUSY reads 1
typedef enum int {
  BUSY_HELD,     // the core holds the start for the commit of a rewritten BAND0
  BUSY_LOADING,  // the start waits on the clk side behind six rewritten words
  BUSY_FIRST,    // a start with nothing to load, at the first read of BUSY
  BUSY_CLOCK0,   // clock 0 in CHECK
  BUSY_CLOCK1,   // clock 1 in CHECK
  BUSY_END,      // two cycles before the run ends in the core
  BUSY_DONE      // the run has ended in the core, done is still on its way
} busy_point_t;

// CLOCK DEGRADED MONITOR
longint busy_degraded_rise_ref;
int unsigned busy_degraded_rises;
logic busy_degraded_seen;

always @(negedge clk_ref) begin
  if (busy_degraded_seen === 1'b0 && clk_degraded === 1'b1) begin
    busy_degraded_rise_ref <= ref_cycle;
    busy_degraded_rises <= busy_degraded_rises + 1;
  end
  busy_degraded_seen <= clk_degraded;
end

// busy_status(index, value, what, data): reads STATUS until the bit has the value
task automatic busy_status(input int index, input bit value, input string what,
                           output logic [31:0] data);
  int unsigned polls;
  polls = 0;
  do begin
    rd(CLKM_STATUS, data);
    polls++;
  end while (data[index] !== value && polls < 400);
  check(data[index] === value, $sformatf("%s: clock STATUS bit %0d stays %b", what, index,
                                         data[index]));
endtask

// busy_committed(what): every change acknowledged, then a boundary for the commit
task automatic busy_committed(input string what);
  logic [31:0] data;
  busy_status(1, 1'b0, what, data);
  ref_clocks(clk_model.window + 2);
endtask

// Clock 0 at 96 MHz and locked, clock 1 at 48 MHz, the others off, CLK alone
task automatic busy_setup();
  clkm_reset(1'b1);
  for (int k = 2; k < clk_model.nclk; k++) clk_model.set_cfg(k, 32'h0);
  clkm_program();
  clkm_plan_sources();
  tlm.stg_en = CLKM_STG_CLK;
  tlm.wdog[MB_STG_CLK] = 8_192;
  seq_configure();
  ref_clocks(clk_model.window + 2);
  busy_degraded_rises = 0;
endtask

// busy_fallback(what, fall): waits for the first drop of fallback_req_o
task automatic busy_fallback(input string what, output longint fall);
  int unsigned waited;
  waited = 0;
  while (clkm_fb_falls == 0 && waited < 4_000) begin
    @(negedge clk_ref);
    waited++;
  end
  check(clkm_fb_falls != 0, {what, ": fallback_req_o did not drop"});
  fall = clkm_fb_fall_ref;
endtask

// busy_boundary(boundary): a passing run places the window boundaries, and
// both clocks then go back to OFF. The boundary is four cycles ahead of the
// fallback drop (evaluation, MON, fallback flop).
task automatic busy_boundary(output longint boundary);
  longint fall;
  @(posedge clk);
  post_start_key();
  busy_fallback("boundary run", fall);
  boundary = fall - mb_tlm_pkg::CLK_EVAL_DELAY - 2;
  clkm_model_plain();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait("boundary run");
  check_bank("boundary run");

  wr(clkm_reg(CLKM_CFG0, 1), 32'h0);
  wr(clkm_reg(CLKM_CFG0, 0), 32'h0);
  busy_committed("boundary run: clocks off");
  wr(clkm_reg(CLKM_CFG0, 0), clk_model.cfg_word(0));
  wr(clkm_reg(CLKM_CFG0, 1), clk_model.cfg_word(1));
  busy_committed("boundary run: clocks on");
  clk_model.state[0] = clk_model.ST_OFF;
  clk_model.state[1] = clk_model.ST_OFF;
  clk_model.update_fallback();
  check_eq("boundary run: fallback_req_o with clock 0 off", fallback_req, 1'b1);
  clkm_clear_counts();
endtask

// busy_predict(what, fall, settle): the model's run, and the clk_ref cycle in
// which it ends, from the drop of fallback_req_o (age 0 of clock 1)
task automatic busy_predict(input string what, input longint fall, output longint settle);
  int model_age0;
  clkm_model_plain();
  model_age0 = clkm_child_age0();
  clk_model.run(8_192);
  check_eq({what, ": model result"}, clk_model.result[2:0], MB_ST_PASS);
  settle = fall + (clk_model.run_end - model_age0);
endtask

// busy_rewrite(): six words of clocks 0 and 1 again with their own values
task automatic busy_rewrite();
  wr(clkm_reg(CLKM_BAND0, 0), clk_model.band_word(0));
  wr(clkm_reg(CLKM_TIMEOUT0, 0), clk_model.timeout_word(0));
  wr(clkm_reg(CLKM_EXPECT0, 0), clk_model.expect_word(0));
  wr(clkm_reg(CLKM_BAND0, 1), clk_model.band_word(1));
  wr(clkm_reg(CLKM_TIMEOUT0, 1), clk_model.timeout_word(1));
  wr(clkm_reg(CLKM_CFG0, 0), clk_model.cfg_word(0));
endtask

// busy_case(tag, point, delay, addr, value): one keyed run with a write of
// addr while STATUS.BUSY reads 1. The run must pass on the configuration
// committed before it, and the write is committed after it. A new EXPECT1
// then fails clock 1 in MON, and a new TIMEOUT1 fails it when it is checked
// again.
task automatic busy_case(input string tag, input busy_point_t point, input int delay,
                         input logic [15:0] addr, input logic [31:0] value);
  string what;
  logic [31:0] data;
  longint boundary;
  longint held;
  longint fall;
  longint settle;
  longint eval_ref;
  longint write_ref;
  longint unsigned last_word;
  int rate;
  bit timeout;

  what = {"busy ", tag};
  timeout = (addr == clkm_reg(CLKM_TIMEOUT0, 1));
  busy_setup();

  // up to the key
  held = 0;
  last_word = 0;
  case (point)
    BUSY_HELD: begin
      busy_boundary(boundary);
      held = boundary + clk_model.window * ((ref_cycle - boundary) / clk_model.window + 1);
      ref_mid(held + 1, what);
      @(posedge clk);
      wr(clkm_reg(CLKM_BAND0, 0), clk_model.band_word(0));
      busy_status(1, 1'b0, {what, ": BAND0 word"}, data);
      post_start_key();
    end
    BUSY_LOADING: begin
      @(posedge clk);
      busy_rewrite();
      last_word = cycle;
      post_start_key();
    end
    default: begin
      @(posedge clk);
      post_start_key();
    end
  endcase
  busy_status(0, 1'b1, {what, ": STATUS.BUSY after the key"}, data);

  // up to the write
  case (point)
    BUSY_LOADING: begin
      if (delay != 0) begin
        ref_clocks(delay);
        rd(CLKM_STATUS, data);
      end
      check_eq({what, ": STATUS.LOADING before the write"}, data[1], 1'b1);
    end
    BUSY_CLOCK0: begin
      ref_clocks(delay);
      check_eq({what, ": fallback_req_o before the write"}, fallback_req, 1'b1);
    end
    BUSY_CLOCK1, BUSY_END, BUSY_DONE: begin
      busy_fallback(what, fall);
      busy_predict(what, fall, settle);
      if (point == BUSY_CLOCK1) ref_mid(fall + delay, what);
      else if (point == BUSY_END) ref_mid(settle - 2, what);
      else ref_mid(settle, what);
    end
    default: ;
  endcase
  wr(addr, value);
  write_ref = ref_cycle;
  if (last_word != 0) figure({"clk_busy_", tag, "_last_word_to_write_cycles"}, cycle - last_word);
  rd(CLKM_STATUS, data);
  check_eq({what, ": STATUS.BUSY after the write"}, data[0], 1'b1);
  // a word written during the run waits for done, so LOADING stays high
  check_eq({what, ": STATUS.LOADING after the write"}, data[1], 1'b1);

  // the run, on the configuration committed before it
  if (point != BUSY_CLOCK1 && point != BUSY_END && point != BUSY_DONE) begin
    busy_fallback(what, fall);
    busy_predict(what, fall, settle);
  end
  if (point == BUSY_HELD) begin
    check(write_ref + BUSY_WORD_REF < held + clk_model.window, $sformatf(
          "%s: write %0d cycles after the boundary, too late to meet the BAND0 commit", what,
          write_ref - held));
    check_eq({what, ": run start held to the BAND0 commit"}, 32'(fall - held),
             32'(3 * clk_model.window + mb_tlm_pkg::CLK_EVAL_DELAY + 2));
  end
  figure({"clk_busy_", tag, "_write_to_run_end_ref_cycles"}, settle - write_ref);
  clkm_post_predict();
  clkm_post_wait(what);
  check(clkm_err_falls == 0, $sformatf("%s: err_n_o fell at age %0d of clock 1", what,
                                       clkm_err_fall_ref - fall));
  check(busy_degraded_rises == 0, {what, ": clk_degraded_o rose during the run"});
  check(clkm_fb_falls == 1 && clkm_fb_rises == 0, {what, ": fallback_req_o rose during the run"});
  ref_clocks(24);
  rd(clkm_reg(CLKM_STATE0, 1), data);
  note($sformatf("%s: STATE1 state %0d code 0x%02h count %0d after the run", what, data[2:0],
                 data[15:8], data[31:16]));
  check_bank(what);
  clkm_check_registers(what);
  clkm_check_faults(what);
  rd(CLKM_RESULT, data);
  if (data[22:20] != MB_ST_PASS) begin
    note({what, ": the run did not pass, so the commit after it is not judged"});
    return;
  end
  rd_check(addr, value, '1, {what, ": written word"});
  rd(CLKM_STATUS, data);
  check_eq({what, ": STATUS.LOADING after the run"}, data[1], 1'b0);

  // The commit is the first boundary after the run, one window after the
  // boundary that passed clock 1. The window that ends there is not
  // evaluated, and the next one is, against the new value.
  eval_ref = settle - 1 + 2 * clk_model.window;
  ref_mid(eval_ref + 8, what);
  clocks(48);
  if (timeout) begin
    clk_model.ready[1] = int'(value[11:0]);
    check(clkm_err_falls == 0, {what, ": err_n_o fell after the run"});
    check(busy_degraded_rises == 0, {what, ": clk_degraded_o rose after the run"});
    clkm_check_registers({what, ": after the commit"});
    clkm_check_faults({what, ": after the commit"});

    // clock 1 checked again takes the committed READY
    wr(clkm_reg(CLKM_CFG0, 1), 32'h0);
    busy_committed({what, ": clock 1 off"});
    wr(clkm_reg(CLKM_CFG0, 1), clk_model.cfg_word(1));
    busy_committed({what, ": clock 1 on"});
    clk_model.state[1] = clk_model.ST_OFF;
    @(posedge clk);
    post_start_key();
    clk_model.clear_stimulus();
    clk_model.run(8_192);
    check_eq({what, ": model code of the second run"}, clk_model.result[15:8],
             MB_CODE_CLK_READY_TO);
    clkm_post_predict();
    clk_model.fault_events(tlm);
    clkm_post_wait({what, ": second run"});
    clocks(16);
    check_bank({what, ": second run"});
    clkm_check_registers({what, ": second run"});
    clkm_check_faults({what, ": second run"});
  end else begin
    check(clkm_err_falls == 1 && clkm_err_fall_ref >= eval_ref + 1 &&
              clkm_err_fall_ref <= eval_ref + 2, $sformatf(
          "%s: err_n_o fell %0d times, last at %0d cycles from the evaluation after the commit",
          what, clkm_err_falls, clkm_err_fall_ref - eval_ref));
    figure({"clk_busy_", tag, "_run_end_to_err_n_ref_cycles"}, clkm_err_fall_ref - settle);
    check(busy_degraded_rises == 1 && busy_degraded_rise_ref >= clkm_err_fall_ref,
          {what, ": clk_degraded_o not raised after the band failure"});
    check(fallback_req === 1'b0 && clkm_fb_rises == 0, {what,
                                                         ": fallback_req_o rose after the run"});
    rate = clk_model.exp[1];
    clk_model.exp[1] = int'(value[14:0]);
    clk_model.fail_clock(1, MB_CODE_CLK_BAND);
    tlm.flt_event(MB_SRC_CLK, MB_CODE_CLK_BAND, 8'd1);
    ref_clocks(24);
    clkm_check_registers({what, ": after the commit"});
    clkm_check_faults({what, ": after the commit"});
    rd(clkm_reg(CLKM_STATE0, 1), data);
    check(mb_tlm_pkg::clk_band(int'(data[31:16]), rate, clk_model.fail[1], clk_model.drift[1]) ==
              0, $sformatf("%s: STATE1.COUNT %0d after the commit", what, data[31:16]));
  end
endtask

// CASES A AND B
task automatic test_clk_busy_write();
  busy_case("held", BUSY_HELD, 0, clkm_reg(CLKM_EXPECT0, 1), BUSY_EXPECT);
  busy_case("loading", BUSY_LOADING, 0, clkm_reg(CLKM_EXPECT0, 1), BUSY_EXPECT);
endtask

// WRITE POINTS OVER THE RUN
task automatic test_clk_busy_sweep();
  logic [15:0] expect1;
  logic [15:0] timeout1;
  expect1  = clkm_reg(CLKM_EXPECT0, 1);
  timeout1 = clkm_reg(CLKM_TIMEOUT0, 1);
  busy_case("first", BUSY_FIRST, 0, expect1, BUSY_EXPECT);
  busy_case("loading6", BUSY_LOADING, 6, expect1, BUSY_EXPECT);
  busy_case("loading12", BUSY_LOADING, 12, expect1, BUSY_EXPECT);
  busy_case("clock0", BUSY_CLOCK0, 64, expect1, BUSY_EXPECT);
  busy_case("clock1", BUSY_CLOCK1, 64, expect1, BUSY_EXPECT);
  busy_case("end", BUSY_END, 0, expect1, BUSY_EXPECT);
  busy_case("done", BUSY_DONE, 0, expect1, BUSY_EXPECT);
  busy_case("timeout_loading", BUSY_LOADING, 0, timeout1, BUSY_TIMEOUT);
  busy_case("timeout_clock1", BUSY_CLOCK1, 64, timeout1, BUSY_TIMEOUT);
endtask
