// FUNCTIONAL PORT AROUND THE UPDATE PULSE
// The trace below keeps one entry per cycle while win_on is set. A load is
// a run of rep_shift_o cycles. Its load_i cycle L lies three cycles before
// the first shift, and a clean load pulses rep_upd_o in cycle L + 2N + 4.
localparam int WIN_LOAD = 2 * 42 * MB_NMEM;  // shifts of one load
localparam int WIN_UPDATE = WIN_LOAD + 4;  // load_i to rep_upd_o
localparam int WIN_MARGIN = 8;

typedef struct {
  logic [MB_NMEM-1:0] ready;
  logic [MB_NMEM-1:0] accept;
  bit                 shift;
  bit                 upd;
  bit                 rvalid;  // of the data memory
  logic [63:0]        rdata;
} win_cycle_t;

typedef struct {
  int start;  // load_i cycle
  int first;  // first shift
  int last;   // last shift
  int update;  // rep_upd_o cycle, or -1
} win_load_t;

bit         win_on;
win_cycle_t win_trace[$];
int         win_data_mem = -1;

always @(posedge clk) begin
  if (win_on) begin
    win_cycle_t entry;
    entry.ready = fn_ready;
    entry.accept = fn_valid & fn_ready;
    entry.shift = (rep_shift === 1'b1);
    entry.upd = (rep_upd === 1'b1);
    entry.rvalid = (win_data_mem >= 0) ? (fn_rvalid[win_data_mem] === 1'b1) : 1'b0;
    entry.rdata = (win_data_mem >= 0) ? fn_rdata[64*win_data_mem+:64] : '0;
    win_trace.push_back(entry);
  end
end

// win_loads(loads): every load in the trace
function automatic void win_loads(ref win_load_t loads[$]);
  loads.delete();
  for (int i = 0; i < win_trace.size(); i++) begin
    if (win_trace[i].shift && (i == 0 || !win_trace[i-1].shift)) begin
      win_load_t load;
      int j;
      j = i;
      while (j + 1 < win_trace.size() && win_trace[j+1].shift) j++;
      load.start = i - 3;
      load.first = i;
      load.last = j;
      load.update = -1;
      for (int k = j + 1; k <= j + 3 && k < win_trace.size(); k++) begin
        if (win_trace[k].upd) load.update = k;
      end
      loads.push_back(load);
    end
  end
endfunction

// STIMULUS
// Back-to-back reads keep fn_valid_i high on every streamed memory, so
// each ready cycle is an accept.
bit win_stream;
bit [MB_NMEM-1:0] win_streamed;
int win_addr[MB_NMEM];

task automatic win_stream_start(input bit [MB_NMEM-1:0] memories);
  win_streamed = memories;
  win_stream = 1'b1;
  fork
    while (win_stream) begin
      for (int m = 0; m < MB_NMEM; m++) begin
        if (win_streamed[m] && mem_fn_queue[m].size() < 4) mem_fn_push(m, 1'b0, win_addr[m]);
      end
      @(posedge clk);
    end
  join_none
endtask

task automatic win_stream_stop(input string what);
  win_stream = 1'b0;
  mem_fn_drain(200, what);
endtask

// Memory m gets a stuck cell at address a and a spare row over it that
// holds zero. Its file entry stays empty, so a load uncovers the cell and
// a read of a returns 1 << bit once the update is in.
localparam int WIN_DATA_ADDR = 12'h2A5;
localparam int WIN_DATA_BIT = 37;

task automatic win_data_setup(input int m);
  mem_fill(m, '0);
  sram_stuck_cell(m, WIN_DATA_ADDR, WIN_DATA_BIT, 1'b1);
  sram_rep_force(m, mb_tlm_pkg::rep_word(WIN_DATA_ADDR >> MB_MEM_CW));
  mem_fn_push(m, 1'b1, WIN_DATA_ADDR, '0);
  mem_fn_drain(50, "window data set-up");
  mem_sb_known[m][WIN_DATA_ADDR] = '0;
  win_data_mem = m;
  win_addr[m] = WIN_DATA_ADDR;
endtask

task automatic win_begin();
  rep_begin();
  win_trace.delete();
  win_data_mem = -1;
  for (int m = 0; m < MB_NMEM; m++) win_addr[m] = 12'h040 + m;
endtask

// CHECKS
// win_check_window(what, load, memories): ready low in exactly the two
// cycles before the update and the cycle of the update
task automatic win_check_window(input string what, input win_load_t load,
                                input bit [MB_NMEM-1:0] memories);
  int from;
  int to;
  check(load.update >= 0, {what, ": no rep_upd_o after the last shift"});
  if (load.update < 0) return;
  check_eq({what, ": load_i to rep_upd_o"}, load.update - load.start, WIN_UPDATE);
  check_eq({what, ": shift cycles"}, load.last - load.first + 1, WIN_LOAD);
  from = (load.start - WIN_MARGIN < 0) ? 0 : load.start - WIN_MARGIN;
  to = load.update + WIN_MARGIN;
  check(to < win_trace.size(), {what, ": trace ends too early"});
  for (int m = 0; m < MB_NMEM; m++) begin
    int wrong;
    int first_wrong;
    if (!memories[m]) continue;
    wrong = 0;
    first_wrong = 0;
    for (int i = from; i <= to && i < win_trace.size(); i++) begin
      bit held;
      held = (i >= load.update - 2 && i <= load.update);
      if (win_trace[i].ready[m] !== !held) begin
        if (wrong == 0) first_wrong = i - load.update;
        wrong++;
      end
    end
    check(wrong == 0, $sformatf(
          "%s: memory %0d fn_ready_o wrong in %0d cycles, first at update %0d", what, m, wrong,
          first_wrong));
  end
endtask

// win_check_held(what, load, memories): ready low from load_i to the cycle
// after load_done_o
task automatic win_check_held(input string what, input win_load_t load,
                              input bit [MB_NMEM-1:0] memories);
  for (int m = 0; m < MB_NMEM; m++) begin
    int high;
    int first_high;
    if (!memories[m]) continue;
    high = 0;
    first_high = 0;
    for (int i = load.start; i <= load.start + WIN_UPDATE + 2 && i < win_trace.size(); i++) begin
      if (win_trace[i].ready[m] !== 1'b0) begin
        if (high == 0) first_high = i - load.start;
        high++;
      end
    end
    check(high == 0, $sformatf(
          "%s: memory %0d fn_ready_o high in %0d cycles of the load, first at load_i %0d", what,
          m, high, first_high));
  end
endtask

// win_check_release(what, load, memories): ready back two cycles after
// load_done_o for held memories that no lane takes next
task automatic win_check_release(input string what, input win_load_t load,
                                 input bit [MB_NMEM-1:0] memories);
  int at;
  at = load.start + WIN_UPDATE + 3;
  check(at < win_trace.size(), {what, ": trace ends before the release"});
  if (at >= win_trace.size()) return;
  for (int m = 0; m < MB_NMEM; m++) begin
    if (!memories[m]) continue;
    check(win_trace[at].ready[m] === 1'b1, $sformatf(
          "%s: memory %0d fn_ready_o still low two cycles after load_done_o", what, m));
  end
endtask

// win_check_data(what, load): reads of the data memory taken before the
// window see the old repair, reads taken after it the new one
task automatic win_check_data(input string what, input win_load_t load);
  int early;
  int late;
  early = 0;
  late = 0;
  if (load.update < 0) return;
  for (int i = load.start; i <= load.update + WIN_MARGIN && i + 3 < win_trace.size(); i++) begin
    logic [63:0] expected;
    if (!win_trace[i].accept[win_data_mem]) continue;
    expected = (i < load.update) ? 64'd0 : 64'd1 << WIN_DATA_BIT;
    check(win_trace[i+3].rvalid, $sformatf("%s: no read data for the accept at update %0d", what,
                                           i - load.update));
    check(win_trace[i+3].rdata === expected, $sformatf(
          "%s: read taken at update %0d returned %h, expected %h", what, i - load.update,
          win_trace[i+3].rdata, expected));
    if (i == load.update - 3) early++;
    if (i == load.update + 1) late++;
  end
  check_eq({what, ": data read taken three cycles before the update"}, early, 1);
  check_eq({what, ": data read taken in the cycle after the update"}, late, 1);
endtask

// win_check_quiet(what, load, low_from, low_to): a load with no update
// lowers ready, if at all, only inside [low_from, low_to] from load_i
task automatic win_check_quiet(input string what, input win_load_t load, input int low_from,
                               input int low_to, input bit [MB_NMEM-1:0] memories = '1);
  int held;
  check(load.update < 0, {what, ": rep_upd_o after a failed load"});
  held = 0;
  for (int m = 0; m < MB_NMEM; m++) begin
    int wrong;
    int first_wrong;
    if (!memories[m]) continue;
    wrong = 0;
    first_wrong = 0;
    for (int i = load.start - WIN_MARGIN; i <= load.start + WIN_UPDATE + WIN_MARGIN; i++) begin
      if (i < 0 || i >= win_trace.size()) continue;
      if (win_trace[i].ready[m] !== 1'b1 &&
          !(i - load.start >= low_from && i - load.start <= low_to)) begin
        if (wrong == 0) first_wrong = i - load.start;
        wrong++;
      end else if (win_trace[i].ready[m] !== 1'b1) begin
        held++;
      end
    end
    check(wrong == 0, $sformatf(
          "%s: memory %0d fn_ready_o low in %0d cycles outside %0d to %0d, first at load_i %0d",
          what, m, wrong, low_from, low_to, first_wrong));
  end
  note($sformatf("%s: %0d memory cycles held inside %0d to %0d", what, held, low_from, low_to));
endtask

// REPAIR-LOAD RUN
task automatic win_load_run(input string what, output logic [31:0] result);
  longint unsigned took;
  wr(REG_STATUS, 32'h0000_00FF);
  run_key(MB_TGT_REPLOAD);
  mem_wait_idle(20_000, what, took);
  rd(MBI_RESULT, result);
endtask

// Every memory streams reads through a repair-load run, and every one is
// held only around the update.
task automatic test_rep_fn_window();
  win_load_t loads[$];
  logic [31:0] result;
  win_begin();
  win_data_setup(1);
  clocks(20);
  win_on = 1'b1;
  win_stream_start('1);
  clocks(40);
  win_load_run("fn_window", result);
  clocks(40);
  win_on = 1'b0;
  win_stream_stop("fn_window");
  check_eq("fn_window: result", result, {9'd0, MB_ST_PASS, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0});
  win_loads(loads);
  check_eq("fn_window: loads", loads.size(), 1);
  if (loads.size() == 1) begin
    win_check_window("fn_window", loads[0], '1);
    win_check_data("fn_window", loads[0]);
  end
  check_eq("fn_window: active word of the data memory", sram_rep_word(1), 0);
endtask

// A failed load has no update. A mismatch at the last shift can come after
// the window has started, and an early mismatch must leave the port alone.
task automatic test_rep_fn_fault();
  win_load_t loads[$];
  logic [31:0] result;
  win_begin();

  // mismatch at the last shift of the second pass
  rep_write_entry(0, 42'd1);
  rep_link_stuck(MB_NMEM - 1, 1'b0);
  win_on = 1'b1;
  win_stream_start('1);
  clocks(40);
  win_load_run("fn_fault_last", result);
  clocks(40);
  win_on = 1'b0;
  win_stream_stop("fn_fault_last");
  check_eq("fn_fault_last: result", result,
           {9'd0, MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_CHAIN, 8'd0});
  win_loads(loads);
  check_eq("fn_fault_last: loads", loads.size(), 1);
  if (loads.size() == 1) begin
    check_eq("fn_fault_last: shift cycles", loads[0].last - loads[0].first + 1, WIN_LOAD);
    win_check_quiet("fn_fault_last", loads[0], WIN_UPDATE - 2, WIN_UPDATE);
  end

  // mismatch at the first shift of the second pass
  rep_link_release();
  rep_write_entry(0, 42'd0);
  rep_link_stuck(MB_NMEM - 1, 1'b1);
  win_trace.delete();
  win_on = 1'b1;
  win_stream_start('1);
  clocks(40);
  win_load_run("fn_fault_first", result);
  clocks(40);
  win_on = 1'b0;
  win_stream_stop("fn_fault_first");
  rep_link_release();
  check_eq("fn_fault_first: result", result,
           {9'd0, MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_CHAIN, 8'(MB_NMEM - 1)});
  win_loads(loads);
  check_eq("fn_fault_first: loads", loads.size(), 1);
  if (loads.size() == 1) win_check_quiet("fn_fault_first", loads[0], 1, 0);
endtask

// MARCH WITH REPAIR
// Memory a is repaired, b is clean and c is heavier than the budget. All
// three are under test and held through both loads of the flow. The data
// memory d and the rest are not under test and are held only at the update.
// The flow runs from software or as the MEM stage of a POST. With a bad
// spare row under the solution of a the flow retries it, with four loads.
task automatic win_flow(input string what, input bit post, input bit retry = 1'b0);
  win_load_t loads[$];
  logic [31:0] result;
  longint unsigned took;
  int a;
  int b;
  int c;
  int d;
  bit [MB_NMEM-1:0] tested;
  bit [MB_NMEM-1:0] others;
  a = (MB_NMEM > 4) ? 4 : 0;
  b = (MB_NMEM > 4) ? 9 : 1;
  c = (MB_NMEM > 4) ? 14 : 2;
  d = (MB_NMEM > 4) ? 1 : 3;
  tested = '0;
  tested[a] = 1'b1;
  tested[b] = 1'b1;
  tested[c] = 1'b1;
  others = ~tested;

  win_begin();
  mem_model.mem_en = 16'(tested);
  mem_model.weight[c] = mem_model.budget + 1;
  rep_config();
  rep_cell(a, 12'h111, 11);
  if (retry) rep_spare_row(a, 0, 3, 20);
  win_data_setup(d);
  for (int m = 0; m < MB_NMEM; m++) mem_destructive[m] = tested[m];
  clocks(20);
  if (post) begin
    tlm.stg_en = 5'b00100;
    seq_configure();
  end
  win_on = 1'b1;
  win_stream_start(others);
  wr(REG_STATUS, 32'h0000_00FF);
  if (post) begin
    bit done;
    post_start_key();
    wait_post_done(600_000, done);
    check(done, {what, ": POST did not finish"});
  end else begin
    run_key(MB_TGT_MBIST, MB_KEY_START, 6'd0);
    mem_wait_idle(600_000, what, took);
  end
  clocks(40);
  win_on = 1'b0;
  win_stream_stop(what);
  rd(MBI_RESULT, result);
  check_eq({what, ": result"}, result,
           {9'd0, MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_BUDGET, 8'(c)});

  win_loads(loads);
  check_eq({what, ": loads"}, loads.size(), retry ? 4 : 2);
  foreach (loads[i]) begin
    string step;
    step = $sformatf("%s load %0d", what, i);
    win_check_window(step, loads[i], others);
    win_check_held(step, loads[i], tested);
  end
  if (loads.size() == (retry ? 4 : 2)) begin
    bit [MB_NMEM-1:0] skipped;
    bit [MB_NMEM-1:0] not_rerun;
    skipped = '0;
    skipped[c] = 1'b1;
    not_rerun = skipped;
    not_rerun[b] = 1'b1;
    win_check_release({what, " load 0"}, loads[0], skipped);
    for (int i = 1; i < loads.size(); i++) begin
      win_check_release($sformatf("%s load %0d", what, i), loads[i], not_rerun);
    end
  end
  if (loads.size() != 0) begin
    win_check_data({what, " load 0"}, loads[0]);
    for (int m = 0; m < MB_NMEM; m++) begin
      if (!tested[m]) continue;
      check(loads[0].start > 0 && win_trace[loads[0].start-1].ready[m] === 1'b1, $sformatf(
            "%s load 0: memory %0d fn_ready_o low in the cycle before load_i", what, m));
    end
  end
  check_eq({what, ": active word of the data memory"}, sram_rep_word(d), 0);
endtask

task automatic test_rep_fn_flow();
  win_flow("fn_flow", 1'b0);
endtask

task automatic test_rep_fn_post();
  win_flow("fn_post", 1'b1);
endtask

task automatic test_rep_fn_retry();
  win_flow("fn_retry", 1'b0, 1'b1);
endtask

// STOP AROUND THE UPDATE
// The engine abort of a stop key is placed from six cycles before the
// update of a repair-load run to the cycle after it. Where the update
// still goes out the window is exact. Otherwise no update follows, the
// hold ends with the load and the data memory keeps its old repair.
task automatic test_rep_fn_stop();
  logic [41:0] old_word;
  win_begin();
  stop_key_calibrate();
  old_word = mb_tlm_pkg::rep_word(WIN_DATA_ADDR >> MB_MEM_CW);
  for (int offset = -6; offset <= 1; offset++) begin
    win_load_t loads[$];
    string what;
    longint unsigned first_shift;
    longint unsigned took;
    what = $sformatf("fn_stop update %0d", offset);
    win_data_setup(1);
    win_trace.delete();
    win_on = 1'b1;
    win_stream_start('1);
    clocks(20);
    wr(REG_STATUS, 32'h0000_00FF);
    run_key(MB_TGT_REPLOAD);
    wait (rep_shift === 1'b1);
    first_shift = cycle;
    stop_key_at(MB_TGT_MBIST, longint'(first_shift) - 3 + WIN_UPDATE + offset, what);
    mem_wait_idle(20_000, what, took);
    clocks(40);
    win_on = 1'b0;
    win_stream_stop(what);
    win_loads(loads);
    check_eq({what, ": loads"}, loads.size(), 1);
    if (loads.size() != 1) continue;
    if (loads[0].update >= 0) begin
      note({what, ": the update went out"});
      win_check_window(what, loads[0], '1);
      win_check_data(what, loads[0]);
      check_eq({what, ": active word of the data memory"}, sram_rep_word(1), 0);
    end else begin
      note({what, ": no update"});
      win_check_quiet(what, loads[0], WIN_UPDATE - 2, WIN_UPDATE);
      for (int i = loads[0].start; i + 3 < win_trace.size(); i++) begin
        if (win_trace[i].accept[1]) begin
          check(win_trace[i+3].rdata === 64'd0, $sformatf(
                "%s: read taken at load_i %0d returned %h after a load with no update", what,
                i - loads[0].start, win_trace[i+3].rdata));
        end
      end
      check_eq({what, ": active word of the data memory"}, sram_rep_word(1), old_word);
    end
  end
endtask

// STOP IN THE MIDDLE OF A FLOW LOAD
// The stop ends the empty load of a software flow in its first pass. An
// abort in cycle t leaves a last shift in t or t - 1 and load_done_o in
// t + 1, so the memories under test are held through two cycles after the
// last shift and free again four cycles after it.
task automatic test_rep_fn_flow_stop();
  win_load_t loads[$];
  logic [31:0] result;
  longint unsigned first_shift;
  longint unsigned took;
  bit [MB_NMEM-1:0] tested;
  int a;
  int b;
  a = (MB_NMEM > 4) ? 4 : 0;
  b = (MB_NMEM > 4) ? 9 : 1;
  tested = '0;
  tested[a] = 1'b1;
  tested[b] = 1'b1;

  win_begin();
  stop_key_calibrate();
  mem_model.mem_en = 16'(tested);
  rep_config();
  rep_cell(a, 12'h111, 11);
  for (int m = 0; m < MB_NMEM; m++) mem_destructive[m] = tested[m];
  win_on = 1'b1;
  win_stream_start(~tested);
  clocks(20);
  wr(REG_STATUS, 32'h0000_00FF);
  run_key(MB_TGT_MBIST, MB_KEY_START, 6'd0);
  wait (rep_shift === 1'b1);
  first_shift = cycle;
  stop_key_at(MB_TGT_MBIST, longint'(first_shift) + WIN_LOAD / 4, "fn_flow_stop");
  mem_wait_idle(20_000, "fn_flow_stop", took);
  clocks(40);
  win_on = 1'b0;
  win_stream_stop("fn_flow_stop");
  rd(MBI_RESULT, result);
  check_eq("fn_flow_stop: status", result[22:20], MB_ST_ABORTED);

  win_loads(loads);
  check_eq("fn_flow_stop: loads", loads.size(), 1);
  if (loads.size() != 1) return;
  check(loads[0].last - loads[0].first + 1 < WIN_LOAD / 2, $sformatf(
        "fn_flow_stop: %0d shifts, the stop came in the first pass", loads[0].last - loads[0].first + 1));
  win_check_quiet("fn_flow_stop", loads[0], 1, 0, ~tested);
  for (int m = 0; m < MB_NMEM; m++) begin
    int low;
    int high;
    if (!tested[m]) continue;
    low = 0;
    high = 0;
    for (int i = loads[0].start; i <= loads[0].last + 2; i++) low += (win_trace[i].ready[m] === 1'b0);
    for (int i = loads[0].last + 4; i <= loads[0].last + 4 + WIN_MARGIN; i++) begin
      high += (win_trace[i].ready[m] === 1'b1);
    end
    check_eq($sformatf("fn_flow_stop: memory %0d held cycles up to two after the last shift", m),
             low, loads[0].last + 2 - loads[0].start + 1);
    check_eq($sformatf("fn_flow_stop: memory %0d free cycles from four after the last shift", m),
             high, WIN_MARGIN + 1);
  end
endtask
