// FIXED PHASE
// tck runs at a quarter of clk with its rising edge a quarter period after
// a rising edge of clk, so every update falls in a known clk cycle and the
// crossing takes a known number of cycles.
task automatic jt_begin_locked_phase(input bit osc = 1'b0);
  jt_begin(40.0, -1.0, osc);
  jtag.set_clock(4.0 * jt_clk_ns, jt_clk_ns / 4.0);
endtask

// jt_request_marked(what, word, outcome): the request scan and the clocks up
// to its toggle, at which jtag.request_of takes the scan's update
task automatic jt_request_marked(input string what, input logic [48:0] word,
                                 output mb_tlm_pkg::jtag_update_t outcome);
  jt_scan({what, ": request"}, word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jtag.idle(mb_tlm_pkg::JTAG_TOGGLE_EDGES);
endtask

// jt_in_cycle(toggle_cycle, m): returns in the middle of cycle m counted
// from the request toggle, with toggle_cycle the value of cycle at its edge.
// The count is read at the falling edge, because right after a rising edge
// it has not yet taken that edge.
task automatic jt_in_cycle(input longint unsigned toggle_cycle, input int m);
  do @(negedge clk); while (cycle < toggle_cycle + m - 1);
endtask

// JT1: RESETS ACROSS THE CROSSING OF A WRITE
// rst_n falls in cycle m after the update and stays low for six cycles.
// The write is done whole or fails, and the retained register shows which.
task automatic jt_warm_trial(input string what, input int m, input logic [15:0] addr,
                             input logic [31:0] mask);
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] data;
  bit fails;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  mb_tlm_pkg::jtag_update_t outcome;

  rd(addr, old_value);
  new_value = ($urandom ^ old_value) & mask;
  if (new_value == (old_value & mask)) new_value = ~old_value & mask;
  fails = jt_model.warm_fails(m, jt_model.bus_cycle());
  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, addr, new_value),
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
  jt_result(what, fails);
  rd(addr, data);
  check_eq({what, ": register after the reset"}, data, fails ? old_value : new_value);
endtask

// trst_n_i falls in cycle m after the update and stays low for eight cycles.
task automatic jt_trst_trial(input string what, input int m, input logic [15:0] addr,
                             input logic [31:0] mask);
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] data;
  bit fails;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  mb_tlm_pkg::jtag_update_t outcome;

  rd(addr, old_value);
  new_value = ~old_value & mask;
  fails = jt_model.level_at_copy(m);
  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, addr, new_value),
                      outcome);
    begin
      wait (jtag.request_of == update_index);
      toggle_cycle = cycle;
      jt_in_cycle(toggle_cycle, m);
      jtag.pins.trst_n = 1'b0;
    end
  join
  // the scan's last clock may have passed in reset; the debugger starts over
  clocks(8);
  jtag.test_reset(jtag.period_ns);
  jt_model.test_reset();
  jt_result(what, fails);
  rd(addr, data);
  check_eq({what, ": register after trst_n_i"}, data, fails ? old_value : new_value);
endtask

