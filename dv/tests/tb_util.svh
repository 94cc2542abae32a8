// REGISTER MAP
localparam logic [15:0] REG_ID = 16'h0000;
localparam logic [15:0] REG_RUN_CTRL = 16'h0004;
localparam logic [15:0] REG_SELFCHK = 16'h0008;
localparam logic [15:0] REG_STATUS = 16'h000C;
localparam logic [15:0] REG_IRQ_EN = 16'h0010;
localparam logic [15:0] REG_RUN = 16'h0100;
localparam logic [15:0] REG_BANK_CLR = 16'h0104;
localparam logic [15:0] REG_FIRST = 16'h0108;
localparam logic [15:0] REG_ABORT = 16'h010C;
localparam logic [15:0] REG_PEND = 16'h0110;
localparam logic [15:0] REG_STAGE0 = 16'h0120;
localparam logic [15:0] REG_PREV_RUN = 16'h0140;
localparam logic [15:0] REG_PREV_STAGE0 = 16'h0160;

localparam logic [15:0] SEQ_STG_EN = 16'h1000;
localparam logic [15:0] SEQ_STG_PARENT = 16'h1004;
localparam logic [15:0] SEQ_WDOG0 = 16'h1010;
localparam logic [15:0] SEQ_STATUS = 16'h1030;
localparam logic [15:0] SEQ_OWNER = 16'h1034;

localparam logic [15:0] FLT_STATUS = 16'h2000;
localparam logic [15:0] FLT_CAUSE = 16'h2004;
localparam logic [15:0] FLT_IRQ_EN = 16'h2008;
localparam logic [15:0] FLT_CTRL = 16'h200C;
localparam logic [15:0] FLT_MIN_ACT = 16'h2010;
localparam logic [15:0] FLT_ERR = 16'h2014;
localparam logic [15:0] FLT_FIRST = 16'h2020;
localparam logic [15:0] FLT_FIRST_TIME = 16'h2024;
localparam logic [15:0] FLT_COUNT0 = 16'h2040;

localparam logic [31:0] ID_VALUE_HIGH = 32'h4D42_0100;  // MAGIC and REV
localparam logic [2:0] PROT_PRIV = 3'b001;
localparam logic [2:0] PROT_USER = 3'b000;
localparam logic [3:0] KEY_STOP = 4'h5;

// reg STATUS bits
localparam int ST_POST_DONE = 0;
localparam int ST_POST_FAIL = 1;
localparam int ST_SW_DONE = 2;
localparam int ST_SW_FAIL = 3;
localparam int ST_BUSY_REFUSED = 6;
localparam int ST_ACCESS_ERR = 7;
localparam int ST_CHK_DONE = 4;
localparam int ST_POST_BUSY = 16;
localparam int ST_SW_BUSY = 17;
localparam int ST_SCHED_ON = 18;

// seq STATUS fields
localparam int SEQ_ST_ACTIVE = 0;
localparam int SEQ_ST_DONE = 1;
localparam int SEQ_ST_PASS = 2;

// RESULTS
int seed;
int unsigned tb_errors;
int unsigned tb_checks;

task automatic fail(input string msg);
  tb_errors++;
  tb_print_pkg::tb_print::error(cycle, msg);
endtask

task automatic check(input bit ok, input string msg);
  tb_checks++;
  if (!ok) begin
    tb_errors++;
    tb_print_pkg::tb_print::error(cycle, msg);
  end
endtask

task automatic check_eq(input string what, input logic [31:0] got, input logic [31:0] expected);
  tb_checks++;
  if (got !== expected) begin
    tb_errors++;
    tb_print_pkg::tb_print::mismatch(cycle, what, got, expected);
  end
endtask

task automatic note(input string msg);
  tb_print_pkg::tb_print::note(cycle, msg);
endtask

// figure(name, value): a measured figure, one line each, for the report
task automatic figure(input string name, input longint value);
  tb_print_pkg::tb_print::figure(name, value);
endtask

task automatic clocks(input int unsigned n);
  repeat (n) @(posedge clk);
endtask

// ERROR OUTPUT MONITOR
longint unsigned err_fall_cycle;  // first cycle with err_n_o low
longint unsigned err_rise_cycle;  // first cycle with err_n_o high
int unsigned err_falls;
int unsigned err_rises;
logic err_n_seen;

always @(posedge clk) begin
  if (err_n_seen === 1'b1 && err_n === 1'b0) begin
    err_fall_cycle <= cycle;
    err_falls <= err_falls + 1;
  end
  if (err_n_seen === 1'b0 && err_n === 1'b1) begin
    err_rise_cycle <= cycle;
    err_rises <= err_rises + 1;
  end
  err_n_seen <= err_n;
