// HUNG ENGINES
// A test holds an engine busy by forcing its busy high and its done low at the
// top, from the first cycle of an abort, so that the engine itself finishes
// its abort unseen and goes idle while the arbiter still sees it busy.
localparam int HUNG_EVENT_SLACK = 8;  // search for the hung event beyond the abort limit
localparam int HUNG_QUIET_CYCLES = 300;
localparam int HUNG_IMG_LIMIT = 300;
localparam int HUNG_SLICE_WINDOW = 304;  // closes 4 cycles after the 38th slice request

bit              hung_arm       [MB_NUM_ENG];
bit              hung_hold      [MB_NUM_ENG];
longint unsigned hung_abort_at  [MB_NUM_ENG];
int unsigned     hung_starts    [MB_NUM_ENG];  // starts issued while held busy

for (genvar e = 0; e < MB_NUM_ENG; e++) begin : g_hung
  always @(posedge clk) begin
    if (hung_arm[e] && dut.eng_abort[e] === 1'b1) begin
      hung_arm[e] <= 1'b0;
      hung_abort_at[e] <= cycle;
      hung_hold[e] <= 1'b1;
    end
    if (hung_hold[e] && dut.eng_start[e] === 1'b1) hung_starts[e] <= hung_starts[e] + 1;
  end

  always @(hung_hold[e]) begin
    if (hung_hold[e]) begin
      force dut.eng_busy[e] = 1'b1;
      force dut.eng_done[e] = 1'b0;
    end else begin
      release dut.eng_busy[e];
      release dut.eng_done[e];
    end
  end
end

// FAULT EVENTS AT THE COLLECTOR INPUTS
typedef struct {
  longint unsigned cycle;
  int              source;
  logic [7:0]      code;
  logic [7:0]      item;
} hung_event_t;

hung_event_t hung_events[$];

always @(posedge clk) begin
  if (rst_ret_n === 1'b1) begin
    for (int s = 0; s < MB_NUM_SRC; s++) begin
      if (dut.flt_evt[s] === 1'b1)
        hung_events.push_back('{cycle, s, dut.flt_code[8*s+:8], dut.flt_item[8*s+:8]});
    end
  end
end

// hung_events_check(what, since, engine, expected): every fault event from the
// given cycle on is the hang of the engine, and there are as many as expected
task automatic hung_events_check(input string what, input longint unsigned since, input int e,
                                 input int unsigned expected);
  int unsigned seen;
  seen = 0;
  foreach (hung_events[i]) begin
    if (hung_events[i].cycle >= since) begin
      seen++;
      check(hung_events[i].source == MB_SRC_WDOG && hung_events[i].code == MB_CODE_ENG_HUNG &&
            hung_events[i].item == 8'(e), $sformatf(
            "%s: event of source %0d, code 0x%02h, item %0d in cycle %0d", what,
            hung_events[i].source, hung_events[i].code, hung_events[i].item, hung_events[i].cycle));
    end
  end
  check_eq({what, ": hang events"}, seen, expected);
endtask

// ENGINE PORT ACTIVITY
int unsigned hung_iso_rises;
int unsigned hung_ahb_cycles;
logic [MB_NDOM-1:0] hung_iso_q;

always @(posedge clk) begin
  if (rst_ret_n === 1'b1) begin
    for (int d = 0; d < MB_NDOM; d++) if (iso_req[d] === 1'b1 && hung_iso_q[d] !== 1'b1) hung_iso_rises++;
    if (htrans !== 2'b00) hung_ahb_cycles++;
  end
  hung_iso_q = iso_req;
end

// SLICES ON A HUNG ENGINE
bit                  hung_slice_watch;
longint unsigned     hung_win_open;  // first cycle with the window seen open
longint unsigned     hung_win_close;  // first cycle with the window seen closed
longint unsigned     hung_req_rises [$];
longint unsigned     hung_grants    [$];
longint unsigned     hung_dones     [$];
logic [MB_RES_W-1:0] hung_results   [$];
logic                hung_req_q;
logic                hung_win_q;

always @(posedge clk) begin
  if (hung_slice_watch) begin
    if (rts_win === 1'b1 && hung_win_q !== 1'b1) hung_win_open <= cycle;
    if (rts_win !== 1'b1 && hung_win_q === 1'b1) hung_win_close <= cycle;
    if (dut.rts_req === 1'b1 && hung_req_q !== 1'b1) hung_req_rises.push_back(cycle);
    if (dut.rts_gnt === 1'b1) hung_grants.push_back(cycle);
    if (dut.rts_done === 1'b1) begin
      hung_dones.push_back(cycle);
      hung_results.push_back(dut.rts_result);
    end
  end
  hung_req_q <= dut.rts_req;
  hung_win_q <= rts_win;
end

task automatic hung_slice_clear();
  hung_req_rises.delete();
  hung_grants.delete();
  hung_dones.delete();
  hung_results.delete();
  hung_win_open  = 0;
  hung_win_close = 0;
endtask

// hung_slice_check(what, engine, granted): every slice of a window on the hung
// engine is granted without a start and ends in the next cycle with the hang,
// and the scheduler spaces them as for any slice
task automatic hung_slice_check(input string what, input int e, output int unsigned granted);
  logic [MB_RES_W-1:0] hang;
  hang = {MB_ST_FAIL, MB_UNIT_SEQ, MB_CODE_ENG_HUNG, 8'(e)};
  granted = hung_grants.size();
  figure({what, "_hung_slices"}, granted);
  check(granted != 0, {what, ": no slice granted on the hung engine"});
  check(hung_req_rises.size() != 0 && hung_req_rises[0] == hung_win_open + 4,
        {what, ": first slice request not 4 cycles after the window opened"});

  // One slice every 8 cycles: the request 4 cycles after the opening or 6 after
  // the previous end, then the grant and the end one cycle apart. The window
  // must not close in a request cycle, where the rules leave open whether the
  // request still rises.
  check((hung_win_close - hung_win_open - 4) % 8 != 0,
        {what, ": the window closed in the cycle of a slice request"});
  check_eq({what, ": slices granted in the window"}, granted,
           (hung_win_close - hung_win_open - 5) / 8 + 1);
  check_eq({what, ": slice requests"}, hung_req_rises.size(), granted);
  check_eq({what, ": slice ends"}, hung_dones.size(), granted);
  foreach (hung_grants[i]) begin
    check(i < hung_req_rises.size() && hung_grants[i] == hung_req_rises[i] + 1, $sformatf(
          "%s: slice %0d not granted in the cycle after its request", what, i));
    check(i < hung_dones.size() && hung_dones[i] == hung_grants[i] + 1, $sformatf(
          "%s: slice %0d did not end in the cycle after its grant", what, i));
    if (i < hung_results.size())
      check_eq($sformatf("%s: slice %0d result", what, i), hung_results[i], hang);
    if (i + 1 < hung_req_rises.size() && i < hung_dones.size())
      check_eq($sformatf("%s: cycles from the end of slice %0d to the next request", what, i),
               hung_req_rises[i+1] - hung_dones[i], 6);
    tlm.hung_request(e);
  end
endtask

task automatic hung_quiet_clear();
  hung_iso_rises = 0;
  hung_ahb_cycles = 0;
  foreach (hung_starts[e]) hung_starts[e] = 0;
endtask

// hung_wait_event(what, engine): the hung fault of an engine after its abort
task automatic hung_wait_event(input string what, input int e);
  longint unsigned limit;
  int found;
  limit = cycle + 100;
  while (!hung_hold[e] && cycle < limit) @(posedge clk);
  check(hung_hold[e], {what, ": the engine was never aborted"});
  if (!hung_hold[e]) return;
  limit = hung_abort_at[e] + mb_tlm_pkg::ABORT_TIMEOUT + HUNG_EVENT_SLACK;
  found = -1;
  forever begin
    foreach (hung_events[i]) begin
      if (found < 0 && hung_events[i].cycle > hung_abort_at[e] &&
          hung_events[i].source == MB_SRC_WDOG && hung_events[i].code == MB_CODE_ENG_HUNG)
        found = i;
    end
    if (found >= 0 || cycle > limit) break;
    @(posedge clk);
  end
  check(found >= 0, $sformatf("%s: no hung-engine fault within %0d cycles of the abort", what,
                              mb_tlm_pkg::ABORT_TIMEOUT + HUNG_EVENT_SLACK));
  if (found < 0) return;
  figure({what, "_abort_to_hung_cycles"}, hung_events[found].cycle - hung_abort_at[e]);
  check_eq({what, ": hung fault item"}, hung_events[found].item, e);
  check_eq({what, ": cycles from the first abort cycle to the hung fault"},
           hung_events[found].cycle - hung_abort_at[e], mb_tlm_pkg::ABORT_TIMEOUT);
  clocks(4);
  check(err_n === 1'b0, {what, ": err_n_o high 4 cycles after the hung fault"});
  check(err_n_seen === 1'b0 && err_fall_cycle <= hung_events[found].cycle + 4,
        {what, ": err_n_o missed its bound after the hung fault"});
endtask

// hung_owner_check(what, engine): the owner is released at the abort limit
task automatic hung_owner_check(input string what, input int e);
  rd_check(SEQ_OWNER, 32'h0, 32'h3 << (2 * e), {what, ": OWNER of the hung engine"});
endtask

// hung_status_check(what): the sequencer's STATUS.HUNG against the model
task automatic hung_status_check(input string what);
  rd_check(SEQ_STATUS, {24'd0, tlm.hung_status(), 5'd0}, 32'h0000_00E0, {what, ": seq STATUS.HUNG"});
endtask

// hung_keyed_post(what, enables): a keyed POST of the given stages, recorded against the model
task automatic hung_keyed_post(input string what, input logic [4:0] enables);
  bit done;
  tlm.stg_en = enables;
  seq_configure();
  post_start_key();
  tlm.post();
  tlm.print_bank(what);
  wait_post_done(tlm.post_max + 200, done);
  check(done, {what, ": POST did not finish"});
  check(post_pass === tlm.post_pass, {what, ": post_pass_o"});
  check_bank(what);
  rd_check(REG_STATUS, 32'h1, 32'h0000_0001, {what, ": STATUS.POST_DONE"});
  wr(REG_STATUS, 32'h3);
endtask

// LOGIC ENGINE HELD BUSY AFTER A STOP KEY
task automatic test_hung_lbist();
  int dom;
  logic [31:0] data;
  logic [31:0] slices;
  int unsigned granted;
  longint unsigned since;
  dom = 0;
  lbt_setup(lbt_case_name("short"));
  engines_setup();
  wr(FLT_MIN_ACT, 32'd16);
  lbt_set_domains(4'(1 << dom));

  // stop a software run inside its shift and hold the engine busy
  hung_events.delete();
  hung_arm[MB_ENG_LBIST] = 1'b1;
  lbt_sw_start('0);
  while (lbt_first_shift[dom] < 0) @(posedge clk);
  hung_status_check("lbist running");
  clocks(20);
  run_key(MB_TGT_LBIST, KEY_STOP);
  hung_wait_event("lbist", MB_ENG_LBIST);
  tlm.engine_hang(MB_ENG_LBIST);
  clocks(20);
  hung_owner_check("lbist", MB_ENG_LBIST);
  hung_status_check("lbist hung");
  rd_check(REG_STATUS, 32'hC, ST_SW_EVENTS, "lbist: SW_DONE and SW_FAIL after the release");
  wr(REG_STATUS, ST_SW_EVENTS);
  lbt.result = {MB_ST_ABORTED, MB_UNIT_LBIST, MB_CODE_NONE, 8'h00};
  lbt_check_result("lbist stopped");
  wr(LBT_STATUS, 32'h0000_00F6);
  check_flt("lbist hung");

  // software key and self-check key are refused with the hang fault, and nothing starts
  hung_quiet_clear();
  since = cycle;
  run_key(MB_TGT_LBIST);
  tlm.hung_request(MB_ENG_LBIST);
  clocks(HUNG_QUIET_CYCLES);
  wr(REG_SELFCHK, {27'd0, 1'b0, MB_KEY_START});
  tlm.hung_request(MB_ENG_LBIST);
  clocks(HUNG_QUIET_CYCLES);
  rd_check(REG_STATUS, 32'h1 << ST_BUSY_REFUSED, 32'h1 << ST_BUSY_REFUSED,
           "lbist: STATUS.BUSY_REFUSED");
  rd_check(REG_STATUS, 32'h0, ST_SW_EVENTS, "lbist: no software run ended");
  wr(REG_STATUS, 32'h1 << ST_BUSY_REFUSED);
  hung_events_check("lbist keys refused", since, MB_ENG_LBIST, 2);
  check_flt("lbist keys refused");

  // every slice of a window ends at once with the hang
  if (BUILD == 0) begin
    rd(SCHED_SLICES, slices);
    wr(SCHED_ITEM_EN, 32'(1) << dom);
    rts_enable();
    since = cycle;
    hung_slice_clear();
    hung_slice_watch = 1'b1;
    rts_window(1'b1);
    clocks(HUNG_SLICE_WINDOW);
    rts_window(1'b0);
    clocks(8);
    hung_slice_watch = 1'b0;
    hung_slice_check("lbist", MB_ENG_LBIST, granted);
    hung_events_check("lbist hung slices", since, MB_ENG_LBIST, granted);
    rts_enable(1'b0);
    rd_check(SCHED_SLICES, slices + granted, '1, "lbist: SLICES after the hung slices");
    rd_check(SCHED_LAST, {1'b1, 2'b00, 5'(dom), 1'b0, MB_ST_FAIL, MB_UNIT_SEQ, MB_CODE_ENG_HUNG,
                          8'(MB_ENG_LBIST)}, '1, "lbist: LAST after the hung slices");
    check_flt("lbist hung slices");
  end

  // a keyed POST records LOGIC as failed on the hung engine, once and in order
  hung_keyed_post("lbist hung POST", 5'b01000);
  check_eq("lbist: starts while held busy", hung_starts[MB_ENG_LBIST], 0);
  check_eq("lbist: isolation requests while held busy", hung_iso_rises, 0);
  check_flt("lbist hung POST", 1'b1);
  hung_status_check("lbist hung POST");

  // release: software run, POST and slice work again
  hung_hold[MB_ENG_LBIST] = 1'b0;
  tlm.engine_recover(MB_ENG_LBIST);
  clocks(10);
  hung_status_check("lbist released");
  lbt_sw_run("lbist after release");
  if (BUILD == 0) begin
    hung_quiet_clear();
    rts_enable();
    rts_window(1'b1);
    clocks(HUNG_QUIET_CYCLES);
    check(hung_iso_rises != 0, "lbist: no slice after the release");
    rts_win <= 1'b0;
    rts_wait_idle("lbist slice after release");
    rts_enable(1'b0);
  end
  rd(SEQ_OWNER, data);
  check_eq("lbist: OWNER at the end", data, 0);
  check_flt("lbist end");
endtask

// IMAGE READER HELD BUSY AFTER ITS WATCHDOG ABORT
task automatic test_hung_crc();
  img_case_t cases[$];
  img_case_t image;
  logic [31:0] data;
  bit done;
  longint unsigned since;
  power_on_reset();
  img_read_cases(cases);
  img_pick(cases, "good01", image);
  img_load(image);
  ahb.set_waits(0, 0);
  engines_setup();
  wr(FLT_MIN_ACT, 32'd16);

  // IMG alone, its watchdog expires and the engine never answers the abort
  hung_events.delete();
  tlm.wdog[MB_STG_IMG] = HUNG_IMG_LIMIT;
  tlm.eng_stuck[MB_ENG_CRC] = 1'b1;
  hung_arm[MB_ENG_CRC] = 1'b1;
  tlm.stg_en = 5'b10000;
  hung_status_check("crc before its watchdog");
  seq_configure();
  post_start_key();
  tlm.post();
  tlm.print_bank("crc watchdog");
  wait_post_done(tlm.post_max + 200, done);
  check(done, "crc watchdog: POST did not finish");
  check(hung_hold[MB_ENG_CRC], "crc watchdog: the engine was never aborted");
  hung_wait_event("crc", MB_ENG_CRC);
  check(post_done_cycle >= hung_abort_at[MB_ENG_CRC] + mb_tlm_pkg::ABORT_TIMEOUT - 2,
        "crc watchdog: IMG recorded before the abort limit");
  check_bank("crc watchdog");
  check_flt("crc watchdog");
  hung_owner_check("crc", MB_ENG_CRC);
  hung_status_check("crc hung");
  wr(REG_STATUS, 32'h3);

  // software key refused with the hang fault, keyed POST fails IMG at its decision,
  // the bus stays idle
  clocks(20);
  hung_quiet_clear();
  wr(IMG_LEN_REG, image.len);
  wr(IMG_BASE_REG, image.base);
  since = cycle;
  run_key(MB_TGT_IMG);
  tlm.hung_request(MB_ENG_CRC);
  clocks(HUNG_QUIET_CYCLES);
  hung_events_check("crc key refused", since, MB_ENG_CRC, 1);
  rd_check(REG_STATUS, 32'h1 << ST_BUSY_REFUSED, (32'h1 << ST_BUSY_REFUSED) | ST_SW_EVENTS,
           "crc: BUSY_REFUSED and no software run");
  wr(REG_STATUS, 32'h1 << ST_BUSY_REFUSED);
  tlm.wdog[MB_STG_IMG] = 1_048_576;
  hung_keyed_post("crc hung POST", 5'b10000);
  clocks(HUNG_QUIET_CYCLES);
  check_eq("crc: starts while held busy", hung_starts[MB_ENG_CRC], 0);
  check_eq("crc: AHB transfer cycles while held busy", hung_ahb_cycles, 0);
  check_flt("crc keys refused");

  hung_status_check("crc hung POST");

  // release: the POST and a software run read the image again
  hung_hold[MB_ENG_CRC] = 1'b0;
  tlm.engine_recover(MB_ENG_CRC);
  clocks(10);
  hung_status_check("crc released");
  tlm.set_engine(MB_STG_IMG, MB_ST_PASS, MB_UNIT_CRC, MB_CODE_NONE, 8'd0,
                 mb_tlm_pkg::img_cycles(image.len / 4, 0));
  hung_keyed_post("crc POST after release", 5'b10000);
  check(post_pass === 1'b1, "crc: POST after the release did not pass");
  img_case_run("crc after release", image, 0);
  rd(SEQ_OWNER, data);
  check_eq("crc: OWNER at the end", data, 0);
endtask
