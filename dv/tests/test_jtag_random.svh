// APB AND JTAG TOGETHER
bit jr_on;
bit jr_trace = $test$plusargs("JR_TRACE");
bit jr_monitor_on;
bit jr_exact;  // update edges at a fixed phase of clk, so the bus cycle is known
int jr_lookup[int];  // register index by address
int jr_writable[$];
int jr_readable[$];
int jr_window_regs[16][$];
int jr_window_writable[16][$];
int jr_windows[$];  // mapped windows

// JTAG ACCESS FROM REQUEST TO BUS CYCLE
bit jr_armed;  // the next update carries this request
bit jr_flight;  // from the request scan to the acknowledge
logic [1:0] jr_op;
int jr_reg;
logic [31:0] jr_data;
bit jr_waiting;
longint unsigned jr_bus_cycle;
bit jr_logged;
logic [31:0] jr_expect;
bit jr_expect_error;

// APB READS IN FLIGHT
logic [31:0] jr_apb_expect[$];
bit jr_apb_error[$];

// NEIGHBOURING BUS CYCLES
longint unsigned jr_apb_cycle;
int jr_apb_reg;
bit jr_apb_write;
longint unsigned jr_jtag_cycle;
int jr_jtag_reg;
bit jr_jtag_write;
int unsigned jr_adjacent;
int unsigned jr_adjacent_window;
int unsigned jr_adjacent_register;
int unsigned jr_clear_pairs;  // a write-one-to-clear and a read of the same register
int unsigned jr_adjacent_kind[4];  // same window: read-read, read-write, write-read, write-write
int unsigned jr_window_pairs[16];
int unsigned jr_moved;  // JTAG bus cycles pushed back by an APB access cycle
int unsigned jr_jtag_accesses;
int unsigned jr_apb_accesses;
int unsigned jr_access_events;

// REGISTER TABLE
// The random traffic writes every read-write and write-one-to-clear
// register except the two key registers, and reads every register.
function automatic bit jr_event_reg(input int i);
  logic [15:0] addr;
  addr = reg_map.regs[i].addr;
  return addr == REG_STATUS || addr == FLT_STATUS || addr == FLT_CAUSE || addr == FLT_FIRST ||
      addr == FLT_FIRST_TIME || addr == FLT_COUNT0;
endfunction

function automatic bit jr_can_write(input int i);
  logic [15:0] addr;
  addr = reg_map.regs[i].addr;
  if (addr == REG_RUN_CTRL || addr == REG_SELFCHK) return 1'b0;
  return reg_map.regs[i].writable != 0 || reg_map.regs[i].w1c != 0;
endfunction