end

// INTERRUPT MONITOR
localparam int SW_DONE_TO_IRQ = 3;  // sw_done_ev, STATUS.SW_DONE, then irq_o

longint irq_rise_cycle;  // latest cycle in which irq_o rose; a test sets -1 to date the next
logic irq_seen;

always @(posedge clk) begin
  if (irq_seen !== 1'b1 && irq === 1'b1) irq_rise_cycle <= cycle;
  irq_seen <= irq;
end

// mclk_command(clock, op, period, startup, lock): drives one clock source
task automatic mclk_command(input int k, input mclk_op_t op, input real period = 0.0,
                            input real startup = 0.0, input real lock = 0.0);
  mclk_op[k] = op;
  mclk_arg[k][0] = period;
  mclk_arg[k][1] = startup;
  mclk_arg[k][2] = lock;
  mclk_requests[k]++;
endtask

// RESETS
// The error output rises at the first edge after the freeze falls, which
// also dates the fault collector's cycle counter (zero two cycles earlier).
longint unsigned por_rise_cycle;

task automatic power_on_reset(input bit strap = 1'b0, input int unsigned settle = 4);
  int unsigned waited;
  rst_ret_n = 1'b0;
  rst_n     = 1'b0;
  post_en   = strap;
  clocks(8);
  @(negedge clk);
  rst_ret_n = 1'b1;
  rst_n     = 1'b1;
  tlm.power_on_reset();
  err_rises = 0;
  waited = 0;
  while (err_rises == 0 && waited < 64) begin
    @(posedge clk);
    waited++;
  end
  check(err_rises != 0, "err_n_o did not rise after the power-on reset");
  por_rise_cycle = err_rise_cycle;
  figure("por_release_to_err_n_rise_cycles", waited);
  clocks(settle);
endtask

// flt_cycle(stamp): testbench cycle of a FIRST_TIME stamp
function automatic longint unsigned flt_cycle(input logic [31:0] stamp);
  return por_rise_cycle - 2 + stamp;
endfunction

task automatic warm_reset(input int unsigned hold = 6, input int unsigned settle = 12);
  @(negedge clk);
  rst_n = 1'b0;
  clocks(hold);
  @(negedge clk);
  rst_n = 1'b1;
  tlm.warm_reset();
  clocks(settle);
endtask

// REGISTER ACCESS
task automatic wr(input logic [15:0] addr, input logic [31:0] data);
  logic err;
  apb.write_err(addr, data, PROT_PRIV, err);
  check(err === 1'b0, $sformatf("write 0x%04h: PSLVERR", addr));
endtask

task automatic rd(input logic [15:0] addr, output logic [31:0] data);
  logic err;
  apb.read(addr, data, err);
  check(err === 1'b0, $sformatf("read 0x%04h: PSLVERR", addr));
endtask

task automatic rd_check(input logic [15:0] addr, input logic [31:0] expected,
                        input logic [31:0] mask = '1, input string what = "");
  logic [31:0] data;
  rd(addr, data);
  check_eq($sformatf("%s (0x%04h)", what, addr), data & mask, expected & mask);
endtask

task automatic run_key(input logic [3:0] target, input logic [3:0] key = MB_KEY_START,
                       input logic [5:0] mode = '0);
  tlm.register_write(REG_RUN_CTRL, {18'd0, mode, target, key}, 1'b0);
  wr(REG_RUN_CTRL, {18'd0, mode, target, key});
endtask

// STOP KEY ON A CHOSEN CYCLE
int stop_write_cycles;
longint unsigned key_access_cycle;  // APB access cycle of the latest RUN_CTRL write

always @(posedge clk) begin
  if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && paddr === REG_RUN_CTRL)
    key_access_cycle <= cycle;
end

// The key is timed by a write with no effect.
task automatic stop_key_calibrate();
  longint unsigned start;
  @(posedge clk);
  start = cycle;
  wr(REG_STATUS, 32'h0);
  stop_write_cycles = int'(cycle - start);
endtask

// stop_key_at(target, rise, what): a stop key whose engine abort rises in
// cycle rise, checked against the key's access cycle at the port
task automatic stop_key_at(input logic [3:0] target, input longint rise, input string what);
  int latency;
  latency = (target == MB_TGT_POST) ? mb_tlm_pkg::KEY_TO_POST_ABORT : mb_tlm_pkg::KEY_TO_ABORT;
  do @(posedge clk); while (longint'(cycle) + stop_write_cycles + latency < rise);
  run_key(target, KEY_STOP);
  @(posedge clk);
  check_eq({what, ": stop key access to the abort cycle"}, 32'(rise - longint'(key_access_cycle)),
           latency);
endtask

// SEQUENCER SET-UP FROM THE MODEL
task automatic seq_configure();
  wr(SEQ_STG_EN, {27'd0, tlm.stg_en});
  wr(SEQ_STG_PARENT, tlm.parent_word());
  for (int s = 0; s < MB_NUM_STAGES; s++) wr(SEQ_WDOG0 + 16'(4 * s), tlm.wdog[s]);
endtask

// A window whose unit is missing reads zero at every offset.
task automatic window_present(input logic [15:0] base, output bit present);
  logic [31:0] data;
  present = 1'b0;
  for (int offset = 0; offset < 128 && !present; offset += 4) begin
    rd(base + 16'(offset), data);
    if (data != 0) present = 1'b1;
  end
endtask

// Tells the model which engines mb_top holds. An engine counts as present
// when its window shows a nonzero reset value, or when +ENGINES names its
// stage (for example +ENGINES=MEM,LOGIC).
// The tests keep every present engine busy beyond their small watchdog
// limits, so it fails on the watchdog and answers the abort in time.
localparam logic [15:0] PROBE_SUP_TIMEOUT = 16'h3008;  // reset 256
localparam logic [15:0] PROBE_IMG_LEN = 16'h8004;
localparam logic [15:0] PROBE_IMG_RETRY = 16'h8008;  // reset 2
localparam logic [31:0] IMG_LONG = 32'h0010_0000;  // 1 MiB, read far beyond the limits used

bit engine_present[MB_NUM_STAGES];

task automatic engines_setup();
  string present;
  string names[MB_NUM_STAGES] = '{"SUP", "CLK", "MEM", "LOGIC", "IMG"};
  logic [3:0] unit_codes[MB_NUM_STAGES] = '{
      MB_UNIT_SUP,
      MB_UNIT_CLK,
      MB_UNIT_MBIST,
      MB_UNIT_LBIST,
      MB_UNIT_CRC
  };
  logic [31:0] data;
  if (!$value$plusargs("ENGINES=%s", present)) present = "";
  rd(PROBE_SUP_TIMEOUT, data);
  engine_present[MB_STG_SUP] = (data != 0);
  rd(PROBE_IMG_RETRY, data);
  engine_present[MB_STG_IMG] = (data != 0);
  window_present(16'(MB_WIN_CLK << 12), engine_present[MB_STG_CLK]);
  window_present(16'(MB_WIN_MBIST << 12), engine_present[MB_STG_MEM]);
  window_present(16'(MB_WIN_LBIST << 12), engine_present[MB_STG_LOGIC]);
  if (engine_present[MB_STG_IMG]) wr(PROBE_IMG_LEN, IMG_LONG);
  for (int s = 0; s < MB_NUM_STAGES; s++) begin
    if (contains_word(present, names[s])) engine_present[s] = 1'b1;
    if (engine_present[s]) begin
      tlm.set_engine(s, MB_ST_PASS, unit_codes[s], MB_CODE_NONE, 8'd0, 32'h7FFF_FFFF);
    end else begin
      tlm.set_missing(s);
    end
  end
endtask

function automatic bit contains_word(input string list, input string word);
  string item;
  item = "";
  for (int i = 0; i <= list.len(); i++) begin
    if (i == list.len() || list[i] == ",") begin
      if (item == word) return 1'b1;
      item = "";
    end else begin
      item = {item, string'(list[i])};
    end
  end
  return 1'b0;
endfunction

// POST
longint unsigned post_start_cycle;
longint unsigned post_done_cycle;

// Returns once post_done_o has fallen for the new POST, or after a few
// cycles if the start was refused.
task automatic post_start_key();
  int unsigned waited;
  run_key(MB_TGT_POST);
  post_start_cycle = cycle;
  waited = 0;
  while (post_done !== 1'b0 && waited < 8) begin
    @(posedge clk);
    waited++;
  end
endtask

task automatic wait_post_done(input int unsigned limit, output bit done);
  int unsigned waited;
  waited = 0;
  done   = 1'b0;
  while (waited < limit) begin
    @(posedge clk);
    if (post_done === 1'b1) begin
      done = 1'b1;
      post_done_cycle = cycle;
      return;
    end
    waited++;
  end
endtask

// BANK AND FAULT CHECKS AGAINST THE MODEL
task automatic check_bank(input string when);
  logic [31:0] data;
  rd(REG_RUN, data);
  check_eq({when, ": RUN.NUMBER"}, data[15:0], tlm.run_number);
  check_eq({when, ": RUN.ACTIVE"}, data[16], tlm.run_active);
  check_eq({when, ": RUN.PORT"}, data[25:24], tlm.run_port);
  for (int s = 0; s < MB_NUM_STAGES; s++) begin
    rd(REG_STAGE0 + 16'(4 * s), data);
    tb_checks++;
    if (data !== tlm.stage_rec[s]) begin
      fail($sformatf(
           "%s: STAGE%0d is %s, expected %s",
           when,
           s,
           mb_tlm_pkg::record_text(
               data
           ),
           mb_tlm_pkg::record_text(
               tlm.stage_rec[s]
           )
           ));
    end
  end
  rd_check(REG_FIRST, tlm.first, '1, {when, ": FIRST"});
  rd_check(REG_ABORT, tlm.abort, '1, {when, ": ABORT"});
  // with VALID clear, only VALID is compared
  rd_check(REG_PEND, tlm.pend, tlm.pend[31] ? '1 : 32'h8000_0000, {when, ": PEND"});
  rd_check(REG_PREV_RUN, tlm.prev_number | mb_tlm_pkg::port_field(tlm.prev_port), 32'h0300_FFFF,
           {when, ": PREV_RUN"});
  for (int s = 0; s < MB_NUM_STAGES; s++) begin
    rd_check(REG_PREV_STAGE0 + 16'(4 * s), tlm.prev_rec[s], '1, $sformatf(
             "%s: PREV_STAGE%0d", when, s));
  end
endtask

// flt_count(source, count): the event count of one fault source
task automatic flt_count(input int source, output int count);
  logic [31:0] data;
  rd(FLT_COUNT0 + 16'(4 * (source / 4)), data);
  count = int'(data[8*(source%4)+:8]);
endtask

// flt_first_empty(): FIRST emptied, in the fault collector and in the model
task automatic flt_first_empty();
  wr(FLT_FIRST, 32'h8000_0000);
  tlm.flt_first[31] = 1'b0;
endtask

task automatic check_flt(input string when, input bit check_counts = 1'b1);
  logic [31:0] data;
  rd_check(FLT_STATUS, tlm.flt_status, 32'h0000_FFFF, {when, ": flt STATUS"});
  rd_check(FLT_FIRST, tlm.flt_first, '1, {when, ": flt FIRST"});
  if (check_counts) begin
    for (int k = 0; k < MB_NUM_SRC / 4; k++) begin
      logic [31:0] expected;
      for (int j = 0; j < 4; j++) expected[8*j+:8] = 8'(tlm.flt_count[4*k+j]);
      rd_check(FLT_COUNT0 + 16'(4 * k), expected, '1, $sformatf("%s: flt COUNT%0d", when, k));
    end
  end
  check(err_n === !tlm.err_asserted(), $sformatf(
        "%s: err_n_o is %b, expected %b", when, err_n, !tlm.err_asserted()));
endtask

// APB READ DATA OUTSIDE READS
int unsigned prdata_violations;

always @(posedge clk) begin
  if (rst_ret_n === 1'b1 && prdata !== '0 &&
      !(psel === 1'b1 && penable === 1'b1 && pwrite === 1'b0 && pready === 1'b1 &&
        pslverr === 1'b0)) begin
    if (prdata_violations < 4)
      fail($sformatf("prdata_o is 0x%h outside a read that ends", prdata));
    prdata_violations <= prdata_violations + 1;
  end
end

// FINISH
task automatic finish_test();
  int unsigned bfm_errors;
  bfm_errors = apb.timing_violations + ahb.protocol_errors + adc.overlap_errors;
  for (int d = 0; d < MB_NDOM; d++) bfm_errors += iso_violations[d];
  bfm_errors += prdata_violations;
  bfm_errors += jtag.tdo_en_errors + jtag.tdo_unknown + jtag.tdo_edge_errors;
  if (bfm_errors != 0)
    fail($sformatf("%0d protocol errors in the bus-functional models", bfm_errors));
  figure("apb_transfers", apb.transfers);
  figure("clk_cycles", cycle);
  if (tb_checks == 0) fail("the test checked nothing");
  $display("tb: %0d checks, %0d errors", tb_checks, tb_errors);
  if (tb_errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED");
    $fatal(1, "%0d errors", tb_errors);
  end
endtask