// trst_n_i pulsed low before the toggle edge of a write cancels it: no
// register change and no acknowledge, and the next capture still gives the
// read before it. A pulse in cycle m after the toggle edge lets the write
// complete or fail whole by the copy-edge rule. Either way the write is then
// repeated.
task automatic jt_trst_pulse_trial(input string what, input int m, input logic [15:0] addr,
                                   input logic [31:0] mask);
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [48:0] captured;
  logic [48:0] expected;
  logic [48:0] nop_word;
  logic [13:0] prior_addr;
  bit fails;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  mb_tlm_pkg::jtag_update_t outcome;

  rd(addr, old_value);
  new_value = ~old_value & mask;
  nop_word = mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0);
  jt_rd_check(REG_ID, jt_id_value(), {what, ": read before"});
  prior_addr = jt_model.held_addr;
  update_index = jtag.updates + 1;

  if (m == 0) begin
    // The scan returns at the falling edge after the update edge, and the
    // pulse ends a quarter period before the next rising edge.
    jt_scan({what, ": request"}, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, addr, new_value),
            mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
    check(outcome == mb_tlm_pkg::UPD_ACCEPTED, $sformatf("%s: model update %s", what, outcome.name()));
    jtag.test_reset(jtag.period_ns / 4.0);
    jt_model.cancel();
    check(jtag.request_of != update_index, {what, ": toggle edge before the pulse ended"});
    fails = 1'b1;
  end else begin
    fails = jt_model.level_at_copy(m);
    fork
      jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, addr, new_value),
                        outcome);
      begin
        wait (jtag.request_of == update_index);
        toggle_cycle = cycle;
        jt_in_cycle(toggle_cycle, m);
        jtag.test_reset(2.0 * jt_clk_ns);
      end
    join
    jt_model.test_reset();
  end

  // result, past the latest acknowledge
  jt_wait_ack();
  if (m == 0) begin
    expected = jt_model.capture();
    jtag.access_scan(nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, captured);
    if (captured[15:2] === prior_addr) expected[15:2] = prior_addr;
    jt_compare({what, ": capture after trst_n_i"}, captured, expected);
    outcome = jt_model.update(nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN);
    rd_check(addr, old_value, '1, {what, ": register after the cancelled write"});
  end else begin
    jt_model.complete(fails);
    jt_scan({what, ": result"}, nop_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
    rd_check(addr, fails ? old_value : new_value, '1, {what, ": register after trst_n_i"});
  end

  // the write again
  new_value = ~new_value & mask;
  jt_wr(addr, new_value, {what, ": repeated"});
  rd_check(addr, new_value, '1, {what, ": register after the repeated write"});
endtask

// jt_short_post(): a keyed POST with every stage disabled
task automatic jt_short_post();
  bit done;
  tlm.stg_en = 5'b00000;
  seq_configure();
  post_start_key();
  tlm.post();
  wait_post_done(200, done);
  check(done, "POST with every stage disabled did not finish");
endtask

task automatic test_jtag_reset_sweep();
  logic [31:0] rows;
  jt_begin_locked_phase();
  engines_setup();
  jt_short_post();

  for (int m = 1; m <= 6; m++) begin
    jt_warm_trial($sformatf("rst_n in cycle %0d, ROWS0", m), m, JT_ROWS0, JT_ROWS_MASK);
  end
  // a request made and answered inside a long warm reset fails
  rd(JT_ROWS0, rows);
  @(negedge clk);
  rst_n = 1'b0;
  jt_request("write inside a warm reset", mb_tlm_pkg::JTAG_OP_WRITE, JT_ROWS0, ~rows & JT_ROWS_MASK);
  jt_result("write inside a warm reset", 1'b1);
  @(negedge clk);
  rst_n = 1'b1;
  tlm.warm_reset();
  clocks(8);
  jt_rd_check(JT_ROWS0, rows, "after the write inside a warm reset");

  for (int m = 1; m <= 4; m++) jt_trst_trial($sformatf("trst_n_i in cycle %0d, IRQ_EN", m), m,
                                              JT_IRQ_EN, 32'h0000_00FF);
  jt_trst_trial("trst_n_i in cycle 2, ROWS0", 2, JT_ROWS0, JT_ROWS_MASK);

  // trst_n_i pulses before and after the toggle edge
  jt_trst_pulse_trial("trst_n_i pulse before the toggle edge, IRQ_EN", 0, JT_IRQ_EN, 32'h0000_00FF);
  jt_trst_pulse_trial("trst_n_i pulse before the toggle edge, ROWS0", 0, JT_ROWS0, JT_ROWS_MASK);
  for (int m = 1; m <= mb_tlm_pkg::JTAG_SAMPLE_EDGE + 1; m++)
    jt_trst_pulse_trial($sformatf("trst_n_i pulse in cycle %0d, IRQ_EN", m), m, JT_IRQ_EN,
                        32'h0000_00FF);

  // a bank clear cut by the warm reset is done whole or not at all
  for (int m = 2; m <= 4; m++) begin
    logic [31:0] data;
    bit fails;
    int unsigned update_index;
    longint unsigned toggle_cycle;
    string what;
    mb_tlm_pkg::jtag_update_t outcome;
    what = $sformatf("bank clear, rst_n in cycle %0d", m);
    if (tlm.run_number == 0) jt_short_post();
    fails = jt_model.warm_fails(m, jt_model.bus_cycle());
    update_index = jtag.updates + 1;
    fork
      jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, REG_BANK_CLR,
                                                    {28'd0, MB_KEY_START}), outcome);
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
    if (!fails) tlm.register_write(REG_BANK_CLR, {28'd0, MB_KEY_START}, 1'b1);
    clocks(8);
    jt_result(what, fails);
    check_bank(what);
  end
  check_flt("reset sweep");
endtask

// JT2: UPDATES WITH CLK STOPPED
task automatic test_jtag_clk_stopped();
  mb_tlm_pkg::jtag_update_t outcome;
  logic [4:0] captured_ir;
  logic [127:0] captured;
  logic [31:0] first_value;
  logic [31:0] second_value;

  jt_begin(50.0);
  first_value = $urandom;
  second_value = ~first_value;
  wr(JT_RW_REG, 32'h0);
  wr(JT_IRQ_EN, 32'h0);
  @(negedge clk);
  clk_stopped = 1'b1;

  jt_request("first write with clk stopped", mb_tlm_pkg::JTAG_OP_WRITE, JT_RW_REG, first_value);
  jtag.idle(40);
  jt_scan("second write with clk stopped", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE,
                                                                   JT_IRQ_EN, second_value),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check(outcome == mb_tlm_pkg::UPD_STICKY, $sformatf("model: second update %s", outcome.name()));
  jt_scan("third write with clk stopped", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_READ,
                                                                  REG_ID, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check(outcome == mb_tlm_pkg::UPD_DROPPED, $sformatf("model: third update %s", outcome.name()));
  jtag.idle(40);

  // IDCODE and BYPASS need no clk
  jtag.five_tms();
  jt_check_idcode("clk stopped");
  jtag.scan_ir(mb_tlm_pkg::JTAG_IR_BYPASS, captured_ir);
  jtag.scan_dr(128'h5, 4, captured);
  check_eq("BYPASS with clk stopped", captured[3:0], 4'b1010);

  // clk back: the first write is done once, the others never
  clk_stopped = 1'b0;
  clocks(2);
  jt_wait_ack();
  jt_model.complete(1'b0);
  jt_scan("sticky busy after clk resumes", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0,
                                                                   32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  rd_check(JT_RW_REG, first_value, '1, "first write with clk stopped");
  rd_check(JT_IRQ_EN, 32'h0, '1, "second write with clk stopped");

  // CLEAR, then the status of the first write
  jt_scan("CLEAR", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'hFF, 1'b1),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check(outcome == mb_tlm_pkg::UPD_CLEAR, $sformatf("model: CLEAR %s", outcome.name()));
  jt_scan("after CLEAR", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  rd_check(JT_IRQ_EN, 32'h0, '1, "CLEAR with a write op performed nothing");
  jt_wr(JT_IRQ_EN, 32'h0000_0011, "after CLEAR");
  rd_check(JT_IRQ_EN, 32'h0000_0011, '1, "write after CLEAR");

  // A no-operation update while pending sets no sticky busy, and trst_n_i
  // clears the sticky busy but keeps the pending access.
  @(negedge clk);
  clk_stopped = 1'b1;
  jt_request("write before trst_n_i", mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_0022);
  jt_scan("no-operation while pending", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_scan("read while pending", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_READ, REG_ID, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check(outcome == mb_tlm_pkg::UPD_STICKY, $sformatf("model: read while pending %s", outcome.name()));
  jt_bad_scan("48 bits with the sticky busy", 48, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0,
                                                                       32'h0));
  jtag.test_reset();
  jt_model.test_reset();
  jt_bad_scan("50 bits while pending", 50, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0,
                                                               32'h0));
  jt_scan("pending after trst_n_i", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  clk_stopped = 1'b0;
  jt_result("write before trst_n_i", 1'b0);
  rd_check(JT_IRQ_EN, 32'h0000_0022, '1, "write before trst_n_i");
  check_flt("clk stopped");
endtask

// JT3: SCANS OF THE WRONG LENGTH
task automatic jt_bad_scan(input string what, input int length, input logic [48:0] word);
  mb_tlm_pkg::jtag_update_t outcome;
  jt_scan(what, word, length, outcome);
  check(outcome == mb_tlm_pkg::UPD_BAD_SCAN, $sformatf("model: %s %s", what, outcome.name()));
  jt_scan({what, ": next capture"}, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
endtask

task automatic test_jtag_bad_scan();
  logic [48:0] write_word;
  logic [48:0] stop_word;
  logic [127:0] captured;
  mb_tlm_pkg::jtag_update_t outcome;

  jt_begin(50.0);
  wr(JT_IRQ_EN, 32'h0);
  jt_rd_check(REG_ID, jt_id_value(), "before");
  write_word = mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_00FF);
  stop_word = mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, REG_RUN_CTRL,
                                    {24'd0, MB_TGT_POST, KEY_STOP});
  jt_bad_scan("48 bits", 48, write_word);
  jt_bad_scan("50 bits", 50, write_word);
  jt_bad_scan("1 bit", 1, write_word);
  jt_bad_scan("no shift", 0, write_word);
  jt_bad_scan("97 bits", 97, write_word);
  rd_check(JT_IRQ_EN, 32'h0, '1, "wrong-length writes performed nothing");

  // Five TMS-high clocks out of Shift-DR pass Update-DR with a short count.
  jtag.instruction(mb_tlm_pkg::JTAG_IR_ACCESS);
  jtag.scan_dr({79'd0, stop_word}, 30, captured, -1, 2, 1'b0);
  jtag.five_tms();
  outcome = jt_model.update(stop_word, 30);
  jt_scan("after the TMS recovery", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  rd_check(REG_STATUS, 32'h0, 32'h0003_00FF, "no key from the recovery");

  // the full length through Pause-DR is one good scan
  jt_scan("write through Pause-DR", write_word, mb_tlm_pkg::JTAG_ACCESS_LEN, outcome, 20);
  check(outcome == mb_tlm_pkg::UPD_ACCEPTED, "model: paused scan not accepted");
  jt_result("write through Pause-DR", 1'b0);
  rd_check(JT_IRQ_EN, 32'h0000_00FF, '1, "write through Pause-DR");

  // no-operation codes and a bad scan while an access is pending
  jt_scan("op 3", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP3, JT_IRQ_EN, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  jt_request("read before a bad scan", mb_tlm_pkg::JTAG_OP_READ, JT_IRQ_EN);
  jt_wait_ack();
  jt_model.complete(1'b0, 32'h0000_00FF);
  jt_bad_scan("48 bits after a read", 48, write_word);
  rd_check(JT_IRQ_EN, 32'h0000_00FF, '1, "after the bad scans");

  // trst_n_i clears the bad-scan flag before its capture
  jt_scan("50 bits before trst_n_i", write_word, 50, outcome);
  jtag.test_reset();
  jt_model.test_reset();
  jt_scan("capture after trst_n_i", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0),
          mb_tlm_pkg::JTAG_ACCESS_LEN, outcome);
  check_flt("bad scans");
endtask

// BUS ORDER AGAINST APB
// An APB transfer posted right after the edge that ends cycle j from the
// request toggle has its access cycle in j + 2. Both write the same register, or
// JTAG reads it while APB writes.
task automatic jt_order_trial(input int posted, input bit jtag_reads);
  logic [31:0] old_value;
  logic [31:0] apb_value;
  logic [31:0] jtag_value;
  logic [31:0] data;
  int apb_cycle;
  int bus;
  int unsigned update_index;
  string what;
  mb_tlm_pkg::jtag_update_t outcome;

  what = $sformatf("APB write posted after cycle %0d, JTAG %s", posted, jtag_reads ? "read" : "write");
  old_value = $urandom;
  apb_value = $urandom;
  jtag_value = ~apb_value;
  wr(JT_RW_REG, old_value);
  apb_cycle = jt_model.apb_access_cycle(posted);
  bus = jt_model.bus_cycle(apb_cycle);
  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(jtag_reads ? mb_tlm_pkg::JTAG_OP_READ :
                                                  mb_tlm_pkg::JTAG_OP_WRITE, JT_RW_REG,
                                                  jtag_value), outcome);
    begin
      wait (jtag.request_of == update_index);
      repeat (posted) @(posedge clk);
      wr(JT_RW_REG, apb_value);
    end
  join
  if (jtag_reads) begin
    jt_result(what, 1'b0, (apb_cycle < bus) ? apb_value : old_value);
    rd_check(JT_RW_REG, apb_value, '1, {what, ": register"});
  end else begin
    jt_result(what, 1'b0);
    rd_check(JT_RW_REG, (bus > apb_cycle) ? jtag_value : apb_value, '1, {what, ": register"});
  end
endtask

task automatic test_jtag_order();
  jt_begin_locked_phase();
  for (int j = 0; j <= 7; j++) begin
    jt_order_trial(j, 1'b0);
    jt_order_trial(j, 1'b1);
  end
  check_flt("bus order");
endtask

// RESETS IN MID-TRAFFIC
// The traffic loop is the only user of the APB master while it runs, and a
// transfer it holds across a reset is the first one after it.
bit jt_traffic_on;
bit jt_traffic_busy;
int unsigned jt_apb_transfers;

task automatic jt_apb_traffic();
  logic [31:0] data;
  logic err;
  jt_traffic_busy = 1'b1;
  while (jt_traffic_on) begin
    if (rst_ret_n !== 1'b1) begin
      @(posedge clk);
      continue;
    end
    apb.read(REG_ID, data, err);
    if (rst_n === 1'b1 && rst_ret_n === 1'b1) begin
      check(err === 1'b0, "PSLVERR of a read under traffic");
      check_eq("ID under traffic", data, jt_id_value());
    end
    if (!jt_traffic_on) break;
    apb.write_err(IMG_LEN_REG, $urandom, PROT_PRIV, err);
    jt_apb_transfers++;
  end
  jt_traffic_busy = 1'b0;
endtask

// An access in the first tck cycle after trst_n_i rises, and in the first
// clk cycle after the warm reset ends.
task automatic test_jtag_reset_traffic();
  logic [48:0] captured;
  logic [31:0] data;
  logic err;
  int unsigned update_index;
  longint unsigned por_start;
  mb_tlm_pkg::jtag_update_t outcome;

  jt_begin_locked_phase();
  apb.check_timing = 1'b0;

  // trst_n_i alone, in the middle of a scan; the scan runs on into the
  // reset, and the next access starts at the first tck edge after it
  jt_traffic_on = 1'b1;
  fork
    jt_apb_traffic();
    begin
      jt_wr(JT_IRQ_EN, 32'h0000_0003, "before trst_n_i");
      fork
        jtag.access_scan(mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN, 32'h0000_00F0),
                         mb_tlm_pkg::JTAG_ACCESS_LEN, captured);
        begin
          wait (jtag.state == mb_tlm_pkg::TAP_SHIFT_DR && jtag.shift_count == 20);
          @(negedge tck);
          jtag.pins.trst_n = 1'b0;
        end
      join
      jtag.test_reset(jtag.period_ns / 2.0);
      jt_model.test_reset();
      jt_rd_check(JT_IRQ_EN, 32'h0000_0003, "first access after trst_n_i");
      jt_traffic_on = 1'b0;
    end
  join
  rd_check(JT_IRQ_EN, 32'h0000_0003, '1, "the write cut by trst_n_i");

  note("warm resets");
  // rst_n falls late in a request scan. Rising in the cycle before the
  // request toggle puts the copy in the first cycle without the freeze;
  // rising a cycle later puts it in the freeze. The rise in cycle 0 is timed from
  // the edge into Update-DR, one tck period (four clk cycles) before the
  // update edge.
  for (int rise = 0; rise <= 1; rise++) begin
    string what;
    bit fails;
    what = $sformatf("rst_n rises in cycle %0d", rise);
    fails = jt_model.warm_release_fails(rise);
    jt_traffic_on = 1'b1;
    update_index = jtag.updates + 1;
    fork
      jt_apb_traffic();
      jt_request_marked(what, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_IRQ_EN,
                                                    32'h0000_0050 + rise), outcome);
      begin
        wait (jtag.state == mb_tlm_pkg::TAP_SHIFT_DR && jtag.shift_count == 44);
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
        jt_traffic_on = 1'b0;
        wait (!jt_traffic_busy);
        apb.read(REG_ID, data, err);
        check(err === 1'b0, {what, ": PSLVERR of an APB read after the reset"});
        check_eq({what, ": APB read after the reset"}, data, jt_id_value());
      end
    join
    tlm.warm_reset();
    jt_result(what, fails);
    rd_check(JT_IRQ_EN, fails ? 32'h0 : 32'h0000_0050 + rise, '1, {what, ": register"});
    jt_rd_check(REG_ID, jt_id_value(), {what, ": next access"});
  end

  note("power-on reset");
  // power-on reset in mid-traffic: both sides start over. The tck side
  // leaves reset two rising edges after rst_ret_n rises, and the access
  // starts at the third.
  jt_traffic_on = 1'b1;
  fork
    jt_apb_traffic();
    begin
      fork
        jtag.access_scan(mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_RW_REG, 32'h1234_5678),
                         mb_tlm_pkg::JTAG_ACCESS_LEN, captured);
        begin
          wait (jtag.state == mb_tlm_pkg::TAP_SHIFT_DR && jtag.shift_count == 44);
          @(negedge clk);
          jtag.check_en = 1'b0;
          rst_ret_n = 1'b0;
          por_start = cycle;
          clocks(6);
        end
      join
      @(negedge clk);
      rst_ret_n = 1'b1;
      jt_traffic_on = 1'b0;
    end
  join
  figure("jtag_por_cycles", cycle - por_start);
  tlm.power_on_reset();
  jt_model.power_on_reset();
  jtag.lost();
  jtag.idle(2);
  jtag.check_en = 1'b1;
  jt_rd_check(REG_ID, jt_id_value(), "first access after the power-on reset");
  jt_rd_check(JT_RW_REG, 32'h0, "register after the power-on reset");
  apb.check_timing = 1'b1;
  check(jt_apb_transfers != 0, "no APB traffic");
  clocks(40);
  check_flt("resets in traffic");
endtask

// TCK STOPPED IN MID-ACCESS
task automatic test_jtag_tck_stop();
  mb_tlm_pkg::jtag_update_t outcome;
  logic [31:0] value;

  jt_begin(40.0);
  value = $urandom;

  // stopped low and high in Shift-DR, and high in Pause-DR
  jt_scan("tck stopped low in Shift-DR", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_WRITE, JT_RW_REG,
                                                                value), mb_tlm_pkg::JTAG_ACCESS_LEN,
          outcome, -1, 24, 3000.0, 1'b0);
  jt_result("tck stopped low in Shift-DR", 1'b0);
  jt_scan("tck stopped high in Shift-DR", mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_READ, JT_RW_REG,
                                                                 32'h0), mb_tlm_pkg::JTAG_ACCESS_LEN,
          outcome, 30, 10, 2000.0, 1'b1);
  jt_result("tck stopped high in Shift-DR", 1'b0, value);

  // stopped while the access crosses: it completes, and the acknowledge
  // arrives once tck runs again
  jt_request("tck stopped while pending", mb_tlm_pkg::JTAG_OP_WRITE, JT_RW_REG, ~value);
  jtag.stop(2000.0, 1'b0);
  rd_check(JT_RW_REG, ~value, '1, "write done with tck stopped");
  jt_result("tck stopped while pending", 1'b0);
  jt_request("tck stopped high in Run-Test/Idle", mb_tlm_pkg::JTAG_OP_READ, JT_RW_REG);
  jtag.stop(2000.0, 1'b1);
  jt_result("tck stopped high in Run-Test/Idle", 1'b0, ~value);

  // the frequency changes between scans
  jtag.set_clock(300.0);
  jt_rd_check(JT_RW_REG, ~value, "after the period change");
  jtag.set_clock(23.0, 3.0);
  jt_rd_check(REG_ID, jt_id_value(), "after the phase change");
  check_flt("tck stops");
endtask