task automatic jr_setup();
  int first_time;
  regs_setup();
  regs_take_stale();
  jr_lookup.delete();
  jr_writable.delete();
  jr_readable.delete();
  foreach (jr_window_regs[w]) jr_window_regs[w].delete();
  foreach (jr_window_writable[w]) jr_window_writable[w].delete();
  jr_windows.delete();
  foreach (reg_map.regs[i]) begin
    jr_lookup[int'(reg_map.regs[i].addr)] = i;
    jr_readable.push_back(i);
    jr_window_regs[reg_map.regs[i].addr[15:12]].push_back(i);
    if (jr_can_write(i)) begin
      jr_writable.push_back(i);
      jr_window_writable[reg_map.regs[i].addr[15:12]].push_back(i);
    end
  end
  foreach (jr_window_regs[w]) if (jr_window_regs[w].size() != 0) jr_windows.push_back(w);

  // FIRST_TIME takes a cycle stamp from each access event
  first_time = jr_lookup[int'(FLT_FIRST_TIME)];
  reg_map.regs[first_time].known = '0;
  figure("random_registers_written", jr_writable.size());
  figure("random_registers_read", jr_readable.size());
endtask

function automatic int jr_find(input logic [15:0] addr);
  if (!jr_lookup.exists(int'(addr))) return -1;
  return jr_lookup[int'(addr)];
endfunction

function automatic logic [31:0] jr_value(input int i);
  case ($urandom_range(7))
    0: return '0;
    1: return '1;
    2: return ~reg_value[i];
    default: return $urandom;
  endcase
endfunction

function automatic void jr_write_effect(input int i, input logic [31:0] value);
  mb_tlm_pkg::reg_desc_t desc;
  desc = reg_map.regs[i];
  if (desc.w1c != 0) reg_value[i] = reg_value[i] & ~(value & desc.w1c);
  else if (desc.writable != 0) reg_value[i] = reg_map.stored(desc, value);
endfunction

// jr_access_event(addr): what an unprivileged write leaves in windows 0 and 2
function automatic void jr_access_event(input logic [15:0] addr);
  int status;
  int flt_status;
  int first;
  int count;
  status = jr_find(REG_STATUS);
  flt_status = jr_find(FLT_STATUS);
  first = jr_find(FLT_FIRST);
  count = jr_find(FLT_COUNT0);
  reg_value[status][ST_ACCESS_ERR] = 1'b1;
  reg_value[flt_status][MB_SRC_ACCESS] = 1'b1;
  if (reg_value[count][7:0] != 8'hFF) reg_value[count] = reg_value[count] + 32'd1;  // source 0 in bits [7:0]
  if (!reg_value[first][31])
    reg_value[first] = {1'b1, 7'h00, 8'(addr[15:12]), MB_CODE_ACCESS, 4'h0, 4'(MB_SRC_ACCESS)};
endfunction

// BUS MONITOR
// Every register of the map is kept in reg_value, and each access changes
// it in the cycle the access takes the register bus: APB in its first
// access cycle, seen on the pins, and JTAG in its bus cycle. JTAG cycles
// are counted as in the model, cycle 1 holding the tck edge that flips the
// request toggle. The counter reads T in that cycle, so it reads
// T + JTAG_BUS_CYCLE - 1 in the bus cycle.
function automatic void jr_pair(input int first_reg, input bit first_write, input int second_reg,
                                input bit second_write);
  int window;
  if (first_reg < 0 || second_reg < 0) return;
  jr_adjacent++;
  window = reg_map.regs[first_reg].addr[15:12];
  if (window != reg_map.regs[second_reg].addr[15:12]) return;
  jr_adjacent_window++;
  jr_window_pairs[window]++;
  jr_adjacent_kind[{first_write, second_write}]++;
  if (first_reg != second_reg) return;
  jr_adjacent_register++;
  if (reg_map.regs[first_reg].w1c != 0 && first_write != second_write) jr_clear_pairs++;
endfunction

function automatic void jr_apb_access(input longint unsigned now);
  int i;
  bit effective;
  i = jr_find(paddr);
  effective = pwrite === 1'b1 && pprot[0] === 1'b1 && pstrb === 4'hF;
  if (pwrite !== 1'b1) begin
    jr_apb_expect.push_back((i >= 0) ? reg_value[i] : '0);
    jr_apb_error.push_back((i >= 0) ? reg_map.regs[i].read_error : 1'b1);
  end else if (effective && i >= 0) begin
    jr_write_effect(i, pwdata);
  end
  jr_apb_accesses++;
  if (jr_trace)
    $display("tb: [%0d] bus: APB %s%s 0x%04h data 0x%08h, holds 0x%08h", now,
             pwrite ? "write" : "read", (pwrite && !effective) ? " refused" : "", paddr,
             pwrite ? pwdata : '0, (i >= 0) ? reg_value[i] : '0);
  if (pwrite === 1'b1 && !effective) i = -1;
  if (jr_jtag_cycle + 1 == now) jr_pair(jr_jtag_reg, jr_jtag_write, i, pwrite === 1'b1);
  jr_apb_cycle = now;
  jr_apb_reg = i;
  jr_apb_write = (pwrite === 1'b1);
endfunction

function automatic void jr_jtag_access(input longint unsigned now);
  bit write;
  write = (jr_op == mb_tlm_pkg::JTAG_OP_WRITE);
  if (write) begin
    jr_write_effect(jr_reg, jr_data);
  end else begin
    jr_expect = reg_value[jr_reg];
    jr_expect_error = reg_map.regs[jr_reg].read_error;
  end
  jr_logged = 1'b1;
  jr_waiting = 1'b0;
  jr_jtag_accesses++;
  if (jr_trace)
    $display("tb: [%0d] bus: JTAG %s 0x%04h data 0x%08h, holds 0x%08h", now,
             write ? "write" : "read", reg_map.regs[jr_reg].addr, jr_data, reg_value[jr_reg]);
  if (jr_apb_cycle + 1 == now) jr_pair(jr_apb_reg, jr_apb_write, jr_reg, write);
  jr_jtag_cycle = now;
  jr_jtag_reg = jr_reg;
  jr_jtag_write = write;
endfunction

// At each rising edge of clk the pins still hold the cycle that ends there.
task automatic jr_monitor();
  logic was_enabled;
  int unsigned requests_seen;
  was_enabled = 1'b0;
  requests_seen = jtag.requests;
  jr_apb_cycle = 0;
  jr_jtag_cycle = 0;
  while (jr_monitor_on) begin
    bit apb_first;
    @(posedge clk);
    apb_first = psel === 1'b1 && penable === 1'b1 && was_enabled !== 1'b1;
    was_enabled = penable;

    // request toggle inside the cycle that ends here
    if (jtag.requests != requests_seen) begin
      requests_seen = jtag.requests;
      if (jr_armed) begin
        check(!jr_waiting, "JTAG request updated before the previous one reached the bus");
        jr_armed = 1'b0;
        jr_waiting = 1'b1;
        jr_logged = 1'b0;
        jr_bus_cycle = cycle + mb_tlm_pkg::JTAG_BUS_CYCLE - 1;
      end
    end

    if (apb_first) begin
      if (jr_waiting && cycle == jr_bus_cycle) begin
        jr_bus_cycle++;
        jr_moved++;
      end
      jr_apb_access(cycle);
    end else if (jr_waiting && cycle == jr_bus_cycle) begin
      jr_jtag_access(cycle);
    end
  end
endtask

// JTAG MASTER
// One scan per access: each request captures the result of the one before,
// which has been acknowledged by then.
task automatic jr_scan(input string what, input logic [48:0] word, input logic [31:0] known,
                       output mb_tlm_pkg::jtag_update_t outcome);
  logic [48:0] captured;
  logic [48:0] expected;
  expected = jt_model.capture();
  jtag.access_scan(word, mb_tlm_pkg::JTAG_ACCESS_LEN, captured);
  captured[47:16] = captured[47:16] & known;
  expected[47:16] = expected[47:16] & known;
  jt_compare(what, captured, expected);
  outcome = jt_model.update(word, mb_tlm_pkg::JTAG_ACCESS_LEN);
endtask

task automatic jr_jtag_master(input int unsigned count);
  mb_tlm_pkg::jtag_update_t outcome;
  logic [31:0] known;
  string what;
  string previous;
  known = '1;
  previous = "JTAG first request";
  for (int n = 0; n < count; n++) begin
    bit write;
    int i;
    int window;
    window = jr_windows[$urandom_range(jr_windows.size() - 1)];
    write = $urandom_range(1) && jr_window_writable[window].size() != 0;
    i = write ? jr_window_writable[window][$urandom_range(jr_window_writable[window].size() - 1)] :
        jr_window_regs[window][$urandom_range(jr_window_regs[window].size() - 1)];
    jr_reg = i;
    jr_op = write ? mb_tlm_pkg::JTAG_OP_WRITE : mb_tlm_pkg::JTAG_OP_READ;
    jr_data = write ? jr_value(i) : '0;
    jr_flight = 1'b1;
    jr_armed = 1'b1;
    what = $sformatf("JTAG %0d %s %s", n, write ? "write" : "read", reg_map.regs[i].name);
    jr_scan({previous, ": result"}, mb_tlm_pkg::jtag_word(jr_op, reg_map.regs[i].addr, jr_data),
            known, outcome);
    check(outcome == mb_tlm_pkg::UPD_ACCEPTED, $sformatf("%s: update %s", what, outcome.name()));
    jt_wait_ack();
    check(jr_logged, {what, ": no bus cycle before the acknowledge"});
    if (write) begin
      jt_model.complete(1'b0);
      known = '1;
    end else begin
      jt_model.complete(jr_expect_error, jr_expect_error ? '0 : jr_expect);
      known = reg_map.regs[i].known;
    end
    jr_flight = 1'b0;
    previous = what;
  end
  jr_scan({previous, ": result"}, mb_tlm_pkg::jtag_word(mb_tlm_pkg::JTAG_OP_NOP, 16'h0, 32'h0), known,
          outcome);
endtask

// APB MASTER
// Bursts start around each JTAG update, so the JTAG bus cycle falls between
// APB access cycles. Without a fixed phase the JTAG bus cycle is known only
// to a cycle or two, and APB then keeps off the register JTAG has in flight.
task automatic jr_apb_one();
  int i;
  int pick;
  int window;
  logic [31:0] value;
  logic [31:0] data;
  logic err;
  mb_tlm_pkg::reg_desc_t desc;

  pick = $urandom_range(99);

  // An access event has no cycle given against the write, so none is made
  // while JTAG has one of the registers it changes in flight.
  if (pick < 6 && !(jr_flight && jr_event_reg(jr_reg))) begin
    i = jr_readable[$urandom_range(jr_readable.size() - 1)];
    apb.write_err(reg_map.regs[i].addr, $urandom, PROT_USER, err);
    check(err === 1'b1, $sformatf("unprivileged write of %s without PSLVERR", reg_map.regs[i].name));
    apb.idle(3);
    jr_access_event(reg_map.regs[i].addr);
    jr_access_events++;
    return;
  end

  window = reg_map.regs[jr_reg].addr[15:12];
  i = -1;
  if (jr_flight && jr_exact && pick < 40) i = jr_reg;
  for (int tries = 0; i < 0 || (!jr_exact && jr_flight && i == jr_reg); tries++) begin
    if (jr_flight && pick < 65 && tries < 8)
      i = jr_window_writable[window][$urandom_range(jr_window_writable[window].size() - 1)];
    else if (jr_flight && pick < 85 && tries < 8)
      i = jr_window_regs[window][$urandom_range(jr_window_regs[window].size() - 1)];
    else i = jr_readable[$urandom_range(jr_readable.size() - 1)];
  end
  desc = reg_map.regs[i];

  if (jr_can_write(i) && $urandom_range(1)) begin
    value = jr_value(i);
    apb.write_err(desc.addr, value, PROT_PRIV, err);
    check(err === 1'b0, $sformatf("APB write of %s: PSLVERR", desc.name));
  end else begin
    logic [31:0] expected;
    bit read_error;
    apb.read(desc.addr, data, err);
    if (jr_apb_expect.size() == 0) begin
      fail($sformatf("APB read of %s: no access cycle seen", desc.name));
      return;
    end
    expected = jr_apb_expect.pop_front();
    read_error = jr_apb_error.pop_front();
    tb_checks++;
    if (read_error) begin
      if (err !== 1'b1 || data !== '0)
        fail($sformatf("APB read of %s: 0x%08h with PSLVERR %b, expected zero with PSLVERR",
                       desc.name, data, err));
    end else if (err !== 1'b0 || (data & desc.known) !== (expected & desc.known)) begin
      fail($sformatf("APB read of %s: 0x%08h with PSLVERR %b, expected 0x%08h (bits 0x%08h)",
                     desc.name, data, err, expected, desc.known));
    end
  end
endtask

task automatic jr_apb_master();
  int unsigned captures_seen;
  int lead;
  // the request toggle comes four tck periods and the toggle edges after the 47th shift
  lead = $rtoi((4.0 + mb_tlm_pkg::JTAG_TOGGLE_EDGES) * jtag.period_ns / jt_clk_ns);
  captures_seen = jtag.captures;
  while (jr_on) begin
    wait (!jr_on || (jtag.captures != captures_seen && jtag.shift_count >= 47));
    if (!jr_on) break;
    captures_seen = jtag.captures;
    clocks(lead > 6 ? $urandom_range(lead + 2, lead - 6) : $urandom_range(lead + 2));
    repeat ($urandom_range(8, 3)) begin
      if (!jr_on) break;
      jr_apb_one();
      if ($urandom_range(3) == 0) apb.idle($urandom_range(2, 1));
    end
  end
endtask

// jtag_apb_random: +JTAG_RATIO=N gives tck N clk periods at a fixed phase,
// +JTAG_FREE a tck period that drifts against clk, +JTAG_OSC clk on the
// 16 MHz oscillator
task automatic test_jtag_apb_random();
  int unsigned ratio;
  int unsigned count;
  bit free_phase;

  if (!$value$plusargs("JTAG_RATIO=%d", ratio)) ratio = 2;
  if (!$value$plusargs("JTAG_ACCESSES=%d", count)) count = 400;
  free_phase = $test$plusargs("JTAG_FREE");
  jt_begin(40.0, -1.0, $test$plusargs("JTAG_OSC"));
  if (free_phase) jtag.set_clock(23.0 + 0.001 * $urandom_range(999));
  else jtag.set_clock(ratio * jt_clk_ns, jt_clk_ns / 4.0);
  jr_exact = !free_phase;
  note($sformatf("tck %0.3f ns, %s phase", jtag.period_ns, free_phase ? "free" : "fixed"));
  clocks(200);
  jr_setup();
  regs_read_all("before the traffic");

  jr_on = 1'b1;
  jr_monitor_on = 1'b1;
  jr_flight = 1'b0;
  jr_armed = 1'b0;
  jr_waiting = 1'b0;
  jr_reg = jr_readable[0];
  fork
    jr_monitor();
    begin
      fork
        jr_apb_master();
        begin
          jr_jtag_master(count);
          jr_on = 1'b0;
        end
      join
      clocks(2);
      jr_monitor_on = 1'b0;
    end
  join
  check(jr_apb_expect.size() == 0, $sformatf("%0d APB reads never completed", jr_apb_expect.size()));
  check(!jr_waiting, "a JTAG access never reached the bus");

  apb.idle(4);
  regs_read_all("after the traffic");
  check(err_n === 1'b1, "err_n_o low after the traffic");

  figure("jtag_accesses", jr_jtag_accesses);
  figure("apb_access_cycles", jr_apb_accesses);
  figure("access_events", jr_access_events);
  figure("jtag_next_to_apb", jr_adjacent);
  figure("jtag_next_to_apb_same_window", jr_adjacent_window);
  figure("jtag_next_to_apb_same_register", jr_adjacent_register);
  figure("clear_next_to_read", jr_clear_pairs);
  figure("same_window_read_read", jr_adjacent_kind[0]);
  figure("same_window_read_write", jr_adjacent_kind[1]);
  figure("same_window_write_read", jr_adjacent_kind[2]);
  figure("same_window_write_write", jr_adjacent_kind[3]);
  figure("jtag_moved_by_apb", jr_moved);
  check(jr_jtag_accesses == count, $sformatf("%0d JTAG bus cycles for %0d requests", jr_jtag_accesses,
                                             count));

  // In the free phase the bus cycle is predicted only roughly, so the
  // neighbour counts are kept as figures there.
  if (jr_exact) begin
    check(jr_adjacent_window >= count / 4, $sformatf(
          "only %0d of %0d JTAG bus cycles next to an APB one in the same window",
          jr_adjacent_window, count));
    check(jr_adjacent_register >= count / 20, $sformatf(
          "only %0d JTAG bus cycles next to an APB one on the same register", jr_adjacent_register));
    check(jr_moved != 0, "no JTAG bus cycle pushed back by APB");
    check(jr_clear_pairs != 0, "no write-one-to-clear next to a read of its register");
    foreach (jr_adjacent_kind[k])
      check(jr_adjacent_kind[k] != 0, $sformatf("no neighbouring pair of kind %0d", k));
  end
  for (int w = 0; w < 11; w++) begin
    figure($sformatf("window_%0d_pairs", w), jr_window_pairs[w]);
    if (jr_exact && reg_map.window_mapped(w))
      check(jr_window_pairs[w] != 0, $sformatf("window %0d: no neighbouring pair", w));
  end
endtask

// DIRECTED SWEEP
// One register of each window and of each table: an APB write with a JTAG
// read of the same register, and a JTAG write with an APB read, at APB
// access cycles from three before to three after the JTAG bus cycle.
localparam logic [15:0] JR_SWEEP_ADDR[18] = '{
    16'h0010,  // IRQ_EN
    16'h1010,  // seq WDOG0
    16'h2010,  // flt MIN_ACT
    16'h3008,  // sup SUP_TIMEOUT
    16'h4000,  // clk CTRL
    16'h4024,  // clk EXPECT0
    16'h5014,  // mbist BUDGET
    16'h5040,  // mbist UCODE0
    16'h6008,  // lbist RUN_CFG
    16'h6100,  // lbist RECORD0
    16'h7000,  // pm SEED0
    16'h7080,  // pm GOLDEN0 low
    16'h7100,  // pm XMASK0 low
    16'h8000,  // crc IMG_BASE
    16'h9010,  // rts PERIOD
    16'hA008,  // rep STATE
    16'hA100,  // rep ROWS0
    16'hA104  // rep COLS0
};

task automatic jr_sweep_trial(input int i, input int offset, input bit apb_writes);
  mb_tlm_pkg::reg_desc_t desc;
  mb_tlm_pkg::jtag_update_t outcome;
  logic [31:0] old_value;
  logic [31:0] value;
  logic [31:0] stored;
  logic [31:0] data;
  logic err;
  int apb_cycle;
  int bus;
  int unsigned update_index;
  longint unsigned toggle_cycle;
  string what;

  desc = reg_map.regs[i];
  old_value = reg_value[i];
  do begin
    value = $urandom;
    stored = reg_map.stored(desc, value);
  end while (stored == old_value);
  apb_cycle = mb_tlm_pkg::JTAG_BUS_CYCLE + offset;
  bus = jt_model.bus_cycle(apb_cycle);
  what = $sformatf("%s, %s, APB access %0d cycles from the JTAG bus cycle", desc.name,
                   apb_writes ? "APB write, JTAG read" : "JTAG write, APB read", offset);

  // The transfer is posted at the falling edge of the cycle before its access cycle.
  update_index = jtag.updates + 1;
  fork
    jt_request_marked(what, mb_tlm_pkg::jtag_word(apb_writes ? mb_tlm_pkg::JTAG_OP_READ :
                                                  mb_tlm_pkg::JTAG_OP_WRITE, desc.addr, value),
                      outcome);
    begin
      wait (jtag.request_of == update_index);
      toggle_cycle = cycle;
      @(negedge clk);
      while (cycle < toggle_cycle + apb_cycle - 2) @(negedge clk);
      if (apb_writes) apb.write_err(desc.addr, value, PROT_PRIV, err);
      else apb.read(desc.addr, data, err);
      // a read ends one cycle after its access cycle
      check(cycle == toggle_cycle + apb_cycle - (apb_writes ? 1 : 0), $sformatf(
            "%s: APB transfer ended in cycle %0d", what, cycle - toggle_cycle + 1));
    end
  join
  check(err === 1'b0, {what, ": PSLVERR"});

  if (apb_writes) begin
    jt_result(what, 1'b0, (apb_cycle < bus) ? stored : old_value);
  end else begin
    jt_result(what, 1'b0);
    check_eq({what, ": APB read"}, data, (bus < apb_cycle) ? stored : old_value);
  end
  reg_value[i] = stored;
  rd_check(desc.addr, stored, '1, {what, ": read-back"});
endtask

task automatic test_jtag_apb_sweep();
  int trials;
  jt_begin_locked_phase();
  clocks(200);
  regs_setup();
  trials = 0;
  foreach (JR_SWEEP_ADDR[k]) begin
    int i;
    if (!reg_map.window_mapped(int'(JR_SWEEP_ADDR[k][15:12]))) continue;
    i = -1;
    foreach (reg_map.regs[r]) if (reg_map.regs[r].addr == JR_SWEEP_ADDR[k]) i = r;
    check(i >= 0, $sformatf("0x%04h not in the register map", JR_SWEEP_ADDR[k]));
    if (i < 0 || reg_map.regs[i].writable == 0) continue;
    for (int offset = -3; offset <= 3; offset++) begin
      jr_sweep_trial(i, offset, 1'b1);
      jr_sweep_trial(i, offset, 1'b0);
      trials += 2;
    end
  end
  figure("sweep_trials", trials);
  check_flt("sweep");
endtask
