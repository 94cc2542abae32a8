// FAULT SOURCES PROVOKED AT THE PORTS
localparam int SRC_MIN_ACT = 16;
localparam logic [31:0] SRC_IMG_BASE = 32'h0000_1000;
localparam logic [31:0] SRC_IMG_ZERO_CRC = 32'h2144_DF1C;  // zlib.crc32 of four zero bytes
localparam int SRC_MEM = 1;
localparam int SRC_RAIL = 0;
localparam int SRC_CLOCK = 1;

longint unsigned src_event_cycle;
int unsigned src_falls_before;

// src_arm(source): FIRST emptied and only this source's interrupt enabled
task automatic src_arm(input int source);
  flt_first_empty();
  wr(FLT_IRQ_EN, 32'h1 << source);
  src_falls_before = err_falls;
endtask

// src_wait(what, source, limit): polls the status bit of the source
task automatic src_wait(input string what, input int source, input int unsigned limit);
  logic [31:0] data;
  int unsigned waited;
  waited = 0;
  do begin
    rd(FLT_STATUS, data);
    waited += 3;
  end while (data[source] !== 1'b1 && waited < limit);
  check(data[source] === 1'b1, $sformatf("%s: source %0d not raised after %0d cycles", what,
                                         source, waited));
endtask

// src_check(what, source, code, item, events): the model takes the events,
// then status, first fault, counts, err_n_o and irq_o are compared
task automatic src_check(input string what, input int source, input logic [7:0] code,
                         input logic [7:0] item, input int unsigned events = 1);
  logic [31:0] data;
  for (int i = 0; i < events; i++) tlm.flt_event(source, code, item);
  clocks(4);
  check_flt(what);
  rd(FLT_FIRST_TIME, data);
  src_event_cycle = flt_cycle(data);
  if (MB_SRC_FATAL[source]) begin
    figure({what, "_err_n_after_event"}, longint'(err_fall_cycle) - longint'(src_event_cycle));
    check(err_falls > src_falls_before && err_fall_cycle <= src_event_cycle + 4, $sformatf(
          "%s: err_n_o fell %0d cycles after the fatal event", what,
          $signed(err_fall_cycle - src_event_cycle)));
  end else begin
    check(err_falls == src_falls_before, $sformatf("%s: err_n_o fell for a non-fatal source",
                                                  what));
  end
  check(irq === 1'b1, $sformatf("%s: irq_o low with the source enabled", what));
endtask

// src_clear(what, source): W1C once the cause has gone, then err_n_o and irq_o
task automatic src_clear(input string what, input int source);
  int unsigned rises_before;
  int unsigned waited;
  rises_before = err_rises;
  wr(FLT_STATUS, 32'h1 << source);
  tlm.flt_clear(16'h1 << source);
  clocks(2);
  rd_check(FLT_STATUS, tlm.flt_status, 32'h0000_FFFF, {what, ": status after the clear"});
  check(irq === 1'b0, $sformatf("%s: irq_o high after the clear", what));
  if (MB_SRC_FATAL[source] && !tlm.err_asserted()) begin
    waited = 0;
    while (err_rises == rises_before && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    check(err_rises != rises_before, $sformatf("%s: err_n_o still low 64 cycles after the clear",
                                               what));
  end
  check_flt({what, " cleared"});
endtask

// src_clear_refused(what, source): the cause is still high, so the bit stays
task automatic src_clear_refused(input string what, input int source);
  wr(FLT_STATUS, 32'h1 << source);
  clocks(2);
  rd_check(FLT_STATUS, 32'h1 << source, 32'h1 << source, {what, ": status kept by its cause"});
  rd_check(FLT_CAUSE, 32'h1 << source, 32'h1 << source, {what, ": cause"});
  check(irq === 1'b1, $sformatf("%s: irq_o low with the cause still high", what));
endtask

// src_post(stages): keyed POST of the given stages, to its end
task automatic src_post(input string what, input logic [4:0] stages, input int unsigned limit);
  bit done;
  wr(SEQ_STG_EN, {27'd0, stages});
  wr(REG_STATUS, 32'h0000_00FF);
  post_start_key();
  wait_post_done(limit, done);
  check(done, $sformatf("%s: POST did not finish", what));
endtask

// src_key(target, mode): a software run key with the window 0 events cleared
task automatic src_key(input logic [3:0] target, input logic [5:0] mode = '0);
  wr(REG_STATUS, 32'h0000_00FF);
  run_key(target, MB_KEY_START, mode);
endtask

// src_sw_wait(what, status_reg, done_bit, limit): polls an engine status bit
task automatic src_sw_wait(input string what, input logic [15:0] addr, input int done_bit,
                           input int unsigned limit);
  logic [31:0] data;
  int unsigned waited;
  clocks(4);
  waited = 4;
  do begin
    rd(addr, data);
    waited += 3;
  end while (data[done_bit] !== 1'b1 && waited < limit);
  check(data[done_bit] === 1'b1, $sformatf("%s: run not done after %0d cycles", what, waited));
endtask

// SOURCES WITHOUT AN ENGINE RUN, AND THE QUICK ENGINE RESULTS
task automatic test_flt_sources();
  logic err;

  power_on_reset();
  engines_setup();
  wr(FLT_MIN_ACT, SRC_MIN_ACT);
  wr(16'hA000, 32'h0);  // the March's own sources, so repair is off
  ahb.fill(32'h0);

  // ACCESS: an unprivileged write, item the window
  src_arm(MB_SRC_ACCESS);
  apb.write_err(16'h3008, 32'h1, PROT_USER, err);
  check(err === 1'b1, "unprivileged write without PSLVERR");
  src_check("access", MB_SRC_ACCESS, MB_CODE_ACCESS, 8'(MB_WIN_SUP));
  rd_check(REG_STATUS, 32'h1 << ST_ACCESS_ERR, 32'h0000_00FF, "access: window 0 events");
  src_clear("access", MB_SRC_ACCESS);
  wr(REG_STATUS, 32'h1 << ST_ACCESS_ERR);

  // BUSY: a second IMG key while a long software IMG run holds the reader
  src_arm(MB_SRC_BUSY);
  wr(IMG_BASE_REG, SRC_IMG_BASE);
  wr(IMG_LEN_REG, IMG_LONG);
  run_key(MB_TGT_IMG);
  clocks(20);
  src_key(MB_TGT_IMG);
  src_wait("busy", MB_SRC_BUSY, 30);
  src_check("busy", MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_IMG));
  run_key(MB_TGT_IMG, KEY_STOP);
  src_sw_wait("busy: stopped IMG run", IMG_STATUS_REG, 1, 200);
  rd_check(REG_STATUS, 32'h0000_004C, 32'h0000_00FF, "busy: window 0 events");
  src_clear("busy", MB_SRC_BUSY);

  // IMG_CFG: a length below eight bytes
  src_arm(MB_SRC_IMG_CFG);
  wr(IMG_LEN_REG, 32'd4);
  src_key(MB_TGT_IMG);
  src_sw_wait("img_cfg", IMG_STATUS_REG, 1, 60);
  src_check("img_cfg", MB_SRC_IMG_CFG, MB_CODE_IMG_CFG, 8'd0);
  src_clear("img_cfg", MB_SRC_IMG_CFG);

  // IMG: a trailer that does not match, then an ERROR response with no retry
  src_arm(MB_SRC_IMG);
  ahb.poke(SRC_IMG_BASE, 32'h0);
  ahb.poke(SRC_IMG_BASE + 32'd4, ~SRC_IMG_ZERO_CRC);
  wr(IMG_LEN_REG, 32'd8);
  src_key(MB_TGT_IMG);
  src_sw_wait("img_crc", IMG_STATUS_REG, 1, 60);
  rd_check(IMG_CRC_REG, SRC_IMG_ZERO_CRC, '1, "img_crc: IMG_CRC");
  rd_check(REG_STATUS, 32'h0000_000C, 32'h0000_00FF, "img_crc: window 0 events");
  src_check("img_crc", MB_SRC_IMG, MB_CODE_IMG_CRC, 8'd0);
  src_clear("img_crc", MB_SRC_IMG);

  src_arm(MB_SRC_IMG);
  ahb.poke(SRC_IMG_BASE + 32'd4, SRC_IMG_ZERO_CRC);
  wr(IMG_RETRY_REG, 32'd0);
  ahb.set_error(SRC_IMG_BASE, 1);
  src_key(MB_TGT_IMG);
  src_sw_wait("img_bus", IMG_STATUS_REG, 1, 60);
  src_check("img_bus", MB_SRC_IMG, MB_CODE_IMG_BUS, 8'd0);
  src_clear("img_bus", MB_SRC_IMG);
  wr(IMG_RETRY_REG, 32'd2);

  // WDOG: the IMG stage alone with a watchdog shorter than the image
  src_arm(MB_SRC_WDOG);
  wr(IMG_LEN_REG, IMG_LONG);
  wr(SEQ_WDOG0 + 16'(4 * MB_STG_IMG), 32'd100);
  src_post("wdog", 5'b10000, 2_000);
  src_check("wdog", MB_SRC_WDOG, MB_CODE_WDOG, 8'(MB_STG_IMG));
  rd_check(REG_STATUS, 32'h0000_0003, 32'h0000_00FF, "wdog: window 0 events");
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_IMG), {8'd0, 8'(MB_STG_IMG), MB_CODE_WDOG, MB_UNIT_SEQ,
           1'b0, MB_ST_FAIL}, '1, "wdog: IMG record");
  src_clear("wdog", MB_SRC_WDOG);
  wr(SEQ_WDOG0 + 16'(4 * MB_STG_IMG), 32'd1_048_576);

  // SUP_CFG: a SUP stage with an order of no entry
  src_arm(MB_SRC_SUP_CFG);
  wr(SUP_ORDER_REG, 32'h0000_0000);
  src_post("sup_cfg", 5'b00001, 200);
  src_check("sup_cfg", MB_SRC_SUP_CFG, MB_CODE_SUP_CFG, 8'hFF);
  src_clear("sup_cfg", MB_SRC_SUP_CFG);

  // MEM_CFG: an element of no operation, then a memory heavier than the budget
  src_arm(MB_SRC_MEM_CFG);
  wr(COV_MB_UCODE, 32'h0000_0000);
  wr(COV_MB_CTRL, 32'h0000_0001);
  src_key(MB_TGT_MBIST);
  src_wait("mem_cfg", MB_SRC_MEM_CFG, 60);
  src_check("mem_cfg", MB_SRC_MEM_CFG, MB_CODE_MEM_CFG, 8'hFF);
  src_clear("mem_cfg", MB_SRC_MEM_CFG);
  wr(COV_MB_CTRL, 32'h0000_0050);

  src_arm(MB_SRC_MEM_CFG);
  wr(COV_MB_MEM_EN, 32'h1 << 2);
  wr(COV_MB_WEIGHT0, 32'h1111_1911 & ((MB_NMEM >= 8) ? 32'hFFFF_FFFF : 32'h0000_FFFF));
  src_key(MB_TGT_MBIST);
  src_wait("mem_budget", MB_SRC_MEM_CFG, 200);
  src_check("mem_budget", MB_SRC_MEM_CFG, MB_CODE_MEM_BUDGET, 8'd2);
  src_sw_wait("mem_budget", REG_STATUS, ST_SW_DONE, 200);
  rd_check(COV_MB_RESULT, {9'd0, MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_BUDGET, 8'd2}, '1,
           "mem_budget: RESULT");
  src_clear("mem_budget", MB_SRC_MEM_CFG);

  // LOGIC_CFG: no domain, then a zero seed in the first segment of the run
  src_arm(MB_SRC_LOGIC_CFG);
  wr(LBT_RUN_CFG, 32'h0);
  src_key(MB_TGT_LBIST);
  src_wait("logic_cfg_dom", MB_SRC_LOGIC_CFG, 60);
  src_check("logic_cfg_dom", MB_SRC_LOGIC_CFG, MB_CODE_LB_CFG_DOM, 8'd0);
  src_clear("logic_cfg_dom", MB_SRC_LOGIC_CFG);

  src_arm(MB_SRC_LOGIC_CFG);
  wr(LBT_RUN_CFG, 32'(1 << (MB_NDOM - 1)));
  wr(LBT_SEED + 16'(4 * (MB_NDOM - 1)), 32'h0);
  src_key(MB_TGT_LBIST);
  src_wait("logic_cfg_seed", MB_SRC_LOGIC_CFG, 60);
  src_check("logic_cfg_seed", MB_SRC_LOGIC_CFG, MB_CODE_LB_CFG_SEED, 8'(MB_NDOM - 1));
  src_clear("logic_cfg_seed", MB_SRC_LOGIC_CFG);
  wr(LBT_SEED + 16'(4 * (MB_NDOM - 1)), 32'h1234_5679);
  check(iso_req === '0, "isolation requested by runs refused at start");

  // LOGIC_CFG: a diagnostic run without an interval limit, run mode 3, and
  // a continue on a lane that software never used
  src_arm(MB_SRC_LOGIC_CFG);
  wr(LBT_RUN_CFG, 32'h1);
  src_key(MB_TGT_LBIST, LBT_DIAG);
  src_wait("logic_cfg_diag", MB_SRC_LOGIC_CFG, 60);
  src_check("logic_cfg_diag", MB_SRC_LOGIC_CFG, MB_CODE_LB_CFG_DIAG, 8'd0);
  src_clear("logic_cfg_diag", MB_SRC_LOGIC_CFG);

  src_arm(MB_SRC_LOGIC_CFG);
  src_key(MB_TGT_LBIST, 6'b000011);
  src_wait("logic_cfg_mode", MB_SRC_LOGIC_CFG, 60);
  src_check("logic_cfg_mode", MB_SRC_LOGIC_CFG, MB_CODE_LB_CFG, 8'd0);
  src_clear("logic_cfg_mode", MB_SRC_LOGIC_CFG);

  src_arm(MB_SRC_LOGIC_CFG);
  src_key(MB_TGT_LBIST, LBT_CONTINUE);
  src_wait("logic_cfg_owner", MB_SRC_LOGIC_CFG, 60);
  src_check("logic_cfg_owner", MB_SRC_LOGIC_CFG, MB_CODE_LB_CFG_OWNER, 8'd0);
  src_clear("logic_cfg_owner", MB_SRC_LOGIC_CFG);
  check(iso_req === '0, "isolation requested by runs refused at start");

  // SELFCHK: the compare self-check with fault insertion
  src_arm(MB_SRC_SELFCHK);
  wr(LBT_RUN_CFG, 32'h1);
  wr(REG_STATUS, 32'h0000_00FF);
  wr(REG_SELFCHK, {27'd0, 1'b1, MB_KEY_START});
  src_wait("selfchk", MB_SRC_SELFCHK, 100);
  src_check("selfchk", MB_SRC_SELFCHK, MB_CODE_SELFCHK, 8'd0);
  rd_check(REG_STATUS, 32'h0000_0030, 32'h0000_00FF, "selfchk: window 0 events");
  src_clear("selfchk", MB_SRC_SELFCHK);

  // LOGIC: an isolation that is never acknowledged
  src_arm(MB_SRC_LOGIC);
  wr(LBT_ISO_TIMEOUT, 32'd40);
  lbt_ack_never[0] = 1'b1;
  lbt_reset_excuse[0] = 1'b1;
  src_key(MB_TGT_LBIST);
  src_wait("logic_iso", MB_SRC_LOGIC, 200);
  src_check("logic_iso", MB_SRC_LOGIC, MB_CODE_LB_ISO_TO, 8'd0);
  src_sw_wait("logic_iso", REG_STATUS, ST_SW_DONE, 200);
  src_clear("logic_iso", MB_SRC_LOGIC);
  lbt_reset_excuse[0] = 1'b0;
  lbt_ack_never[0] = 1'b0;
  wr(REG_STATUS, 32'h0000_00FF);

  // LOGIC: the run time-out, and a diagnostic compare against a zero golden
  src_arm(MB_SRC_LOGIC);
  wr(LBT_ISO_TIMEOUT, 32'h100);
  wr(LBT_TIMEOUT, 32'd60);
  src_key(MB_TGT_LBIST);
  src_wait("logic_timeout", MB_SRC_LOGIC, 300);
  src_check("logic_timeout", MB_SRC_LOGIC, MB_CODE_LB_TIMEOUT, 8'd0);
  src_sw_wait("logic_timeout", REG_STATUS, ST_SW_DONE, 200);
  src_clear("logic_timeout", MB_SRC_LOGIC);
  wr(REG_STATUS, 32'h0000_00FF);

  src_arm(MB_SRC_LOGIC);
  wr(LBT_TIMEOUT, 32'h0);
  wr(LBT_CHAIN_LEN, 32'(CHAIN_LEN - 1));
  wr(LBT_RECORD, 32'h0009_0004);
  wr(LBT_RUN_CFG, 32'h0000_0011);
  lbt_wr64(LBT_GOLDEN, 64'h0);
  src_key(MB_TGT_LBIST, LBT_DIAG);
  src_wait("logic_misr", MB_SRC_LOGIC, 20_000);
  src_check("logic_misr", MB_SRC_LOGIC, MB_CODE_LB_MISR, 8'h00);
  src_sw_wait("logic_misr", REG_STATUS, ST_SW_DONE, 200);
  src_clear("logic_misr", MB_SRC_LOGIC);
  wr(REG_STATUS, 32'h0000_00FF);

  check_eq("iso_req_o at the end", iso_req, '0);
  check_eq("clamp_o at the end", clamp, '0);

  // the counts clear only on a privileged write of CNT_CLR
  apb.write_err(FLT_CTRL, 32'h1, PROT_USER, err);
  check(err === 1'b1, "unprivileged CNT_CLR without PSLVERR");
  tlm.flt_event(MB_SRC_ACCESS, MB_CODE_ACCESS, 8'(MB_WIN_FLT));
  wr(FLT_CTRL, 32'h0);
  check_flt("counts kept");
  wr(FLT_CTRL, 32'h1);
  foreach (tlm.flt_count[i]) tlm.flt_count[i] = 0;
  check_flt("counts cleared");
endtask

// SOURCES OF THE LONGER ENGINE RUNS
task automatic test_flt_sources_engines();
  power_on_reset();
  engines_setup();
  wr(FLT_MIN_ACT, SRC_MIN_ACT);
  wr(16'hA000, 32'h0);  // the March's own sources, so repair is off
  if (mem_model == null) mem_model = new(BUILD);
  mem_model.config_defaults();
  mem_clear_faults();

  // CLK_CFG: a window shorter than 16 reference cycles
  src_arm(MB_SRC_CLK_CFG);
  wr(CLKM_CTRL, 32'h0020_0008);
  src_post("clk_cfg", 5'b00010, 20_000);
  src_check("clk_cfg", MB_SRC_CLK_CFG, MB_CODE_CLK_CFG, 8'hFF);
  src_clear("clk_cfg", MB_SRC_CLK_CFG);
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_CLK), {8'd0, 8'hFF, MB_CODE_CLK_CFG, MB_UNIT_CLK, 1'b0,
           MB_ST_FAIL}, '1, "clk_cfg: CLK record");
  wr(CLKM_CTRL, 32'h0020_0080);

  // CLK: clock 1 alone beside clock 0, expected far from its 50 MHz, so
  // its ready check times out; the stage is DEGRADED and the error comes
  // from both the collector and the reference-domain flop
  src_arm(MB_SRC_CLK);
  for (int k = 2; k < MB_NCLK; k++) wr(clkm_reg(CLKM_CFG0, k), 32'h0);
  wr(clkm_reg(CLKM_CFG0, SRC_CLOCK), 32'h1);
  wr(clkm_reg(CLKM_EXPECT0, SRC_CLOCK), 32'd1000);
  wr(clkm_reg(CLKM_TIMEOUT0, SRC_CLOCK), 32'd300);
  check(clk_degraded === 1'b0, "clk_degraded_o high before a clock failure");
  src_post("clk", 5'b00010, 40_000);
  src_check("clk", MB_SRC_CLK, MB_CODE_CLK_READY_TO, 8'(SRC_CLOCK));
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_CLK), {8'd0, 8'(SRC_CLOCK), MB_CODE_CLK_READY_TO,
           MB_UNIT_CLK, 1'b0, MB_ST_DEGRADED}, '1, "clk: CLK record");
  check(post_pass === 1'b1, "clk: post_pass_o low with CLK DEGRADED");
  check(clk_degraded === 1'b1, "clk: clk_degraded_o low after a clock failure");
  rd_check(REG_STATUS, 32'h1 << 19, 32'h1 << 19, "clk: STATUS.CLK_DEGRADED");
  rd_check(SEQ_STATUS, 32'h1 << 3, 32'h1 << 3, "clk: seq STATUS.DEGRADED");
  src_clear_refused("clk: clock in FAIL", MB_SRC_CLK);

  // the clock is switched off, then the clear releases both error flops
  wr(clkm_reg(CLKM_CFG0, SRC_CLOCK), 32'h0);
  clocks(3_000);
  rd_check(clkm_reg(CLKM_STATE0, SRC_CLOCK), 32'h0, 32'h0000_0007, "clk: clock 1 OFF");
  src_clear("clk", MB_SRC_CLK);
  check(clk_degraded === 1'b1, "clk: clk_degraded_o cleared without a warm reset");

  // CLK_DRIFT: clock 1 passes ten counts off its expected value
  src_arm(MB_SRC_CLK_DRIFT);
  wr(clkm_reg(CLKM_CFG0, SRC_CLOCK), 32'h1);
  wr(clkm_reg(CLKM_EXPECT0, SRC_CLOCK), 32'd410);
  src_post("clk_drift", 5'b00010, 40_000);
  src_wait("clk_drift", MB_SRC_CLK_DRIFT, 3_000);
  src_check("clk_drift", MB_SRC_CLK_DRIFT, MB_CODE_CLK_DRIFT, 8'(SRC_CLOCK));
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_CLK), {8'd0, 8'd0, MB_CODE_NONE, MB_UNIT_CLK, 1'b0,
           MB_ST_PASS}, '1, "clk_drift: CLK record");
  src_clear_refused("clk_drift: clock still drifting", MB_SRC_CLK_DRIFT);
  wr(FLT_IRQ_EN, 32'h0);

  // CLK in monitoring: the drifting clock stops (loss), then a restarted
  // clock that passed slows to half its rate (band)
  src_arm(MB_SRC_CLK);
  clkm_stop(SRC_CLOCK);
  src_wait("clk_loss", MB_SRC_CLK, 2_000);
  src_check("clk_loss", MB_SRC_CLK, MB_CODE_CLK_LOSS, 8'(SRC_CLOCK));
  wr(clkm_reg(CLKM_CFG0, SRC_CLOCK), 32'h0);
  clocks(3_000);
  src_clear("clk_loss", MB_SRC_CLK);

  src_arm(MB_SRC_CLK);
  clkm_source(SRC_CLOCK, 20.0);
  wr(clkm_reg(CLKM_CFG0, SRC_CLOCK), 32'h1);
  wr(clkm_reg(CLKM_EXPECT0, SRC_CLOCK), 32'd400);
  src_post("clk_band", 5'b00010, 40_000);
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_CLK), {8'd0, 8'd0, MB_CODE_NONE, MB_UNIT_CLK, 1'b0,
           MB_ST_PASS}, '1, "clk_band: CLK record");
  mclk_command(SRC_CLOCK, MCLK_PERIOD, 40.0);
  src_wait("clk_band", MB_SRC_CLK, 3_000);
  src_check("clk_band", MB_SRC_CLK, MB_CODE_CLK_BAND, 8'(SRC_CLOCK));
  wr(clkm_reg(CLKM_CFG0, SRC_CLOCK), 32'h0);
  clocks(3_000);
  src_clear("clk_band", MB_SRC_CLK);

  // CLK: a PLL clock whose lock never comes
  src_arm(MB_SRC_CLK);
  clkm_source(SRC_CLOCK, 20.0, 0.0, CLKM_NEVER_NS);
  wr(clkm_reg(CLKM_CFG0, SRC_CLOCK), 32'h3);
  wr(clkm_reg(CLKM_TIMEOUT0, SRC_CLOCK), {16'd100, 16'd300});
  src_post("clk_lock", 5'b00010, 40_000);
  src_check("clk_lock", MB_SRC_CLK, MB_CODE_CLK_LOCK_TO, 8'(SRC_CLOCK));
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_CLK), {8'd0, 8'(SRC_CLOCK), MB_CODE_CLK_LOCK_TO,
           MB_UNIT_CLK, 1'b0, MB_ST_DEGRADED}, '1, "clk_lock: CLK record");
  wr(clkm_reg(CLKM_CFG0, SRC_CLOCK), 32'h0);
  clocks(3_000);
  src_clear("clk_lock", MB_SRC_CLK);
  clkm_source(SRC_CLOCK, 20.0);

  // MEM: one cell stuck at one fails the three r0 reads of March C-
  src_arm(MB_SRC_MEM);
  mem_stuck(SRC_MEM, 5, 7, 1'b1);
  wr(COV_MB_MEM_EN, 32'h1 << SRC_MEM);
  src_key(MB_TGT_MBIST);
  src_sw_wait("mem", REG_STATUS, ST_SW_DONE, 60_000);
  rd_check(COV_MB_RESULT, {9'd0, MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_FAIL, 8'(SRC_MEM)}, '1,
           "mem: RESULT");
  rd_check(COV_MB_LOG_STAT, 32'd3, '1, "mem: LOG_STAT");
  src_check("mem", MB_SRC_MEM, MB_CODE_MEM_FAIL, 8'(SRC_MEM), 3);
  src_clear("mem", MB_SRC_MEM);
  mem_clear_faults();

  // SUP: a dead channel, then rail 0 low, then high. The first failure's
  // cause holds the status bit, so the later two only count and load FIRST.
  wr(SUP_ORDER_REG, {4'd0, 4'd1, 24'(SRC_RAIL)});
  wr(SUP_CTRL_REG, 32'h0);
  adc.dead[SRC_RAIL] = 1'b1;
  src_arm(MB_SRC_SUP);
  src_post("sup_adc_to", 5'b00001, 20_000);
  src_check("sup_adc_to", MB_SRC_SUP, MB_CODE_SUP_ADC_TO, 8'(SRC_RAIL));
  src_clear_refused("sup_adc_to", MB_SRC_SUP);
  adc.dead[SRC_RAIL] = 1'b0;

  src_arm(MB_SRC_SUP);
  adc.set_rail(SRC_RAIL, 32'h800 - 200);
  src_post("sup_low", 5'b00001, 20_000);
  tlm.flt_event(MB_SRC_SUP, MB_CODE_SUP_LOW, 8'(SRC_RAIL));
  check_flt("sup_low");
  src_clear_refused("sup_low", MB_SRC_SUP);

  src_arm(MB_SRC_SUP);
  adc.set_rail(SRC_RAIL, 32'h800 + 200);
  src_post("sup_high", 5'b00001, 20_000);
  tlm.flt_event(MB_SRC_SUP, MB_CODE_SUP_HIGH, 8'(SRC_RAIL));
  check_flt("sup_high");
  src_clear_refused("sup_high", MB_SRC_SUP);

  adc.set_rail(SRC_RAIL, 32'h800);
  src_post("sup_good", 5'b00001, 20_000);
  check(post_pass === 1'b1, "sup_good: POST failed with the rail back in its window");
  rd_check(FLT_CAUSE, 32'h0, 32'h1 << MB_SRC_SUP, "sup_good: supply cause");
  src_clear("sup", MB_SRC_SUP);
endtask

// RTS_PERIOD: one memory item that no window serves misses its period
task automatic test_flt_sources_rts();
  logic [31:0] data;

  power_on_reset();
  engines_setup();
  wr(FLT_MIN_ACT, SRC_MIN_ACT);
  if (MB_HAS_RTS == 0) begin
    note("no scheduler in this build");
    rd(REG_ID, data);
    check_eq("ID.BUILD", data[7:0], 8'(BUILD));
    return;
  end

  src_arm(MB_SRC_RTS_PERIOD);
  wr(SCHED_ITEM_EN, 32'h1 << 16);
  wr(SCHED_PRESCALE, 32'd199);
  wr(SCHED_PERIOD, 32'd2);
  run_key(MB_TGT_SCHED);
  clocks(100);
  rd_check(REG_STATUS, 32'h1 << 18, 32'h1 << 18, "rts: STATUS.SCHED_ON");

  // software starts and the self-check are refused while the scheduler runs
  wr(FLT_IRQ_EN, 32'h1 << MB_SRC_RTS_PERIOD | 32'h1 << MB_SRC_BUSY);
  run_key(MB_TGT_LBIST);
  clocks(4);
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_LBIST));
  wr(REG_SELFCHK, {28'd0, MB_KEY_START});
  clocks(4);
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'h0F);
  check_flt("rts: refused starts");
  flt_first_empty();
  src_clear("rts: refused starts", MB_SRC_BUSY);
  wr(FLT_IRQ_EN, 32'h1 << MB_SRC_RTS_PERIOD);

  // one miss two ticks after the enable, and the stop well before the next
  src_wait("rts_period", MB_SRC_RTS_PERIOD, 300);
  run_key(MB_TGT_SCHED, KEY_STOP);
  src_check("rts_period", MB_SRC_RTS_PERIOD, MB_CODE_RTS_PERIOD, 8'd16);
  rd_check(SCHED_LATE, 32'h1 << 16, '1, "rts_period: LATE");
  src_clear_refused("rts_period: item still late", MB_SRC_RTS_PERIOD);

  // a disabled item has LATE held at zero, which lets the clear through
  wr(SCHED_ITEM_EN, 32'h0);
  clocks(4);
  rd_check(SCHED_LATE, 32'h0, '1, "rts_period: LATE of the disabled item");
  src_clear("rts_period", MB_SRC_RTS_PERIOD);
endtask

// NO HANG FROM THE ISOLATION PORTS
// The responder acknowledges every request 12 cycles after it rises, even a
// withdrawn one, and holds the acknowledge for 3,000 cycles after the
// request falls. A stop anywhere around the acknowledge must end the run
// within the release bound, with no watchdog event.
localparam int ISO_PORT_ACK_LATE = 12;
localparam int ISO_PORT_ACK_HOLD = 3_000;
localparam int ISO_PORT_RELEASE = 64;

task automatic test_flt_iso_no_hang();
  logic [31:0] data;
  longint unsigned stop_cycle;
  longint unsigned worst;
  bit held;

  power_on_reset();
  engines_setup();
  wr(FLT_MIN_ACT, SRC_MIN_ACT);
  wr(LBT_ISO_TIMEOUT, 32'h0000_FFFF);
  wr(LBT_RUN_CFG, 32'h1);
  g_dom[0].iso.set_delay(ISO_PORT_ACK_HOLD);
  iso_ack_late[0] = ISO_PORT_ACK_LATE;

  worst = 0;
  held = 1'b0;
  for (int offset = ISO_PORT_ACK_LATE - 6; offset < ISO_PORT_ACK_LATE + 6; offset++) begin
    src_arm(MB_SRC_WDOG);
    wr(REG_STATUS, 32'h0000_00FF);
    src_key(MB_TGT_LBIST);
    while (iso_req[0] !== 1'b1) @(posedge clk);
    clocks(offset);
    run_key(MB_TGT_LBIST, KEY_STOP);
    stop_cycle = cycle;

    // run ends within the bound
    do rd(REG_STATUS, data);
    while (data[ST_SW_DONE] !== 1'b1 && cycle < stop_cycle + ISO_PORT_RELEASE + 16);
    check(data[ST_SW_DONE] === 1'b1, $sformatf(
          "stop %0d cycles after the request: run not done after %0d cycles", offset,
          cycle - stop_cycle));
    if (cycle - stop_cycle > worst) worst = cycle - stop_cycle;
    rd_check(SEQ_OWNER, 32'h0, 32'h3 << (2 * MB_ENG_LBIST), $sformatf(
             "stop %0d cycles after the request: owner released", offset));
    if (iso_ack[0] === 1'b1 && iso_req[0] === 1'b0) held = 1'b1;

    // no hang past the abort limit
    clocks(mb_tlm_pkg::ABORT_TIMEOUT + 60);
    rd(FLT_STATUS, data);
    check(data[MB_SRC_WDOG] === 1'b0, $sformatf(
          "stop %0d cycles after the request: watchdog event", offset));
    while (iso_ack[0] !== 1'b0 || iso_req[0] !== 1'b0) @(posedge clk);
    clocks(4);
  end
  figure("iso_port_stop_to_done_worst", worst);
  check(held, "no stop left the acknowledge high over a withdrawn request");
  check(worst <= ISO_PORT_RELEASE, $sformatf("stop to done %0d cycles", worst));

  // the engine runs again
  iso_ack_late[0] = 0;
  g_dom[0].iso.set_delay(2);
  wr(REG_STATUS, 32'h0000_00FF);
  wr(REG_SELFCHK, {28'd0, MB_KEY_START});
  src_sw_wait("self-check afterwards", REG_STATUS, ST_CHK_DONE, 200);
  rd_check(REG_STATUS, 32'h1 << ST_CHK_DONE, 32'h0000_00FF, "self-check afterwards");
endtask
