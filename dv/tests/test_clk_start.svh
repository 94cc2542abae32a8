localparam int START_PHASES = 6;  // clk cycles at 96 MHz in one clk_ref cycle
localparam int START_POR_KEYS = 3;
localparam int START_WARM_KEYS = 5;
localparam int START_LONE_DELAYS = 6;
localparam logic [31:0] START_EXPECT = 32'd300;  // clock 1 counts 384, far outside its fail band
localparam int START_UP_REF = 8;  // reset release to the first word, late flops included

// start_edge(phase): the clk falling edge phase cycles after a clk_ref rising edge
task automatic start_edge(input int phase);
  @(posedge clk_ref);
  clocks(phase);
  @(negedge clk);
endtask

// start_key(rise, idle, what): STG_EN in the first transfer after the reset
// input rises, then the POST key after idle cycles with the bus free. The
// first transfer waits out the reset, so it is not held to the write timing.
task automatic start_key(input longint unsigned rise, input int idle, input string what);
  apb.check_timing = 1'b0;
  tlm.stg_en = CLKM_STG_CLK;
  @(posedge clk);
  wr(SEQ_STG_EN, {27'd0, tlm.stg_en});
  clocks(idle);
  post_start_key();
  apb.check_timing = 1'b1;
  @(negedge clk);
  note($sformatf("%s: key set up %0d cycles after the reset input rose", what,
                 key_access_cycle - 1 - rise));
endtask

// start_post_check(what): the POST of the CLK stage alone against the model
task automatic start_post_check(input string what);
  logic [31:0] data;
  clkm_model_plain();
  clk_model.run(8_192);
  check_eq({what, ": model result"}, clk_model.result[2:0], MB_ST_PASS);
  clkm_post_predict();
  clkm_post_wait(what);
  check_bank(what);
  rd(SEQ_STATUS, data);
  check_eq({what, ": seq STATUS.RECORDED"}, data[20:16], 5'b11111);
  rd(SEQ_OWNER, data);
  check_eq({what, ": seq OWNER"}, data, 32'h0);
  clkm_check_registers(what);
  clkm_check_faults(what);
endtask

// POWER-ON RESET, KEY AS EARLY AS THE BUS ALLOWS
// clk stays on the 96 MHz source, so the start can be taken before the
// monitor's handshake leaves reset.
task automatic start_power_on(input int phase, input int idle);
  string what;
  longint unsigned rise;

  what = $sformatf("power-on phase %0d idle %0d", phase, idle);
  clk_stopped = 1'b0;
  clk_mux_en  = 1'b0;
  rst_ret_n   = 1'b0;
  rst_n       = 1'b0;
  clocks(8);
  start_edge(phase);
  rst_ret_n = 1'b1;
  rst_n     = 1'b1;
  rise      = cycle;
  tlm.power_on_reset();
  clk_model.power_on_reset();
  clkm_clear_counts();

  start_key(rise, idle, what);
  start_post_check(what);
endtask

task automatic test_clk_reset_start();
  clkm_plan_sources();
  for (int phase = 0; phase < START_PHASES; phase++) begin
    for (int idle = 0; idle < START_POR_KEYS; idle++) start_power_on(phase, idle);
  end
endtask

// WARM RESET, KEY SOON AFTER IT
// start_warm_reset(phase, rise): rst_n low for 6 cycles from the clk falling
// edge phase cycles after a clk_ref rising edge, rise the cycle it rises in
task automatic start_warm_reset(input int phase, output longint unsigned rise);
  @(posedge clk_ref);
  clocks(phase);
  warm_reset(6, 0);
  rise = cycle;
  clk_model.warm_reset();
  clkm_clear_counts();
endtask

task automatic start_warm(input int phase, input int idle);
  string what;
  longint unsigned rise;

  what = $sformatf("warm phase %0d idle %0d", phase, idle);
  start_warm_reset(phase, rise);
  start_key(rise, idle, what);
  start_post_check(what);
endtask

// STATUS.LOADING from the first transfer after a warm reset until every
// register sent again has been acknowledged
task automatic start_warm_loading();
  string what;
  logic [31:0] data;
  longint unsigned rise;
  longint unsigned limit;

  what = "warm reset, STATUS.LOADING";
  start_warm_reset(0, rise);

  apb.check_timing = 1'b0;
  @(posedge clk);
  rd(CLKM_STATUS, data);
  apb.check_timing = 1'b1;
  check_eq({what, ": in the first transfer after the reset"}, data[1], 1'b1);

  limit = rise + START_PHASES * (START_UP_REF + BUSY_WORD_REF * (1 + 4 * clk_model.nclk));
  while (data[1] === 1'b1 && cycle < limit) rd(CLKM_STATUS, data);
  figure("clk_warm_loading_cycles", cycle - rise);
  check_eq({what, ": once every register can have been sent again"}, data[1], 1'b0);
endtask

task automatic test_clk_warm_start();
  clkm_reset(1'b0);
  clkm_plan_sources();
  for (int phase = 0; phase < START_PHASES; phase++) begin
    for (int idle = 0; idle < START_WARM_KEYS; idle++) start_warm(phase, idle);
  end
  start_warm_loading();
endtask

// CORE RESET WITH A START PENDING
// The top cannot reset the core alone, so the handshake reset that comes
// with it is forced as in clk_lone_reset, with a new EXPECT1 in flight. A
// word cut off in the crossing never reaches the core, which then holds the
// old value as a reset core holds the reset value. The start is taken in
// the handshake reset, and the run must use EXPECT1 all the same.
`ifndef MB_TB_GATE
task automatic start_lone_case(input int delay, inout int lost);
  string what;
  logic [31:0] data;
  int count;
  bit arrived;
  bit forced;

  what = $sformatf("lone delay %0d", delay);
  clkm_reset(1'b0);
  clkm_plan_sources();

  // Every register is sent again after the reset. The wait covers all of
  // them and the commit, so that EXPECT1 is the only word in flight below.
  ref_clocks(BUSY_WORD_REF * (1 + 4 * clk_model.nclk) + clk_model.window + 2);
  rd(CLKM_STATUS, data);
  check_eq({what, ": STATUS.LOADING after the power-on load"}, data[1], 1'b0);

  // EXPECT1 sent, and the handshake reset delay clk_ref cycles later
  clk_model.exp[1] = int'(START_EXPECT);
  @(posedge clk);
  wr(clkm_reg(CLKM_EXPECT0, 1), clk_model.expect_word(1));
  @(posedge dut.u_clk.u_regs.load_valid_o);
  arrived = 1'b0;
  forced  = 1'b0;
  fork
    begin
      ref_clocks(delay);
      #1ns;
      force dut.u_clk.rst_both_n = 1'b0;
      forced = 1'b1;
    end
    while (!forced) begin
      @(negedge clk_ref);
      if (!forced && dut.u_clk.u_core.load_valid_i === 1'b1) arrived = 1'b1;
    end
  join
  if (!arrived) lost++;
  note($sformatf("%s: EXPECT1 %s the core before the handshake reset", what,
                 arrived ? "reached" : "did not reach"));

  // the key in the handshake reset, and the start held through it
  clocks(4);
  clkm_post_start(CLKM_STG_CLK);
  busy_status(0, 1'b1, {what, ": STATUS.BUSY after the key"}, data);
  clocks(24);
  rd(CLKM_STATUS, data);
  check_eq({what, ": STATUS.BUSY before the release"}, data[0], 1'b1);
  check_eq({what, ": STATUS.LOADING before the release"}, data[1], 1'b1);
  check(post_done === 1'b0, {what, ": POST ended in the handshake reset"});
  release dut.u_clk.rst_both_n;

  // clock 1 fails its ready check on the programmed EXPECT1
  clkm_model_plain();
  count = mb_tlm_pkg::clk_expected(longint'(CLKM_PERIOD_NS[1] * 1000.0), clk_model.window);
  if (mb_tlm_pkg::clk_band(count, clk_model.exp[1], clk_model.fail[1], clk_model.drift[1]) == 2)
    clk_model.good_from[1] = mb_tlm_pkg::CLK_NEVER;
  clk_model.run(8_192);
  check_eq({what, ": model code"}, clk_model.result[15:8], MB_CODE_CLK_READY_TO);
  clkm_post_predict();
  clk_model.fault_events(tlm);
  clkm_post_wait(what);
  clocks(16);
  check_bank(what);
  clkm_check_registers(what);
  clkm_check_faults(what);
endtask
`endif

task automatic test_clk_lone_reset_start();
`ifdef MB_TB_GATE
  $fatal(1, "clk_lone_reset_start forces a reset inside the RTL and does not run on a netlist");
`else
  int lost;
  lost = 0;
  for (int delay = 0; delay < START_LONE_DELAYS; delay++) start_lone_case(delay, lost);
  figure("clk_lone_start_words_lost", lost);
  check(lost != 0, "no handshake reset cut EXPECT1 off in the crossing");
`endif
endtask
