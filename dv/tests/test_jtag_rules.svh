// TDO OUTSIDE THE SHIFT STATES
// The state is taken at each falling edge of tck and tdo_o at the next
// rising edge, where the debugger samples it.
bit jt_tdo_watch;
int unsigned jt_tdo_samples;
int unsigned jt_tdo_errors;

task automatic jt_tdo_monitor();
  mb_tlm_pkg::tap_state_t held;
  bit valid;
  valid = 1'b0;
  while (jt_tdo_watch) begin
    @(negedge tck);
    held  = jtag.state;
    valid = (trst_n === 1'b1);
    @(posedge tck);
    if (!valid || trst_n !== 1'b1 || mb_tlm_pkg::tap_shifting(held)) continue;
    jt_tdo_samples++;
    if (tdo !== 1'b0) begin
      if (jt_tdo_errors < 4) fail($sformatf("tdo_o is %b in %s", tdo, held.name()));
      jt_tdo_errors++;
    end
  end
endtask

// jt_long_ir(value, length, captured): an IR scan of any length, back to Run-Test/Idle
task automatic jt_long_ir(input logic [15:0] value, input int length, output logic [15:0] captured);
  logic out;
  captured = '0;
  jtag.go(mb_tlm_pkg::TAP_SHIFT_IR);
  for (int i = 0; i < length; i++) begin
    jtag.tick(i == length - 1, value[i], out);
    captured[i] = out;
  end
  jtag.tick(1'b1, 1'b0, out);
  jtag.tick(1'b0, 1'b0, out);
endtask

// INSTRUCTIONS AND REGISTER LENGTHS
task automatic test_jtag_opcodes();
  logic [127:0] pattern;
  logic [127:0] captured;
  logic [15:0] ir_captured;
  logic [48:0] expected;
  logic [4:0] unused;
  mb_tlm_pkg::jtag_update_t outcome;

  jt_begin(50.0);
  jt_tdo_watch = 1'b1;
  fork
    jt_tdo_monitor();
  join_none

  // ten IR shifts: the capture, then the first five bits shifted in
  jt_long_ir({6'd0, mb_tlm_pkg::JTAG_IR_BYPASS, 5'h0A}, 10, ir_captured);
  check_eq("IR capture of a 10-bit scan", 32'(ir_captured[4:0]), 32'(mb_tlm_pkg::JTAG_IR_CAPTURE));
  check_eq("IR length", 32'(ir_captured[9:5]), 32'h0A);
  check(jtag.ir === mb_tlm_pkg::JTAG_IR_BYPASS, "debugger does not expect BYPASS");
  pattern = {$urandom, $urandom, $urandom, $urandom};
  jtag.scan_dr(pattern, 12, captured);
  check_eq("BYPASS after a 10-bit IR scan", 32'(captured[11:0]), 32'({pattern[10:0], 1'b0}));

  // every opcode, its data register told by the delay of tdi to tdo
  for (int op = 0; op < 32; op++) begin
    string what;
    what = $sformatf("opcode 0x%02h", op);
    pattern = {$urandom, $urandom, $urandom, $urandom};
    jtag.scan_ir(5'(op), captured[4:0]);
    check_eq({what, ": IR capture"}, 32'(captured[4:0]), 32'(mb_tlm_pkg::JTAG_IR_CAPTURE));
    if (5'(op) == mb_tlm_pkg::JTAG_IR_IDCODE) begin
      jtag.scan_dr(pattern, 64, captured);
      check_eq({what, ": IDCODE"}, captured[31:0], jt_model.idcode);
      check_eq({what, ": 32-bit register"}, captured[63:32], pattern[31:0]);
    end else if (5'(op) == mb_tlm_pkg::JTAG_IR_ACCESS) begin
      // an over-long scan, so the update is a bad scan
      expected = jt_model.capture();
      jtag.scan_dr(pattern, 60, captured);
      jt_compare({what, ": ACCESS capture"}, captured[48:0], expected);
      check_eq({what, ": 49-bit register"}, 32'(captured[59:49]), 32'(pattern[10:0]));
      outcome = jt_model.update(pattern[59:11], 60);
      jt_scan({what, ": after the 60-bit scan"}, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0,
                                                                      32'h0),
              mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
    end else begin
      jtag.scan_dr(pattern, 40, captured);
      check_eq({what, ": BYPASS capture"}, 32'(captured[0]), 32'd0);
      check_eq({what, ": 1-bit register"}, captured[39:8], pattern[38:7]);
      check_eq({what, ": 1-bit register, low bits"}, 32'(captured[7:1]), 32'(pattern[6:0]));
    end
  end

  // five TMS-high clocks from each state, with BYPASS loaded before
  for (int s = 0; s < mb_tlm_pkg::TAP_NSTATE; s++) begin
    mb_tlm_pkg::tap_state_t from;
    from = mb_tlm_pkg::tap_state_t'(s);
    jtag.scan_ir(mb_tlm_pkg::JTAG_IR_BYPASS, unused);
    jtag.go(from);
    jtag.five_tms();
    jt_check_idcode($sformatf("five TMS-high clocks from %s", from.name()));
  end

  jt_tdo_watch = 1'b0;
  jtag.idle(4);
  figure("tdo_samples_outside_shift", jt_tdo_samples);
  check(jt_tdo_samples > 400, $sformatf("only %0d tdo_o samples outside the shift states",
                                         jt_tdo_samples));
  check_eq("tdo_o high outside the shift states", jt_tdo_errors, 0);
  check_flt("opcodes");
endtask

// SCAN COUNT AND UPDATE ORDER
// jt_long_scan(what, length, word): an over-long ACCESS scan that leaves
// word in the register, its tdi to tdo delay, and the failed capture after it
task automatic jt_long_scan(input string what, input int length, input logic [48:0] word);
  logic [127:0] data;
  logic [127:0] captured;
  logic [127:0] through;
  logic [48:0] expected;
  mb_tlm_pkg::jtag_update_t outcome;
  data = {$urandom, $urandom, $urandom, $urandom};
  for (int i = 0; i < 49; i++) data[length-49+i] = word[i];
  jtag.instruction(mb_tlm_pkg::JTAG_IR_ACCESS);
  expected = jt_model.capture();
  jtag.scan_dr(data, length, captured);
  jt_compare(what, captured[48:0], expected);
  through = (captured >> 49) ^ data;
  for (int i = 0; i < length - 49; i++)
    if (through[i] !== 1'b0) begin
      fail($sformatf("%s: bit %0d shifted out is not bit %0d shifted in", what, i + 49, i));
      break;
    end
  outcome = jt_model.update(word, length);
  check(outcome == mb_tlm_pkg::UPD_BAD_SCAN, $sformatf("model: %s %s", what, outcome.name()));
  check_eq({what, ": shifts counted by the debugger"}, jtag.update_shifts, length);
  jt_scan({what, ": next capture"}, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
endtask

// jt_exit2_scan(what, word): 49 shifts, then Pause-DR, and Update-DR from Exit2-DR
task automatic jt_exit2_scan(input string what, input logic [48:0] word);
  logic [48:0] captured;
  logic [48:0] expected;
  logic out;
  bit path[$];
  jtag.instruction(mb_tlm_pkg::JTAG_IR_ACCESS);
  expected = jt_model.capture();
  jtag.go(mb_tlm_pkg::TAP_SHIFT_DR);
  for (int i = 0; i < 49; i++) begin
    jtag.tick(i == 48, word[i], out);
    captured[i] = out;
  end
  path = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0};
  jtag.tms_sequence(path);
  check(jtag.state == mb_tlm_pkg::TAP_IDLE, {what, ": debugger lost the state"});
  jt_compare(what, captured, expected);
  check_eq({what, ": shifts counted by the debugger"}, jtag.update_shifts, 49);
endtask

task automatic test_jtag_scan_rules();
  logic [48:0] write_word;
  logic [48:0] nop_word;
  logic [127:0] captured;
  logic [4:0] unused;
  int lengths[3] = '{65, 81, 113};
  mb_tlm_pkg::jtag_update_t outcome;

  jt_begin(50.0);
  wr(JT_IRQ_EN, 32'h0);
  jt_rd_check(REG_ID, jt_id_value(), "before");
  write_word = mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_00FF);
  nop_word = mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0);

  // over-long scans that end with a whole write in the register
  foreach (lengths[k]) jt_long_scan($sformatf("%0d bits", lengths[k]), lengths[k], write_word);
  rd_check(JT_IRQ_EN, 32'h0, '1, "over-long scans performed nothing");

  // 49 shifts with Update-DR entered from Exit2-DR
  jt_exit2_scan("write through Exit2-DR",
                mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_000F));
  outcome = jt_model.update(mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN,
                                                  32'h0000_000F), 49);
  jtag.idle(mb_tlm_pkg::JTAG_TOGGLE_EDGES);
  jt_result("write through Exit2-DR", 1'b0);
  rd_check(JT_IRQ_EN, 32'h0000_000F, '1, "write through Exit2-DR");

  // the bad-scan flag outlives IDCODE and BYPASS scans
  jt_scan("48 bits", write_word, 48, outcome);
  jtag.scan_ir(mb_tlm_pkg::JTAG_IR_IDCODE, unused);
  jtag.scan_dr('0, 32, captured);
  check_eq("IDCODE between bad scan and capture", captured[31:0], jt_model.idcode);
  jtag.scan_ir(mb_tlm_pkg::JTAG_IR_BYPASS, unused);
  jtag.scan_dr('0, 3, captured);
  jt_scan("capture after IDCODE and BYPASS scans", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("capture after that", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);

  // IDCODE and BYPASS updates of any length set no bad-scan flag
  jt_rd_check(JT_IRQ_EN, 32'h0000_000F, "read before IDCODE and BYPASS scans");
  jtag.scan_ir(mb_tlm_pkg::JTAG_IR_IDCODE, unused);
  jtag.scan_dr('0, 20, captured);
  jtag.scan_ir(mb_tlm_pkg::JTAG_IR_BYPASS, unused);
  jtag.scan_dr('0, 7, captured);
  jtag.scan_ir(5'h12, unused);
  jtag.scan_dr('0, 49, captured);
  jt_scan("read result after IDCODE and BYPASS updates", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN,
          outcome);

  // op 3 and CLEAR with a write while pending set no sticky busy
  @(negedge clk);
  clk_stopped = 1'b1;
  jt_request("read with clk stopped", mb_tlm_pkg::JTAG_OP_READ, REG_ID);
  jt_scan("op 3 while pending", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP3, JT_IRQ_EN,
                                                        32'h0000_0055),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check(outcome == mb_tlm_pkg::UPD_NOP, $sformatf("model: op 3 %s", outcome.name()));
  jt_scan("CLEAR with a write while pending",
          mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_00AA, 1'b1),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check(outcome == mb_tlm_pkg::UPD_CLEAR, $sformatf("model: CLEAR %s", outcome.name()));
  clk_stopped = 1'b0;
  clocks(2);
  jt_result("read with clk stopped", 1'b0, jt_id_value());
  rd_check(JT_IRQ_EN, 32'h0000_000F, '1, "op 3 and CLEAR while pending");

  // a read, a dropped write, CLEAR while still pending, a second drop, then
  // the read data once the sticky busy is cleared
  @(negedge clk);
  clk_stopped = 1'b1;
  jt_request("read of IRQ_EN with clk stopped", mb_tlm_pkg::JTAG_OP_READ, JT_IRQ_EN);
  jt_scan("write while the read is pending", write_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check(outcome == mb_tlm_pkg::UPD_STICKY, $sformatf("model: write %s", outcome.name()));
  jt_scan("CLEAR while pending", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0, 1'b1),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("pending after CLEAR", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("second write while pending", write_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check(outcome == mb_tlm_pkg::UPD_STICKY, $sformatf("model: second write %s", outcome.name()));
  clk_stopped = 1'b0;
  clocks(2);
  jt_wait_ack();
  jt_model.complete(1'b0, 32'h0000_000F);
  jt_scan("sticky busy over the read result", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("CLEAR after the read", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0, 1'b1),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("read data after CLEAR", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  rd_check(JT_IRQ_EN, 32'h0000_000F, '1, "dropped writes");

  // with the sticky busy set and nothing pending, a CLEAR of the wrong
  // length clears nothing and a write is dropped
  @(negedge clk);
  clk_stopped = 1'b1;
  jt_request("write of IRQ_EN with clk stopped", mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_0005);
  jt_scan("write while pending", write_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  clk_stopped = 1'b0;
  clocks(2);
  jt_wait_ack();
  jt_model.complete(1'b0);
  jt_scan("48-bit CLEAR", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0, 1'b1), 48,
          outcome);
  check(outcome == mb_tlm_pkg::UPD_BAD_SCAN, $sformatf("model: 48-bit CLEAR %s", outcome.name()));
  jt_scan("write with the sticky busy", write_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check(outcome == mb_tlm_pkg::UPD_DROPPED, $sformatf("model: write %s", outcome.name()));
  jtag.idle(40);
  rd_check(JT_IRQ_EN, 32'h0000_0005, '1, "write dropped by the sticky busy");
  jt_scan("CLEAR", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0, 1'b1),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("write result after CLEAR", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  wr(JT_IRQ_EN, 32'h0);
  check_flt("scan rules");
endtask

// UNMAPPED WINDOWS
// Every unmapped window takes a write at the offset of a writable register
// of each mapped window, so a decode that drops a window bit shows as an
// alias in the read-back of the whole map.
task automatic test_jtag_unmapped();
  int writes;
  jt_begin(50.0);
  clocks(200);
  regs_setup();
  regs_take_stale();
  regs_read_all("before");
  writes = 0;
  for (int w = 0; w < 16; w++) begin
    if (reg_map.window_mapped(w)) continue;
    for (int v = 0; v < 16; v++) begin
      int i;
      logic [15:0] addr;
      if (!reg_map.window_mapped(v)) continue;
      i = -1;
      foreach (reg_map.regs[r])
        if (i < 0 && reg_map.regs[r].addr[15:12] == 4'(v) && reg_map.regs[r].writable != 0 &&
            !jr_event_reg(r) && reg_map.regs[r].addr != REG_RUN_CTRL &&
            reg_map.regs[r].addr != REG_SELFCHK)
          i = r;
      if (i < 0) continue;
      addr = 16'(w << 12) | (reg_map.regs[i].addr & 16'h0FFF);
      check(jt_fails(addr), $sformatf("model maps 0x%04h", addr));
      jt_wr(addr, ~reg_value[i], $sformatf("unmapped, alias of %s", reg_map.regs[i].name));
      writes++;
    end
    jt_rd_check(16'(w << 12), 32'h0, $sformatf("window %0d", w));
    jt_rd_check(16'(w << 12) | 16'h0FFC, 32'h0, $sformatf("window %0d", w));
  end
  figure("unmapped_writes", writes);
  check(writes >= 5 * 10, $sformatf("only %0d writes to unmapped windows", writes));
  regs_read_all("after JTAG writes to unmapped windows");
  check_flt("unmapped");
endtask

// FLAGS OF THE TCK SIDE ACROSS RESETS
task automatic test_jtag_warm_flags();
  logic [48:0] nop_word;
  logic [127:0] captured;
  logic [4:0] unused;
  mb_tlm_pkg::jtag_update_t outcome;

  jt_begin(50.0);
  nop_word = mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0);

  // IDCODE and BYPASS with rst_n held low
  @(negedge clk);
  rst_n = 1'b0;
  jt_check_idcode("rst_n low");
  jtag.scan_ir(mb_tlm_pkg::JTAG_IR_BYPASS, unused);
  jtag.scan_dr(128'h6, 4, captured);
  check_eq("BYPASS with rst_n low", 32'(captured[3:0]), 32'hC);
  jtag.five_tms();
  @(negedge clk);
  rst_n = 1'b1;
  tlm.warm_reset();
  clocks(12);

  // a read acknowledged before the warm reset and captured after it
  jt_request("read before the warm reset", mb_tlm_pkg::JTAG_OP_READ, REG_ID);
  jt_wait_ack();
  jt_model.complete(1'b0, jt_id_value());
  warm_reset(6, 12);
  jt_scan("read result after the warm reset", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);

  // bad-scan flag
  jt_scan("48 bits before the warm reset", nop_word, 48, outcome);
  warm_reset(6, 12);
  jt_scan("bad scan after the warm reset", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("capture after that", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);

  // sticky busy
  @(negedge clk);
  clk_stopped = 1'b1;
  jt_request("write with clk stopped", mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_003C);
  jt_scan("second write", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_RW_REG, 32'h1),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check(outcome == mb_tlm_pkg::UPD_STICKY, $sformatf("model: second write %s", outcome.name()));
  clk_stopped = 1'b0;
  clocks(2);
  jt_wait_ack();
  jt_model.complete(1'b0);
  rd_check(JT_IRQ_EN, 32'h0000_003C, '1, "write with clk stopped");
  rd_check(JT_RW_REG, 32'h0, '1, "dropped write");
  warm_reset(6, 12);
  jt_scan("sticky busy after the warm reset", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("CLEAR", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0, 1'b1),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("write result after CLEAR", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);

  // the power-on reset clears the flags, the held fields and the result
  jt_rd_check(REG_ID, jt_id_value(), "read before the power-on reset");
  @(negedge clk);
  clk_stopped = 1'b1;
  jt_request("read with clk stopped", mb_tlm_pkg::JTAG_OP_READ, JT_IRQ_EN);
  jt_scan("write while pending", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h1),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("48 bits while pending", nop_word, 48, outcome);
  clk_stopped = 1'b0;
  clocks(2);
  jt_wait_ack();
  jt_model.complete(1'b0, 32'h0);
  power_on_reset();
  jt_model.power_on_reset();
  jtag.lost();
  jtag.five_tms();
  jt_check_idcode("after the power-on reset");
  jt_scan("capture after the power-on reset", nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_rd_check(JT_IRQ_EN, 32'h0, "after the power-on reset");
  check_flt("warm flags");
endtask

// RELEASE OF THE POWER-ON RESET INTO TCK
// The TAP ignores the first two rising edges of tck after rst_ret_n rises.
// Both TMS patterns end in Shift-DR for a release at the third edge. The
// first ends in Pause-DR if the TAP moves one edge early, the second in
// Run-Test/Idle if it moves one edge late.
task automatic jt_por_trial(input string what, input bit pattern[$]);
  logic out;
  jtag.check_en = 1'b0;
  power_on_reset();
  jt_model.power_on_reset();
  jtag.lost();
  foreach (pattern[i]) jtag.tick(pattern[i], 1'b0, out);
  #1;
  check_eq({what, ": tdo_en_o in Shift-DR"}, 32'(tdo_en), 32'd1);
  check_eq({what, ": IDCODE bit 0 on tdo_o"}, 32'(tdo), 32'd1);
  jtag.five_tms();
  jtag.lost();
  jtag.check_en = 1'b1;
  jt_check_idcode({what, ": IDCODE after five TMS-high clocks"});
endtask

task automatic test_jtag_por_release();
  logic out;
  bit early[$];
  bit late[$];
  early = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0};
  late = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0};
  jt_begin(100.0);

  // tck running while rst_ret_n is low moves nothing
  jtag.check_en = 1'b0;
  rst_ret_n = 1'b0;
  rst_n = 1'b0;
  foreach (late[i]) jtag.tick(late[i], 1'b0, out);
  #1;
  check_eq("tdo_en_o with tck running in the power-on reset", 32'(tdo_en), 32'd0);
  check_eq("tdo_o with tck running in the power-on reset", 32'(tdo), 32'd0);

  jt_por_trial("release not before the third edge", early);
  jt_por_trial("release not after the third edge", late);
  jt_rd_check(REG_ID, jt_id_value(), "access after the trials");
  check_flt("power-on release");
endtask

// PORT OF A KEY NEXT TO THE OTHER PORT'S BUS CYCLE
// A start key from one port and a write from the other, with the APB access
// cycle from three before to three after the JTAG bus cycle.
task automatic jt_port_trial(input int offset, input bit jtag_key);
  mb_tlm_pkg::jtag_update_t outcome;
  logic [31:0] key_word;
  logic err;
  int apb_cycle;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  string what;

  what = $sformatf("%s key, APB access %0d cycles from the JTAG bus cycle", jtag_key ? "JTAG" : "APB",
                   offset);
  key_word = {24'd0, MB_TGT_IMG, MB_KEY_START};
  apb_cycle = mb_tlm_pkg::JTAG_BUS_CYCLE + offset;
  check(arb.key(MB_TGT_IMG, jtag_key) == mb_tlm_pkg::ARB_GRANTED, {what, ": model refuses"});
  tlm.sw_port = jtag_key;
  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, jtag_key ? REG_RUN_CTRL :
                                                  JT_IRQ_EN, jtag_key ? key_word : 32'h0), outcome);
    begin
      wait (jtag.request_of == update_index);
      toggle_cycle = cycle;
      @(negedge clk);
      while (cycle < toggle_cycle + apb_cycle - 2) @(negedge clk);
      if (jtag_key) begin
        apb.write_err(JT_IRQ_EN, 32'h0, PROT_PRIV, err);
      end else begin
        tlm.register_write(REG_RUN_CTRL, key_word, 1'b0);
        apb.write_err(REG_RUN_CTRL, key_word, PROT_PRIV, err);
      end
      check(err === 1'b0, {what, ": PSLVERR"});
    end
  join
  jt_result(what, 1'b0);
  rd_check(REG_STATUS, (32'h1 << ST_SW_BUSY) | (32'(jtag_key) << JT_ST_SW_PORT),
           (32'h1 << ST_SW_BUSY) | (32'h1 << JT_ST_SW_PORT) | 32'h0000_00C0, {what, ": STATUS"});
  owner_check(what);

  // the other port is refused, and its own port stops the run
  check(arb.key(MB_TGT_LBIST, !jtag_key) == mb_tlm_pkg::ARB_REFUSED, {what, ": model grants"});
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_LBIST));
  if (jtag_key) run_key(MB_TGT_LBIST);
  else jt_key(MB_TGT_LBIST);
  if (jtag_key) jt_key(MB_TGT_IMG, KEY_STOP);
  else run_key(MB_TGT_IMG, KEY_STOP);
  arb.stop();
  jt_stopped(what);
  wr(FLT_STATUS, 32'h1 << MB_SRC_BUSY);
  tlm.flt_clear(16'h1 << MB_SRC_BUSY);
endtask

// refused_targets(what, jtag_port): targets beyond the run list from the
// port that does not own the active image run
task automatic jt_refused_targets(input string what, input bit jtag_port);
  logic [3:0] targets[$];
  targets = '{MB_TGT_REPLOAD, 4'd6, 4'd15};
  if (BUILD == 1) targets.push_back(MB_TGT_SCHED);
  foreach (targets[i]) begin
    check(arb.key(targets[i], jtag_port) == mb_tlm_pkg::ARB_REFUSED, $sformatf(
          "%s: model does not refuse target %0d", what, targets[i]));
    tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(targets[i]));
    if (jtag_port) jt_key(targets[i]);
    else run_key(targets[i]);
  end
  clocks(4);
  owner_check(what);
  rd_check(REG_STATUS, (32'h1 << ST_BUSY_REFUSED) | (32'h1 << ST_SW_BUSY) |
           (32'(!jtag_port) << JT_ST_SW_PORT), 32'h0012_0040, {what, ": STATUS"});
  check_flt(what);
  wr(FLT_STATUS, 32'h1 << MB_SRC_BUSY);
  wr(REG_STATUS, 32'h1 << ST_BUSY_REFUSED);
  tlm.flt_clear(16'h1 << MB_SRC_BUSY);
endtask

// a start from one port during a self-check that the other port started
task automatic jt_selfcheck_trial(input bit jtag_check);
  mb_tlm_pkg::jtag_update_t outcome;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  string what;
  logic [31:0] check_word;
  logic [31:0] key_word;

  what = $sformatf("image key during a self-check from %s", jtag_check ? "JTAG" : "APB");
  check_word = {28'd0, MB_KEY_START};
  key_word = {24'd0, MB_TGT_IMG, MB_KEY_START};
  check(arb.selfcheck(jtag_check) == mb_tlm_pkg::ARB_GRANTED, {what, ": model refuses the check"});
  check(arb.key(MB_TGT_IMG, !jtag_check) == mb_tlm_pkg::ARB_REFUSED, {what, ": model grants"});
  tlm.sw_port = jtag_check;
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_IMG));
  update_index = jtag.updates + 1;

  // APB follows the JTAG request by a few cycles either way, well inside the 48-cycle check
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, jtag_check ? REG_SELFCHK :
                                                  REG_RUN_CTRL, jtag_check ? check_word : key_word),
                      outcome);
    begin
      wait (jtag.request_of == update_index);
      toggle_cycle = cycle;
      if (jtag_check) begin
        while (cycle < toggle_cycle + mb_tlm_pkg::JTAG_BUS_CYCLE + 3) @(posedge clk);
        run_key(MB_TGT_IMG);
      end else begin
        wr(REG_SELFCHK, check_word);
      end
    end
  join
  jt_result(what, 1'b0);
  clocks(mb_tlm_pkg::LB_SELFCHK_CYCLES + 8);
  arb.done(MB_ENG_LBIST);
  owner_check(what);
  rd_check(REG_STATUS, (32'h1 << ST_CHK_DONE) | (32'h1 << ST_BUSY_REFUSED) |
           (32'(jtag_check) << JT_ST_SW_PORT), 32'h0013_00FC, {what, ": STATUS"});
  check_flt(what);
  wr(FLT_STATUS, 32'h1 << MB_SRC_BUSY);
  wr(REG_STATUS, 32'h0000_00FF);
  tlm.flt_clear(16'h1 << MB_SRC_BUSY);
endtask

task automatic test_jtag_key_port();
  jt_begin_locked_phase();
  engines_setup();
  arb = new(BUILD);
  wr(IMG_BASE_REG, 32'h0);
  wr(IMG_LEN_REG, IMG_LONG);
  wr(REG_STATUS, 32'h0000_00FF);

  for (int offset = -3; offset <= 3; offset++) begin
    jt_port_trial(offset, 1'b1);
    jt_port_trial(offset, 1'b0);
  end

  // repair load and targets above it, from the port that does not own the run
  check(arb.key(MB_TGT_IMG, 1'b0) == mb_tlm_pkg::ARB_GRANTED, "APB image: model refuses");
  tlm.sw_port = 1'b0;
  run_key(MB_TGT_IMG);
  jt_refused_targets("APB run, JTAG targets", 1'b1);
  run_key(MB_TGT_IMG, KEY_STOP);
  arb.stop();
  jt_stopped("APB run stopped");
  jt_sw_key("JTAG image", MB_TGT_IMG);
  jt_refused_targets("JTAG run, APB targets", 1'b0);
  jt_key(MB_TGT_IMG, KEY_STOP);
  arb.stop();
  jt_stopped("JTAG run stopped");

  jt_selfcheck_trial(1'b0);
  jt_selfcheck_trial(1'b1);
  check_flt("key ports");
endtask

// POST KEY FROM JTAG AGAINST A WARM RESET
// rst_n falls in cycle m from the request toggle, so the first frozen cycle
// is m + 3. A freeze over the copy edge or the bus cycle fails the access,
// and the key has no effect. Otherwise the key's request reaches mb_seq in
// the cycle after the bus cycle, as an APB key with its setup phase one
// cycle ahead of the bus cycle, and the bank's fate follows the APB rule.
task automatic jt_frozen_key_trial(input int m);
  logic [31:0] data;
  logic [31:0] predicted[MB_NUM_STAGES];
  logic [15:0] number_before;
  string what;
  int lowest;
  int bus;
  int lead;
  bit done;
  bit fails;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  longint unsigned freeze_cycle;
  longint unsigned reset_cycle;
  mb_tlm_pkg::post_key_t expected;
  mb_tlm_pkg::post_key_t seen;
  mb_tlm_pkg::jtag_update_t outcome;

  what = $sformatf("JTAG POST key, rst_n in cycle %0d", m);
  jt_begin_locked_phase();
  engines_setup();

  // a first POST from APB fills the bank
  tlm.stg_en = 5'b00000;
  seq_configure();
  post_start_key();
  tlm.post();
  wait_post_done(200, done);
  check(done, {what, ": first POST did not finish"});
  tlm.stg_en = 5'b11100;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_CLK);
  tlm.wdog[MB_STG_MEM] = BANKP_MEM_LIMIT;
  tlm.wdog[MB_STG_IMG] = BANKP_IMG_LIMIT;
  seq_configure();
  number_before = 16'(tlm.run_number);

  bus = jt_model.bus_cycle();
  fails = jt_model.warm_fails(m, bus);
  lead = m + mb_tlm_pkg::RST_TO_FREEZE - (bus - 1);
  expected = fails ? mb_tlm_pkg::POST_KEY_DROPPED : mb_tlm_pkg::post_key_fate(lead);
  update_index = jtag.updates + 1;
  freeze_cycle = 0;
  reset_cycle = 0;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, REG_RUN_CTRL,
                                                  {24'd0, MB_TGT_POST, MB_KEY_START}), outcome);
    begin
      wait (jtag.request_of == update_index);
      toggle_cycle = cycle;
      fork
        begin
          do @(posedge clk); while (fn_ready[MB_NMEM-1] !== 1'b0);
          freeze_cycle = cycle;
        end
        begin
          jt_in_cycle(toggle_cycle, m);
          rst_n = 1'b0;
          reset_cycle = cycle;
          clocks(6);
          @(negedge clk);
          rst_n = 1'b1;
        end
      join
    end
  join
  clocks(20);
  check_eq({what, ": rst_n low to the first frozen cycle"}, 32'(freeze_cycle - reset_cycle),
           mb_tlm_pkg::RST_TO_FREEZE);
  jt_result(what, fails);

  rd(REG_RUN, data);
  check(data[16] === 1'b0, {what, ": a POST runs after the reset"});
  if (data[15:0] != number_before) begin
    seen = mb_tlm_pkg::POST_KEY_TAKEN;
  end else begin
    rd(FLT_STATUS, data);
    seen = data[MB_SRC_BUSY] ? mb_tlm_pkg::POST_KEY_REFUSED : mb_tlm_pkg::POST_KEY_DROPPED;
  end
  note($sformatf("%s: access %s, lead %0d, outcome %s", what, fails ? "failed" : "ok", lead,
                 seen.name()));
  check(seen == expected, $sformatf("%s: outcome %s, expected %s", what, seen.name(),
                                    expected.name()));

  if (expected == mb_tlm_pkg::POST_KEY_TAKEN) begin
    tlm.register_write(REG_RUN_CTRL, {24'd0, MB_TGT_POST, MB_KEY_START}, 1'b1);
    tlm.post();
    foreach (predicted[s]) predicted[s] = tlm.stage_rec[s];
    rd_check(REG_RUN, {6'd0, mb_tlm_pkg::PORT_JTAG, 8'd0, number_before + 16'd1}, 32'h0301_FFFF,
             {what, ": RUN"});
    lowest = MB_NUM_STAGES;
    for (int s = 0; s < MB_NUM_STAGES; s++) begin
      rd(REG_STAGE0 + 16'(4 * s), data);
      if (data == mb_tlm_pkg::record(MB_ST_ABORTED, MB_UNIT_SEQ, MB_CODE_ABORT_RESET, 8'd0)) begin
        if (lowest == MB_NUM_STAGES) lowest = s;
      end else begin
        check(lowest == MB_NUM_STAGES && data == predicted[s], $sformatf(
              "%s: STAGE%0d is %s, expected %s or ABORTED by the reset", what, s,
              mb_tlm_pkg::record_text(data), mb_tlm_pkg::record_text(predicted[s])));
      end
    end
    rd_check(REG_ABORT, mb_tlm_pkg::abort_record(number_before + 1, lowest, MB_CODE_ABORT_RESET),
             '1, {what, ": ABORT"});
    rd_check(REG_PREV_RUN, 32'(number_before) | mb_tlm_pkg::port_field(mb_tlm_pkg::PORT_APB), '1,
             {what, ": PREV_RUN"});

    // the next POST moves the recovered set and its port into PREV
    tlm.stg_en = 5'b00000;
    seq_configure();
    run_key(MB_TGT_POST);
    wait_post_done(200, done);
    check(done, {what, ": POST after the recovery did not finish"});
    rd_check(REG_RUN, {6'd0, mb_tlm_pkg::PORT_APB, 8'd0, number_before + 16'd2}, 32'h0301_FFFF,
             {what, ": RUN of the next POST"});
    rd_check(REG_PREV_RUN, 32'(number_before + 1) | mb_tlm_pkg::port_field(mb_tlm_pkg::PORT_JTAG),
             '1, {what, ": PREV_RUN of the next POST"});
  end else begin
    tlm.warm_reset();
    check_bank({what, ": start dropped"});
    rd_check(FLT_STATUS, 32'h0, '1, {what, ": fault status"});
    rd_check(REG_STATUS, 32'h0, 32'h0000_00FF, {what, ": STATUS"});
  end
  check(err_n === 1'b1, {what, ": err_n_o low"});
endtask

task automatic test_jtag_frozen_key();
  for (int m = 1; m <= 8; m++) jt_frozen_key_trial(m);
endtask

// OWNER PORT WITH THE TWO KEYS IN NEIGHBOURING CYCLES
// An image key from one port and a self-check key from the other, with the
// APB access cycle from three before to three after the JTAG bus cycle. The
// first request to reach the arbiter is granted and owns the port, so the
// second is refused with BUSY whatever the gap.
task automatic jt_race_trial(input int offset, input bit apb_image);
  mb_tlm_pkg::jtag_update_t outcome;
  mb_tlm_pkg::arb_outcome_t first;
  mb_tlm_pkg::arb_outcome_t second;
  logic [31:0] image_word;
  logic [31:0] check_word;
  logic err;
  int apb_cycle;
  int bus;
  bit apb_first;
  bit image_granted;
  bit check_granted;
  bit owner_jtag;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  string what;

  what = $sformatf("%s image key, %s self-check key, APB access %0d cycles from the JTAG bus cycle",
                   apb_image ? "APB" : "JTAG", apb_image ? "JTAG" : "APB", offset);
  image_word = {24'd0, MB_TGT_IMG, MB_KEY_START};
  check_word = {28'd0, MB_KEY_START};
  apb_cycle = mb_tlm_pkg::JTAG_BUS_CYCLE + offset;
  bus = jt_model.bus_cycle(apb_cycle);
  apb_first = apb_cycle < bus;

  // the model takes the requests in arbiter order
  if (apb_first == apb_image) begin
    first = arb.key(MB_TGT_IMG, !apb_image);
    second = arb.selfcheck(apb_image);
    image_granted = (first == mb_tlm_pkg::ARB_GRANTED);
    check_granted = (second == mb_tlm_pkg::ARB_GRANTED);
  end else begin
    first = arb.selfcheck(apb_image);
    second = arb.key(MB_TGT_IMG, !apb_image);
    check_granted = (first == mb_tlm_pkg::ARB_GRANTED);
    image_granted = (second == mb_tlm_pkg::ARB_GRANTED);
  end
  check(first == mb_tlm_pkg::ARB_GRANTED && second == mb_tlm_pkg::ARB_REFUSED, {what,
        ": model does not refuse the second key"});
  if (!image_granted) tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_IMG));
  if (!check_granted) tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, mb_tlm_pkg::ARB_SELFCHK_ITEM);
  owner_jtag = image_granted ? !apb_image : apb_image;
  tlm.sw_port = owner_jtag;

  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, apb_image ? REG_SELFCHK :
                                                  REG_RUN_CTRL, apb_image ? check_word : image_word),
                      outcome);
    begin
      wait (jtag.request_of == update_index);
      toggle_cycle = cycle;
      @(negedge clk);
      while (cycle < toggle_cycle + apb_cycle - 2) @(negedge clk);
      if (apb_image) begin
        tlm.register_write(REG_RUN_CTRL, image_word, 1'b0);
        apb.write_err(REG_RUN_CTRL, image_word, PROT_PRIV, err);
      end else begin
        apb.write_err(REG_SELFCHK, check_word, PROT_PRIV, err);
      end
      check(err === 1'b0, {what, ": PSLVERR"});
    end
  join
  jt_result(what, 1'b0);
  clocks(mb_tlm_pkg::LB_SELFCHK_CYCLES + 8);
  if (check_granted) arb.done(MB_ENG_LBIST);
  owner_check(what);
  rd_check(REG_STATUS, (32'(check_granted) << ST_CHK_DONE) | (32'h1 << ST_BUSY_REFUSED) |
           (32'(image_granted) << ST_SW_BUSY) | (32'(owner_jtag) << JT_ST_SW_PORT),
           32'h0013_00FC, {what, ": STATUS"});
  check_flt(what);

  if (image_granted) begin
    run_key(MB_TGT_IMG, KEY_STOP);
    arb.stop();
    jt_stopped(what);
  end else begin
    wr(REG_STATUS, 32'h0000_00FF);
  end
  wr(FLT_STATUS, 32'h1 << MB_SRC_BUSY);
  tlm.flt_clear(16'h1 << MB_SRC_BUSY);
endtask

task automatic test_jtag_owner_race();
  jt_begin_locked_phase();
  engines_setup();
  arb = new(BUILD);
  wr(IMG_BASE_REG, 32'h0);
  wr(IMG_LEN_REG, IMG_LONG);
  wr(REG_STATUS, 32'h0000_00FF);
  for (int offset = -3; offset <= 3; offset++) begin
    jt_race_trial(offset, 1'b1);
    jt_race_trial(offset, 1'b0);
  end
  check_flt("owner race");
endtask

// POWER-ON RESET WHILE AN ACCESS CROSSES
// rst_ret_n falls in cycle m from the request toggle. Both toggles start
// over, so the first capture after the reset is ok with zero fields and the
// write is never done after it.
task automatic jt_por_pending_trial(input int m);
  mb_tlm_pkg::jtag_update_t outcome;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  logic [31:0] value;
  string what;

  what = $sformatf("rst_ret_n in cycle %0d", m);
  value = $urandom | 32'h1;
  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_RW_REG, value),
                      outcome);
    begin
      wait (jtag.request_of == update_index);
      toggle_cycle = cycle;
      jt_in_cycle(toggle_cycle, m);
      jtag.check_en = 1'b0;
      power_on_reset();
    end
  join
  jt_model.power_on_reset();
  jtag.lost();
  jtag.five_tms();
  jtag.check_en = 1'b1;
  jt_scan({what, ": first capture"}, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  clocks(20);
  rd_check(JT_RW_REG, 32'h0, '1, {what, ": register after the reset"});
  jt_wr(JT_IRQ_EN, value & 32'h0000_00FF, {what, ": next"});
  jt_rd_check(JT_IRQ_EN, value & 32'h0000_00FF, {what, ": next"});
  jt_rd_check(JT_RW_REG, 32'h0, {what, ": next"});
  wr(JT_IRQ_EN, 32'h0);
endtask

task automatic test_jtag_por_pending();
  jt_begin_locked_phase();
  for (int m = 1; m <= 9; m++) jt_por_pending_trial(m);
  check_flt("power-on reset while pending");
endtask

// READS OF BOTH PORTS IN NEIGHBOURING CYCLES
// Each read keeps its own data and read error, with the APB access cycle
// from three before to three after the JTAG bus cycle.
localparam logic [15:0] JT_SEED0 = 16'h7000;

task automatic jt_read_pair_trial(input logic [15:0] jtag_addr, input logic [15:0] apb_addr,
                                  input int offset, input logic [31:0] values[logic [15:0]]);
  mb_tlm_pkg::jtag_update_t outcome;
  logic [31:0] data;
  logic err;
  int apb_cycle;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  bit apb_error;
  bit jtag_error;
  string what;

  what = $sformatf("JTAG read 0x%04h, APB read 0x%04h, APB access %0d cycles from the JTAG bus cycle",
                   jtag_addr, apb_addr, offset);
  apb_cycle = mb_tlm_pkg::JTAG_BUS_CYCLE + offset;
  apb_error = (apb_addr == JT_SIG0);
  jtag_error = (jtag_addr == JT_SIG0);
  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_READ, jtag_addr, 32'h0),
                      outcome);
    begin
      wait (jtag.request_of == update_index);
      toggle_cycle = cycle;
      @(negedge clk);
      while (cycle < toggle_cycle + apb_cycle - 2) @(negedge clk);
      apb.read(apb_addr, data, err);
    end
  join
  check_eq({what, ": PSLVERR"}, 32'(err), 32'(apb_error));
  check_eq({what, ": APB read data"}, data, apb_error ? 32'h0 : values[apb_addr]);
  jt_result(what, jtag_error, jtag_error ? 32'h0 : values[jtag_addr]);
endtask

task automatic test_jtag_read_pairs();
  logic [31:0] values[logic [15:0]];
  logic [15:0] pairs[6][2] = '{
      '{JT_SIG0, JT_SEED0},
      '{JT_SEED0, JT_SIG0},
      '{JT_SIG0, JT_SIG0},
      '{JT_SEED0, JT_SEED0},
      '{JT_SEED0, JT_RW_REG},
      '{JT_RW_REG, JT_SEED0}
  };
  jt_begin_locked_phase();
  values[JT_SEED0] = $urandom | 32'h1;
  values[JT_RW_REG] = ~values[JT_SEED0];
  wr(JT_SEED0, values[JT_SEED0]);
  wr(JT_RW_REG, values[JT_RW_REG]);
  rd(JT_SEED0, values[JT_SEED0]);
  rd(JT_RW_REG, values[JT_RW_REG]);
  check(values[JT_SEED0] != values[JT_RW_REG], "the two registers read the same");
  foreach (pairs[p])
    for (int offset = -3; offset <= 3; offset++)
      jt_read_pair_trial(pairs[p][0], pairs[p][1], offset, values);
  check_flt("read pairs");
endtask

// GUARDS OF THE REGISTER WINDOWS FROM JTAG
localparam logic [15:0] JT_REP_STATUS = 16'hA004;

task automatic test_jtag_guards();
  logic [31:0] data;
  logic [31:0] rows;
  bit done;

  jt_begin(50.0);
  engines_setup();
  arb = new(BUILD);
  wr(REG_STATUS, 32'h0000_00FF);

  // RUN_CTRL and SELFCHK keep their fields from a JTAG stop key
  jt_wr(REG_RUN_CTRL, {18'd0, 6'h15, 4'd7, KEY_STOP}, "stop key with fields");
  arb.stop();
  rd_check(REG_RUN_CTRL, {18'd0, 6'h15, 4'd7, 4'd0}, '1, "RUN_CTRL after a JTAG write");
  jt_rd_check(REG_RUN_CTRL, {18'd0, 6'h15, 4'd7, 4'd0}, "RUN_CTRL");
  jt_wr(REG_SELFCHK, {27'd0, 1'b1, KEY_STOP}, "self-check stop with FAULT_INS");
  rd_check(REG_SELFCHK, 32'h0000_0010, '1, "SELFCHK after a JTAG write");
  jt_wr(REG_RUN_CTRL, 32'h0, "RUN_CTRL back to zero");
  jt_wr(REG_SELFCHK, 32'h0, "SELFCHK back to zero");

  // read-only fields
  jt_wr(REG_ID, 32'h0, "ID");
  jt_rd_check(REG_ID, jt_id_value(), "ID after a write");
  jt_wr(REG_STATUS, 32'hFFFF_FF00, "STATUS level bits");
  rd_check(REG_STATUS, 32'h0, '1, "STATUS after a write of its level bits");

  // a write to the solution file during a repair load is refused. The load
  // of the small build is shorter than one scan, so the key goes in from APB
  // late in the scan of the write.
  rd(JT_ROWS0, rows);
  check(arb.key(MB_TGT_REPLOAD, 1'b0) == mb_tlm_pkg::ARB_GRANTED, "repair load: model refuses");
  tlm.sw_port = 1'b0;
  fork
    jt_request("ROWS0 during the load", mb_tlm_pkg::JTAG_OP_WRITE, JT_ROWS0, ~rows & JT_ROWS_MASK);
    begin
      wait (jtag.state == mb_tlm_pkg::TAP_SHIFT_DR && jtag.shift_count == 40);
      run_key(MB_TGT_REPLOAD);
      clocks(4);
      rd(JT_REP_STATUS, data);
      check_eq("repair STATUS.BUSY during the load", 32'(data[8]), 32'd1);
    end
  join
  jt_result("ROWS0 during the load", 1'b0);
  jt_rd(JT_REP_STATUS, data, "repair status after the refused write");
  check_eq("repair STATUS.WR_REFUSED after the write", 32'(data[2]), 32'd1);
  lbt_wait_status(ST_SW_DONE, 2 * 42 * MB_NMEM + 2_000, done);
  check(done, "repair load: SW_DONE not set");
  arb.done(MB_ENG_MBIST);
  jt_rd_check(JT_ROWS0, rows, "ROWS0 after the load");
  jt_rd_check(JT_REP_STATUS, 32'h0000_0004, "repair status after the load");
  jt_wr(JT_REP_STATUS, 32'h0000_0004, "WR_REFUSED clear");
  jt_rd_check(JT_REP_STATUS, 32'h0, "repair status after the clear");
  jt_wr(JT_ROWS0, ~rows & JT_ROWS_MASK, "ROWS0 after the load");
  jt_rd_check(JT_ROWS0, ~rows & JT_ROWS_MASK, "ROWS0 written after the load");
  wr(REG_STATUS, 32'h0000_00FF);

  // a target above the repair load from the owner port is ignored
  check(arb.key(4'd9, 1'b1) == mb_tlm_pkg::ARB_IGNORED, "target 9: model does not ignore it");
  jt_key(4'd9);
  wr(IMG_BASE_REG, 32'h0);
  wr(IMG_LEN_REG, IMG_LONG);
  jt_sw_key("JTAG image", MB_TGT_IMG);
  check(arb.key(4'd9, 1'b1) == mb_tlm_pkg::ARB_IGNORED, "target 9 beside the image: model");
  jt_key(4'd9);
  clocks(4);
  rd_check(REG_STATUS, (32'h1 << ST_SW_BUSY) | (32'h1 << JT_ST_SW_PORT), 32'h0013_00FF,
           "target 9 from the owner port");
  jt_key(MB_TGT_IMG, KEY_STOP);
  arb.stop();
  jt_stopped("JTAG image");
  owner_check("guards");
  check_flt("guards");
endtask

// READS ACROSS A WARM RESET
// rst_n falls in cycle m from the request toggle. The read fails when the
// freeze covers its copy edge or its bus cycle, and otherwise returns the
// value from before the reset.
task automatic test_jtag_warm_read();
  jt_begin_locked_phase();
  for (int m = 1; m <= 6; m++) begin
    int unsigned update_index;
    longint unsigned toggle_cycle;
    logic [31:0] value;
    bit fails;
    string what;
    mb_tlm_pkg::jtag_update_t outcome;
    what = $sformatf("read of IRQ_EN, rst_n in cycle %0d", m);
    value = 32'(8'($urandom | 1));
    wr(JT_IRQ_EN, value);
    fails = jt_model.warm_fails(m, jt_model.bus_cycle());
    update_index = jtag.updates + 1;
    fork
      jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_READ, JT_IRQ_EN, 32'h0),
                        outcome);
      begin
        wait (jtag.request_of == update_index);
        toggle_cycle = cycle;
        jt_in_cycle(toggle_cycle, m);
        rst_n = 1'b0;
        clocks(6);
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    tlm.warm_reset();
    clocks(8);
    jt_result(what, fails, fails ? 32'h0 : value);
    rd_check(JT_IRQ_EN, 32'h0, '1, {what, ": register after the reset"});
  end
  check_flt("reads across a warm reset");
endtask

// TCK STOPPED ON THE UPDATE EDGE
// The request toggle flips at the rising edge after the update, so with
// tck stopped right after the update the clk side never sees the request.
task automatic test_jtag_tck_commit();
  mb_tlm_pkg::jtag_update_t outcome;
  logic [48:0] captured;

  jt_begin(50.0);
  wr(JT_IRQ_EN, 32'h0);
  jtag.access_scan(mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_0069),
                   mb_tlm_pkg::JTAG_ACCESS_LEN, captured);
  jt_compare("write before the stop", captured, jt_model.capture());
  outcome = jt_model.update(mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_0069),
                            mb_tlm_pkg::JTAG_ACCESS_LEN);
  check(jtag.request_of != jtag.updates, "toggle edge before the stop");
  clocks(200);
  rd_check(JT_IRQ_EN, 32'h0, '1, "write with tck stopped after its update");
  jtag.idle(1);
  check(jtag.request_of == jtag.updates, "no toggle edge after the stop");
  clocks(12);
  rd_check(JT_IRQ_EN, 32'h0000_0069, '1, "write after the toggle edge");
  jt_result("write after the toggle edge", 1'b0);

  // SW_PORT names the port of the latest run after it ends, up to a warm reset
  engines_setup();
  arb = new(BUILD);
  wr(IMG_BASE_REG, 32'h0);
  wr(IMG_LEN_REG, IMG_LONG);
  jt_sw_key("JTAG image", MB_TGT_IMG);
  clocks(4);
  rd_check(REG_STATUS, (32'h1 << ST_SW_BUSY) | (32'h1 << JT_ST_SW_PORT), 32'h0012_0000,
           "JTAG image: SW_BUSY and SW_PORT");
  jt_key(MB_TGT_IMG, KEY_STOP);
  arb.stop();
  jt_stopped("JTAG image");
  rd_check(REG_STATUS, 32'h1 << JT_ST_SW_PORT, 32'h0012_00FF, "STATUS after the JTAG image");
  warm_reset(6, 40);
  tlm.sw_port = 1'b0;
  rd_check(REG_STATUS, 32'h0, 32'h0012_00FF, "STATUS after the warm reset");
  check_flt("tck stopped on the update edge");
endtask

// MODE OF A JTAG KEY
// jt_attach(tck_ns): the debugger takes the port after a power-on reset
// that another set-up made
task automatic jt_attach(input real tck_ns);
  if (jt_model == null) jt_model = new(BUILD);
  jtag.free_run = 1'b0;
  jtag.set_unlock(1'b1);
  jt_model.power_on_reset();
  jt_measure_clk();
  jtag.set_clock(tck_ns);
  jtag.lost();
  jtag.five_tms();
  jtag.test_reset();
  jt_model.test_reset();
  clocks(4);
endtask

// jt_mem_run(what, transparent): a March keyed from JTAG with RUN_CTRL.MODE
task automatic jt_mem_run(input string what, input bit transparent);
  longint unsigned took;
  for (int m = 0; m < MB_NMEM; m++) mem_destructive[m] = !transparent && mem_model.mem_en[m];
  wr(REG_STATUS, 32'h0000_00FF);
  tlm.reg_status = '0;
  jt_key(MB_TGT_MBIST, MB_KEY_START, {5'd0, transparent});
  mem_wait_idle(mem_model.run_ops() + mem_model.run_slack() + 20_000, what, took);
  figure({what, "_cycles"}, took);
  tlm.reg_status[ST_SW_DONE] = 1'b1;
  if (mem_model.status != MB_ST_PASS) tlm.reg_status[ST_SW_FAIL] = 1'b1;
  mem_model.events(tlm);
  rd_check(REG_STATUS, 32'(tlm.reg_status) | (32'h1 << JT_ST_SW_PORT), 32'h0012_00FF,
           {what, ": STATUS"});
endtask

task automatic test_jtag_key_mode();
  int m;
  logic [31:0] data;
  mem_begin();
  jt_attach(50.0);
  if (BUILD == 1) begin
    // no transparent mode in the small build: a configuration error
    mem_write_config();
    mem_model.run_transparent(0, 0, 16);
    jt_mem_run("transparent_small", 1'b1);
    mem_check_result("transparent_small");
  end else begin
    m = 7;
    mem_fill_random(m);
    mem_stuck(m, 12'h021, 44, ~mem_sb[m][12'h021][44]);
    wr(MBI_TR_MEM, m);
    wr(MBI_TR_ADDR, 12'h010);
    wr(MBI_TR_WORDS, 64);
    mem_model.run_transparent(m, 12'h010, 64);
    jt_mem_run("transparent_stuck", 1'b1);
    mem_check_result("transparent_stuck");
    rd_check(MBI_TR_NEXT, 32'h050, '1, "TR_NEXT after a failing run");
    mem_compare_macro(m, "transparent_stuck");
  end

  // FAULT_INS of a self-check keyed from JTAG
  wr(REG_STATUS, 32'h0000_00FF);
  jt_wr(REG_SELFCHK, {27'd0, 1'b1, MB_KEY_START}, "self-check with fault insertion");
  clocks(mb_tlm_pkg::LB_SELFCHK_CYCLES + 8);
  rd_check(REG_STATUS, 32'h0000_0030 | (32'h1 << JT_ST_SW_PORT), 32'h0013_00FC,
           "self-check with fault insertion: STATUS");
  rd(FLT_STATUS, data);
  check_eq("self-check with fault insertion: SELFCHK source", 32'(data[MB_SRC_SELFCHK]), 32'd1);
endtask

// BANK CLEAR AND POST KEY FROM THE TWO PORTS IN NEIGHBOURING CYCLES
// The bank is either cleared and then begins the test, or begins it and is
// then cleared. Both leave PREV at zero, and they differ in RUN.NUMBER and
// RUN.PORT. As the APB access moves later against the JTAG bus cycle, the
// outcome switches once and never back.
typedef enum int {
  JT_BANK_CLEAR_FIRST,
  JT_BANK_START_FIRST,
  JT_BANK_TORN
} jt_bank_order_t;

task automatic jt_bank_race_trial(input int offset, input bit apb_key, output jt_bank_order_t order);
  mb_tlm_pkg::jtag_update_t outcome;
  logic [31:0] key_word;
  logic [31:0] clear_word;
  logic [31:0] run;
  logic [31:0] prev;
  logic [31:0] data;
  logic [1:0] key_port;
  logic err;
  bit done;
  bit zero_rest;
  int apb_cycle;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  string what;

  what = $sformatf("%s POST key, %s bank clear, APB access %0d cycles from the JTAG bus cycle",
                   apb_key ? "APB" : "JTAG", apb_key ? "JTAG" : "APB", offset);
  key_word = {24'd0, MB_TGT_POST, MB_KEY_START};
  clear_word = {28'd0, MB_KEY_START};
  key_port = apb_key ? mb_tlm_pkg::PORT_APB : mb_tlm_pkg::PORT_JTAG;
  apb_cycle = mb_tlm_pkg::JTAG_BUS_CYCLE + offset;

  jt_begin_locked_phase();
  engines_setup();
  tlm.stg_en = 5'b00000;
  seq_configure();
  post_start_key();
  tlm.post();
  wait_post_done(200, done);
  check(done, {what, ": first POST did not finish"});
  tlm.stg_en = 5'b00001;
  seq_configure();

  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, apb_key ? REG_BANK_CLR :
                                                  REG_RUN_CTRL, apb_key ? clear_word : key_word),
                      outcome);
    begin
      wait (jtag.request_of == update_index);
      toggle_cycle = cycle;
      @(negedge clk);
      while (cycle < toggle_cycle + apb_cycle - 2) @(negedge clk);
      if (apb_key) apb.write_err(REG_RUN_CTRL, key_word, PROT_PRIV, err);
      else apb.write_err(REG_BANK_CLR, clear_word, PROT_PRIV, err);
      check(err === 1'b0, {what, ": PSLVERR"});
    end
  join
  jt_result(what, 1'b0);

  rd(REG_RUN, run);
  rd(REG_PREV_RUN, prev);
  zero_rest = 1'b1;
  for (int s = 0; s < MB_NUM_STAGES; s++) begin
    rd(REG_PREV_STAGE0 + 16'(4 * s), data);
    if (data != 0) zero_rest = 1'b0;
  end
  rd(REG_FIRST, data);
  if (data != 0) zero_rest = 1'b0;
  rd(REG_ABORT, data);
  if (data != 0) zero_rest = 1'b0;
  if (run[16] !== 1'b1 || (prev & 32'h0300_FFFF) != 0 || !zero_rest) order = JT_BANK_TORN;
  else if (run[15:0] == 16'd1 && run[25:24] == key_port) order = JT_BANK_CLEAR_FIRST;
  else if (run[15:0] == 16'd0 && run[25:24] == 2'd0) order = JT_BANK_START_FIRST;
  else order = JT_BANK_TORN;
  note($sformatf("%s: RUN 0x%08h, PREV_RUN 0x%08h, %s", what, run, prev, order.name()));
  check(order != JT_BANK_TORN, $sformatf("%s: bank neither cleared before nor after the start",
                                         what));
endtask

task automatic test_jtag_bank_race();
  jt_bank_order_t order;
  jt_bank_order_t first;
  jt_bank_order_t last;
  jt_bank_order_t previous;
  int switches;
  for (int variant = 0; variant < 2; variant++) begin
    // four cycles either way put the APB access clear of both orders
    first = (variant == 0) ? JT_BANK_START_FIRST : JT_BANK_CLEAR_FIRST;
    last = (variant == 0) ? JT_BANK_CLEAR_FIRST : JT_BANK_START_FIRST;
    switches = 0;
    previous = first;
    for (int offset = -4; offset <= 4; offset++) begin
      jt_bank_race_trial(offset, variant == 0, order);
      if (offset == -4) check(order == first, $sformatf("variant %0d: %s at offset -4", variant,
                                                        order.name()));
      if (offset == 4) check(order == last, $sformatf("variant %0d: %s at offset 4", variant,
                                                      order.name()));
      if (order != previous) switches++;
      previous = order;
    end
    check(switches == 1, $sformatf("variant %0d: order changed %0d times", variant, switches));
  end
endtask

// SCHEDULER ENABLE AND THE OWNER PORT
// An enabled scheduler owns no software run, so the other port may start
// an image run. Once that run is active, the scheduler enable from the
// first port is refused like any other key.
task automatic test_jtag_sched_owner();
  mb_tlm_pkg::arb_outcome_t outcome;
  logic [31:0] sched_on;

  jt_begin(50.0);
  engines_setup();
  arb = new(BUILD);
  wr(IMG_BASE_REG, 32'h0);
  wr(IMG_LEN_REG, IMG_LONG);
  wr(REG_STATUS, 32'h0000_00FF);
  sched_on = (BUILD == 0) ? (32'h1 << ST_SCHED_ON) : 32'h0;

  outcome = arb.key(MB_TGT_SCHED, 1'b0);
  check(outcome == ((BUILD == 0) ? mb_tlm_pkg::ARB_GRANTED : mb_tlm_pkg::ARB_IGNORED),
        $sformatf("scheduler enable: model %s", outcome.name()));
  run_key(MB_TGT_SCHED);
  clocks(4);
  rd_check(REG_STATUS, sched_on, 32'h0016_00FF, "scheduler enabled from APB");

  jt_sw_key("JTAG image with the scheduler on", MB_TGT_IMG);
  clocks(4);
  rd_check(REG_STATUS, sched_on | (32'h1 << ST_SW_BUSY) | (32'h1 << JT_ST_SW_PORT), 32'h0016_00FF,
           "JTAG image with the scheduler on");
  owner_check("JTAG image with the scheduler on");

  check(arb.key(MB_TGT_SCHED, 1'b0) == mb_tlm_pkg::ARB_REFUSED, "APB scheduler enable: model grants");
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_SCHED));
  run_key(MB_TGT_SCHED);
  clocks(4);
  rd_check(REG_STATUS, sched_on | (32'h1 << ST_SW_BUSY) | (32'h1 << ST_BUSY_REFUSED) |
           (32'h1 << JT_ST_SW_PORT), 32'h0016_00FF, "APB scheduler enable refused");
  check_flt("APB scheduler enable refused");

  // a stop from APB ends the run and the scheduler
  run_key(MB_TGT_IMG, KEY_STOP);
  arb.stop();
  jt_stopped("stop from APB");
  rd_check(REG_STATUS, 32'h1 << JT_ST_SW_PORT, 32'h0016_00FF, "after the stop");
  wr(FLT_STATUS, 32'h1 << MB_SRC_BUSY);
  tlm.flt_clear(16'h1 << MB_SRC_BUSY);
  check_flt("scheduler owner");
endtask

// SOFTWARE KEY AT THE END OF A WARM RESET
// rst_n rises in cycle r from the request toggle, so the freeze falls
// after cycle r + 3. For r up to 0 the copy edge is free of the freeze, and
// the key reaches mb_seq in cycle 7, a cycle after the strap is sampled
// (the first cycle of the bank reporting ready, two after the freeze
// falls), so it is granted. The image registers were reset with the block,
// so the run ends at once on its configuration check. For r of 1 the copy
// edge is frozen and the key is lost with the failed access.
task automatic jt_release_key_trial(input int rise);
  mb_tlm_pkg::jtag_update_t outcome;
  int unsigned update_index;
  logic [31:0] data;
  bit fails;
  string what;

  what = $sformatf("JTAG image key, rst_n rises in cycle %0d", rise);
  fails = jt_model.warm_release_fails(rise);
  wr(REG_STATUS, 32'h0000_00FF);
  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, REG_RUN_CTRL,
                                                  {24'd0, MB_TGT_IMG, MB_KEY_START}), outcome);
    begin
      wait (jtag.state == mb_tlm_pkg::TAP_SHIFT_DR && jtag.shift_count == 30);
      @(negedge clk);
      rst_n = 1'b0;
      if (rise <= 0) begin
        wait (jtag.state == mb_tlm_pkg::TAP_UPDATE_DR);
        clocks(4 * (1 + mb_tlm_pkg::JTAG_TOGGLE_EDGES) - 1 + rise);
        @(negedge clk);
      end else begin
        wait (jtag.request_of == update_index);
        jt_in_cycle(cycle, rise);
      end
      rst_n = 1'b1;
    end
  join
  tlm.warm_reset();
  jt_result(what, fails);
  clocks(40);
  rd(REG_STATUS, data);
  if (fails) begin
    check_eq({what, ": STATUS"}, data & 32'h0013_00FF, 32'h0);
  end else begin
    check_eq({what, ": STATUS of a granted run"}, data & 32'h0013_00FF,
             ST_SW_EVENTS | (32'h1 << JT_ST_SW_PORT));
  end
  rd(FLT_STATUS, data);
  check_eq({what, ": BUSY event"}, 32'(data[MB_SRC_BUSY]), 32'd0);
  check_eq({what, ": image configuration event"}, 32'(data[MB_SRC_IMG_CFG]), 32'(!fails));
  wr(FLT_STATUS, 32'h0000_FFFF);
endtask

task automatic test_jtag_release_key();
  jt_begin_locked_phase();
  engines_setup();
  for (int rise = -2; rise <= 1; rise++) jt_release_key_trial(rise);
endtask

// UPDATE AGAINST THE ARRIVING ACKNOWLEDGE
// A write is held pending with clk stopped, and clk starts again a few tck
// edges before the update edge of a second write, so the acknowledge of the
// first reaches tck on either side of that edge. The second update is then
// either accepted or refused with the sticky busy, and the register, the
// next capture and the debugger's view must all tell the same story.
task automatic jt_ack_race_trial(input int lead, output bit accepted);
  mb_tlm_pkg::jtag_update_t outcome;
  logic [48:0] captured;
  logic [48:0] second;
  logic [31:0] value;
  logic [31:0] data;
  int unsigned start;
  string what;

  what = $sformatf("clk restarted %0d tck edges before the update edge", lead);
  value = $urandom;
  wr(JT_RW_REG, ~value);
  wr(JT_IRQ_EN, 32'h0);
  @(negedge clk);
  clk_stopped = 1'b1;
  jt_request({what, ": first write"}, mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_0011);
  jtag.idle(8);

  // Run-Test/Idle to Shift-DR, 49 shifts, then Exit1-DR and Update-DR
  second = mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_RW_REG, value);
  start = jtag.ticks;
  fork
    begin
      jtag.access_scan(second, mb_tlm_pkg::JTAG_ACCESS_LEN, captured);
    end
    begin
      wait (jtag.ticks == start + 3 + 49 + 2 - lead);
      clk_stopped = 1'b0;
    end
  join
  jt_compare({what, ": capture of the second write"}, captured, jt_model.capture());
  jt_wait_ack();
  clocks(20);
  jt_wait_ack();
  rd(JT_RW_REG, data);
  accepted = (data == value);
  check(data == value || data == ~value, {what, ": register torn"});
  rd_check(JT_IRQ_EN, 32'h0000_0011, '1, {what, ": first write"});

  // the model takes the second update on the side the register shows
  if (accepted) begin
    jt_model.complete(1'b0);
    outcome = jt_model.update(second, mb_tlm_pkg::JTAG_ACCESS_LEN);
    jt_model.complete(1'b0);
  end else begin
    outcome = jt_model.update(second, mb_tlm_pkg::JTAG_ACCESS_LEN);
    jt_model.complete(1'b0);
  end
  note($sformatf("%s: %s", what, outcome.name()));
  jt_scan({what, ": next capture"}, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0, 1'b1),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan({what, ": after CLEAR"}, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
endtask

task automatic test_jtag_ack_race();
  int accepted_count;
  int refused_count;
  bit accepted;
  jt_begin(20.0);
  jtag.instruction(mb_tlm_pkg::JTAG_IR_ACCESS);
  accepted_count = 0;
  refused_count = 0;
  for (int lead = 0; lead <= 16; lead++) begin
    jt_ack_race_trial(lead, accepted);
    if (accepted) accepted_count++;
    else refused_count++;
  end
  figure("second_update_accepted", accepted_count);
  figure("second_update_refused", refused_count);
  check(accepted_count != 0 && refused_count != 0, "the sweep did not reach both sides");
  check_flt("acknowledge race");
endtask

// CAPTURE AGAINST THE ARRIVING ACKNOWLEDGE
// A read is held pending with clk stopped, and clk starts again a few tck
// edges before the capture edge. The capture shows busy with zero data, or
// ok with the read data, and never a mix of the two.
task automatic test_jtag_capture_race();
  int busy_count;
  int ok_count;
  jt_begin(20.0);
  jtag.instruction(mb_tlm_pkg::JTAG_IR_ACCESS);
  busy_count = 0;
  ok_count = 0;
  for (int lead = -4; lead <= 12; lead++) begin
    logic [48:0] captured;
    logic [48:0] expected;
    logic [48:0] nop_word;
    int unsigned start;
    string what;
    mb_tlm_pkg::jtag_update_t outcome;
    what = $sformatf("clk restarted %0d tck edges before the capture edge", lead);
    nop_word = mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0);
    @(negedge clk);
    clk_stopped = 1'b1;
    jt_request({what, ": read"}, mb_tlm_pkg::JTAG_OP_READ, REG_ID);

    // 20 idle clocks, Select-DR-Scan, Capture-DR: the 23rd edge captures
    start = jtag.ticks;
    fork
      begin
        jtag.idle(20);
        jtag.access_scan(nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, captured);
      end
      begin
        wait (jtag.ticks == start + 23 - lead);
        clk_stopped = 1'b0;
      end
    join
    expected = jt_model.capture();
    if (captured[1:0] === mb_tlm_pkg::JTAG_BUSY) begin
      busy_count++;
      jt_compare({what, ": busy capture"}, captured, expected);
      outcome = jt_model.update(nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN);
      jt_wait_ack();
      jt_model.complete(1'b0, jt_id_value());
      jt_scan({what, ": next capture"}, nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
    end else begin
      ok_count++;
      jt_model.complete(1'b0, jt_id_value());
      jt_compare({what, ": ok capture"}, captured, jt_model.capture());
      outcome = jt_model.update(nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN);
    end
  end
  figure("captures_busy", busy_count);
  figure("captures_ok", ok_count);
  check(busy_count != 0 && ok_count != 0, "the sweep did not reach both sides");
  check_flt("capture race");
endtask
