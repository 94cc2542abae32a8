// JTAG ACCESS AGAINST THE MODEL
mb_tlm_pkg::mb_tlm_jtag jt_model;
real jt_clk_ns = 1000.0 / 96.0;  // measured clk period, for the latency bound
bit jt_trace = $test$plusargs("JTAG_TRACE");

localparam logic [15:0] JT_RW_REG = 16'h8000;  // crc IMG_BASE, all 32 bits stored
localparam logic [15:0] JT_IRQ_EN = 16'h0010;
localparam logic [15:0] JT_SIG0 = 16'h7180;  // read error until the LBIST is done
localparam logic [15:0] JT_ROWS0 = 16'hA100;  // retained solution file
localparam logic [15:0] JT_UNMAPPED = 16'hB000;
localparam logic [15:0] JT_HOLE = 16'h0014;
localparam logic [31:0] JT_ROWS_MASK = 32'h1FFF_1FFF;
localparam logic [15:0] JT_SCHED_STATUS = 16'h9000;

function automatic logic [31:0] jt_id_value();
  return {16'h4D42, 8'h01, 8'(BUILD)};
endfunction

// jt_measure_clk(): clk period from two rising edges
task automatic jt_measure_clk();
  realtime first;
  @(posedge clk);
  first = $realtime;
  @(posedge clk);
  jt_clk_ns = $realtime - first;
endtask

// jt_begin(tck_ns, phase, osc): power-on reset with the TAP in Test-Logic-Reset
// and the port unlocked; with osc, clk stays on the 16 MHz oscillator
task automatic jt_begin(input real tck_ns, input real phase = -1.0, input bit osc = 1'b0);
  if (jt_model == null) jt_model = new(BUILD);
  clk_stopped = 1'b0;
  clk_mux_en  = osc;
  jtag.free_run = 1'b0;
  jtag.set_unlock(1'b1);
  power_on_reset();
  jt_model.power_on_reset();
  jt_measure_clk();
  jtag.set_clock(tck_ns, phase);
  jtag.lost();
  jtag.five_tms();
  jtag.test_reset();
  jt_model.test_reset();
  note($sformatf("jtag: tck %0.3f ns, clk %0.3f ns", tck_ns, jt_clk_ns));
endtask

// jt_compare(what, captured, expected, length): the captured ACCESS word,
// field by field, as far as the scan shifted it out
task automatic jt_compare(input string what, input logic [48:0] captured,
                          input logic [48:0] expected, input int length = 49);
  logic [48:0] seen;
  seen = (length >= 49) ? '1 : ((49'd1 << length) - 49'd1);
  captured = captured & seen;
  expected = expected & seen;
  tb_checks++;
  if (captured[1:0] !== expected[1:0])
    fail($sformatf("%s: STATUS %s, expected %s", what,
                   mb_tlm_pkg::jtag_status_name(captured[1:0]),
                   mb_tlm_pkg::jtag_status_name(expected[1:0])));
  check_eq({what, ": captured ADDR"}, 32'(captured[15:2]), 32'(expected[15:2]));
  check_eq({what, ": captured DATA"}, captured[47:16], expected[47:16]);
  check_eq({what, ": captured CLEAR"}, 32'(captured[48]), 32'd0);
endtask

// jt_scan(what, word, length, outcome): one ACCESS scan, its capture against
// the model, and the model's reading of its update
task automatic jt_scan(input string what, input logic [48:0] word, input int length,
                       output mb_tlm_pkg::jtag_update_t outcome, input int pause_at = -1,
                       input int stop_at = -1, input real stop_ns = 0.0,
                       input bit stop_high = 1'b0);
  logic [48:0] captured;
  logic [48:0] expected;
  jtag.instruction(mb_tlm_pkg::JTAG_IR_ACCESS);
  expected = jt_model.capture();
  jtag.access_scan(word, length, captured, pause_at, stop_at, stop_ns, stop_high);
  if (jt_trace)
    note($sformatf("jtag: %s: in %h, %0d bits, captured %h, model %h", what, word, length,
                   captured, expected));
  jt_compare(what, captured, expected, length);
  outcome = jt_model.update(word, length);
  check_eq({what, ": shifts counted by the debugger"}, jtag.update_shifts, length);
endtask

// jt_wait_ack(): Run-Test/Idle clocks after an update, as few as put the
// next capture edge past the latest acknowledge, so every result checks
// that bound. The capture edge is the third after the idle clocks.
task automatic jt_wait_ack();
  real latest;
  int n;
  latest = jt_model.latest_ns(jt_clk_ns, jtag.period_ns);
  n = $rtoi($floor(latest / jtag.period_ns)) - 2;
  jtag.idle((n > 0) ? n : 0);
endtask

// jt_request(what, op, addr, data): an update the model accepts
task automatic jt_request(input string what, input logic [1:0] op, input logic [15:0] addr,
                          input logic [31:0] data = '0);
  mb_tlm_pkg::jtag_update_t outcome;
  jt_scan({what, ": request"}, mb_tlm_pkg::jtag_word(op, addr, data), mb_tlm_pkg::JTAG_ACCESS_LEN,
          outcome);
  check(outcome == mb_tlm_pkg::UPD_ACCEPTED, $sformatf("%s: model did not accept the update (%s)",
                                                       what, outcome.name()));
  jtag.idle(mb_tlm_pkg::JTAG_TOGGLE_EDGES);
endtask

// jt_result(what, failed, data): the acknowledge arrives, and a no-operation
// scan captures the result
task automatic jt_result(input string what, input bit failed, input logic [31:0] data = '0);
  mb_tlm_pkg::jtag_update_t outcome;
  jt_wait_ack();
  jt_model.complete(failed, data);
  jt_scan({what, ": result"}, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
endtask

// jt_fails(addr): the model's verdict at the copy edge with nothing changing around it
function automatic bit jt_fails(input logic [15:0] addr);
  return jt_model.fails_at_copy(addr[15:2], jtag.pins.jtag_unlock, 1'b0, 1'b0);
endfunction

// jt_wr(addr, data): a write, with its effect on the model as from APB
task automatic jt_wr(input logic [15:0] addr, input logic [31:0] data, input string what = "");
  bit failed;
  failed = jt_fails(addr);
  jt_request($sformatf("%s write 0x%04h", what, addr), mb_tlm_pkg::JTAG_OP_WRITE, addr, data);
  if (!failed) tlm.register_write(addr, data, 1'b1);
  jt_result($sformatf("%s write 0x%04h", what, addr), failed);
endtask

// jt_rd_check(addr, expected, failed): read data as the model gives it
task automatic jt_rd_check(input logic [15:0] addr, input logic [31:0] expected,
                           input string what = "", input bit read_error = 1'b0);
  bit failed;
  failed = jt_fails(addr) || read_error;
  jt_request($sformatf("%s read 0x%04h", what, addr), mb_tlm_pkg::JTAG_OP_READ, addr);
  jt_result($sformatf("%s read 0x%04h", what, addr), failed, failed ? 32'h0 : expected);
endtask

// jt_rd(addr, data): a read whose value the test judges itself
task automatic jt_rd(input logic [15:0] addr, output logic [31:0] data, input string what = "");
  logic [48:0] captured;
  mb_tlm_pkg::jtag_update_t outcome;
  jt_request($sformatf("%s read 0x%04h", what, addr), mb_tlm_pkg::JTAG_OP_READ, addr);
  jt_wait_ack();
  jtag.access_scan(mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
                   mb_tlm_pkg::JTAG_ACCESS_LEN, captured);
  data = captured[47:16];
  jt_model.complete(captured[1:0] != mb_tlm_pkg::JTAG_OK, data);
  jt_compare($sformatf("%s read 0x%04h", what, addr), captured, jt_model.capture());
  outcome = jt_model.update(mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
                            mb_tlm_pkg::JTAG_ACCESS_LEN);
  check(captured[1:0] == mb_tlm_pkg::JTAG_OK, $sformatf("%s read 0x%04h: STATUS %s", what, addr,
                                                        mb_tlm_pkg::jtag_status_name(captured[1:0])));
endtask

// jt_key(target, key, mode): a run key written from JTAG
task automatic jt_key(input logic [3:0] target, input logic [3:0] key = MB_KEY_START,
                      input logic [5:0] mode = '0);
  jt_wr(REG_RUN_CTRL, {18'd0, mode, target, key}, "key");
endtask

// jt_wait_status(bit, limit, seen): polls STATUS over JTAG
task automatic jt_wait_status(input int bit_index, input int unsigned limit, output bit seen);
  logic [31:0] data;
  longint unsigned start;
  start = cycle;
  seen  = 1'b0;
  while (cycle - start < limit && !seen) begin
    jt_rd(REG_STATUS, data, "poll");
    seen = data[bit_index];
  end
endtask

// TAP CONTROLLER
// Each of the 32 transitions is taken from a state reached by the shortest
// path from Test-Logic-Reset. The walk from the expected state through
// Capture-IR to Shift-IR must then raise tdo_en_o exactly on arrival and
// shift out the IR capture.
task automatic jt_check_ir_capture(input string what);
  logic [4:0] captured;
  jtag.scan_ir(mb_tlm_pkg::JTAG_IR_BYPASS, captured);
  check_eq({what, ": IR capture"}, 32'(captured), 32'(mb_tlm_pkg::JTAG_IR_CAPTURE));
endtask

task automatic jt_check_idcode(input string what);
  logic [127:0] captured;
  check(jtag.ir === mb_tlm_pkg::JTAG_IR_IDCODE, {what, ": debugger does not expect IDCODE"});
  jtag.scan_dr('0, 32, captured);
  check_eq({what, ": IDCODE"}, captured[31:0], jt_model.idcode);
endtask

task automatic test_jtag_tap();
  logic [127:0] pattern;
  logic [127:0] captured;
  logic [4:0] opcodes[4] = '{5'h1F, 5'h00, 5'h05, 5'h1E};
  int unsigned errors_before;

  jt_begin(100.0);

  // IDCODE after trst_n_i and after five TMS-high clocks, from any instruction
  jtag.test_reset();
  jt_check_idcode("after trst_n_i");
  jt_check_ir_capture("first IR scan");
  jtag.five_tms();
  jt_check_idcode("after five TMS-high clocks from BYPASS");
  jtag.instruction(mb_tlm_pkg::JTAG_IR_ACCESS);
  jtag.go(mb_tlm_pkg::TAP_SHIFT_DR);
  jtag.five_tms();
  jt_check_idcode("after five TMS-high clocks from Shift-DR of ACCESS");
  jt_model.bad_scan = 1'b1;  // the recovery passed Update-DR

  // BYPASS: one stage, capturing zero, for its own opcode and every unused one
  pattern = {$urandom, $urandom, $urandom, $urandom};
  foreach (opcodes[i]) begin
    logic [4:0] unused;
    jtag.scan_ir(opcodes[i], unused);
    jtag.scan_dr(pattern, 40, captured);
    check_eq($sformatf("BYPASS 0x%02h: captured bit", opcodes[i]), 32'(captured[0]), 32'd0);
    check_eq($sformatf("BYPASS 0x%02h: one-stage delay", opcodes[i]), captured[32:1], pattern[31:0]);
  end

  // every transition of the state table
  errors_before = jtag.tdo_en_errors;
  for (int s = 0; s < mb_tlm_pkg::TAP_NSTATE; s++) begin
    for (int tms_bit = 0; tms_bit < 2; tms_bit++) begin
      mb_tlm_pkg::tap_state_t from;
      mb_tlm_pkg::tap_state_t to;
      bit path[$];
      string what;
      from = mb_tlm_pkg::tap_state_t'(s);
      to = mb_tlm_pkg::tap_next(from, tms_bit[0]);
      what = $sformatf("%s with TMS %0d", from.name(), tms_bit);
      jtag.five_tms();
      jtag.go(from);
      path.delete();
      path.push_back(tms_bit[0]);
      jtag.tms_sequence(path);
      check(jtag.state == to, {what, ": debugger lost the state"});
      jtag.go(mb_tlm_pkg::TAP_CAPTURE_IR);
      jtag.scan_ir(mb_tlm_pkg::JTAG_IR_BYPASS, captured[4:0]);
      check_eq({what, ": IR capture after the walk"}, 32'(captured[4:0]),
               32'(mb_tlm_pkg::JTAG_IR_CAPTURE));
    end
  end
  check_eq("tdo_en_o errors over the state table", jtag.tdo_en_errors - errors_before, 0);

  // IDCODE and BYPASS with the port locked
  jtag.set_unlock(1'b0);
  jtag.five_tms();
  jt_check_idcode("locked");
  jtag.scan_ir(mb_tlm_pkg::JTAG_IR_BYPASS, captured[4:0]);
  jtag.scan_dr(pattern, 9, captured);
  check_eq("BYPASS locked", captured[8:0], {pattern[7:0], 1'b0});
  foreach (jtag.state_visits[s])
    check(jtag.state_visits[s] != 0, $sformatf("state %0d never visited", s));
endtask

// READS AND WRITES AT SEVERAL CLOCK RATIOS
task automatic jt_traffic(input string what, input bit short_run = 1'b0);
  logic [31:0] value;
  int unsigned ticks;
  int unsigned full_rate;
  ticks = jtag.ticks;
  full_rate = jtag.full_rate_edges;
  value = $urandom;
  jt_wr(JT_RW_REG, value, what);
  jt_rd_check(JT_RW_REG, value, what);
  if (!short_run) begin
    jt_rd_check(REG_ID, jt_id_value(), what);
    jt_wr(JT_IRQ_EN, 32'h0000_00A5, what);
    jt_rd_check(JT_IRQ_EN, 32'h0000_00A5, what);
    rd_check(JT_IRQ_EN, 32'h0000_00A5, '1, {what, ": IRQ_EN over APB"});
    jt_rd_check(JT_HOLE, 32'h0, what);
    jt_rd_check(JT_UNMAPPED, 32'h0, what);
    jt_wr(JT_UNMAPPED + 16'h0040, 32'hFFFF_FFFF, what);
    if (BUILD == 1) jt_rd_check(16'h9000, 32'h0, what);
    jt_rd_check(JT_SIG0, 32'h0, {what, " signature guard"}, 1'b1);
    jt_wr(JT_IRQ_EN, 32'h0, what);
  end
  // every edge but the first of each task comes a period after the one before
  check(jtag.full_rate_edges - full_rate > (jtag.ticks - ticks) * 9 / 10, $sformatf(
        "%s: %0d of %0d tck edges at the full rate", what, jtag.full_rate_edges - full_rate,
        jtag.ticks - ticks));
endtask

task automatic test_jtag_clocks();
  mb_tlm_pkg::jtag_update_t outcome;
  real early;

  // tck at 50, 10 and 1 MHz against clk at 96 MHz
  jt_begin(20.0);
  jt_traffic("50 MHz");

  // A capture three tck cycles after the update comes before the earliest
  // acknowledge, so it sees busy.
  jt_request("50 MHz early capture", mb_tlm_pkg::JTAG_OP_READ, REG_ID);
  early = jt_model.earliest_ns(jt_clk_ns, jtag.period_ns);
  check(3.0 * jtag.period_ns < early, "earliest acknowledge within three tck cycles");
  jtag.go(mb_tlm_pkg::TAP_SELECT_DR);
  jt_scan("50 MHz early capture: busy", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_result("50 MHz early capture", 1'b0, jt_id_value());

  jtag.set_clock(100.0);
  jt_traffic("10 MHz");
  jtag.set_clock(1000.0);
  jt_traffic("1 MHz", 1'b1);

  // clk on the oscillator, as after reset with the fallback mux in
  jt_begin(20.0, -1.0, 1'b1);
  check(jt_clk_ns > 60.0 && jt_clk_ns < 65.0, $sformatf("clk period %0.3f ns, not the oscillator's",
                                                         jt_clk_ns));
  jt_traffic("50 MHz, clk 16 MHz");
  jtag.set_clock(100.0);
  jt_traffic("10 MHz, clk 16 MHz", 1'b1);
  check_flt("clock ratios");
endtask

// LOCK
// The lock is sampled with the copy of the request, through two flops, so a
// change in the first two cycles from the request toggle is seen by that access.
task automatic jt_lock_trial(input string what, input int change_cycle, input bit from_unlocked);
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] data;
  bit fails;
  int unsigned update_index;
  mb_tlm_pkg::jtag_update_t outcome;

  old_value = $urandom;
  new_value = ~old_value;
  wr(JT_RW_REG, old_value);
  jtag.set_unlock(from_unlocked);
  clocks(8);
  fails = jt_model.level_at_copy(change_cycle) ? from_unlocked : !from_unlocked;
  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_RW_REG, new_value),
                      outcome);
    begin
      wait (jtag.request_of == update_index);
      jt_in_cycle(cycle, change_cycle);
      jtag.set_unlock(!from_unlocked);
    end
  join
  jt_result(what, fails);
  rd(JT_RW_REG, data);
  check_eq({what, ": register after the write"}, data, fails ? old_value : new_value);
endtask

task automatic test_jtag_lock();
  logic [31:0] value;
  jt_begin_locked_phase();

  // locked: every access fails and changes nothing
  jtag.set_unlock(1'b0);
  clocks(4);
  value = $urandom;
  wr(JT_RW_REG, value);
  jt_wr(JT_RW_REG, ~value, "locked");
  rd_check(JT_RW_REG, value, '1, "locked write left the register");
  jt_rd_check(JT_RW_REG, value, "locked");
  jt_rd_check(REG_ID, jt_id_value(), "locked");
  jt_wr(REG_BANK_CLR, {28'd0, MB_KEY_START}, "locked bank clear");
  jt_key(MB_TGT_LBIST);
  clocks(8);
  rd_check(REG_STATUS, 32'h0, 32'h0003_00FF, "STATUS after locked keys");
  jtag.set_unlock(1'b1);
  clocks(4);
  jt_rd_check(JT_RW_REG, value, "unlocked");

  // the unlock changing around the copy of the request
  for (int m = 1; m <= 5; m++) begin
    jt_lock_trial($sformatf("unlock rises in cycle %0d", m), m, 1'b0);
    jt_lock_trial($sformatf("unlock falls in cycle %0d", m), m, 1'b1);
  end
  jtag.set_unlock(1'b1);
  check_flt("lock");
endtask
