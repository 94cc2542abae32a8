// WINDOW EDGES AGAINST THE SLICE REQUEST
// A window seen open in cycle w gives the request in w + 4 and the grant in w + 5.
// Open for four cycles, the window is seen closed as the request rises.
localparam int WIN_CLOSE_MAX = 9;

// win_open_for(cycles): the window is high at exactly that many edges
longint unsigned win_close_cycle;

task automatic win_open_for(input int unsigned cycles);
  rts_window(1'b1);
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rts_win = 1'b0;
  @(posedge clk);
  win_close_cycle = cycle;
endtask

// win_release(what): cycles from the closed window to rts_busy_o low
task automatic win_release(input string what, input int unsigned limit, output int released);
  released = -1;
  while (cycle - win_close_cycle < limit) begin
    if (rts_busy === 1'b0 && cycle - win_close_cycle > 4) begin
      released = int'(cycle - win_close_cycle);
      return;
    end
    @(posedge clk);
  end
  fail($sformatf("%s: rts_busy_o still high %0d cycles after the window closed", what, limit));
endtask

// win_check_start(what, open, rose): a slice only for a request made in the
// open window, with rts_busy_o at its fixed distance from the window's rise
task automatic win_check_start(input string what, input int open, input bit rose);
  if (!mb_tlm_pkg::mb_tlm_rts::window_slice(open)) begin
    check(!rose, {what, ": a slice started for a request made as the window closed"});
  end else begin
    check(rose, {what, ": no slice although the request came in an open window"});
    if (rose && rts_slices.size() != 0)
      check_eq({what, ": window rise to rts_busy_o"},
               32'(rts_slices[rts_slices.size()-1].start - rts_win_high_cycle),
               mb_tlm_pkg::RTS_REQ_CYCLES + mb_tlm_pkg::RTS_GNT_TO_BUSY);
  end
endtask

task automatic test_rts_close_cycle();
  int released;
  int unsigned rises_before;
  int low_mem;
  int high_mem;
  int dom;
  logic [31:0] dom_state;
  logic [31:0] slices;
  logic [31:0] data;
  check(BUILD == 0, "rts_close_cycle needs the scheduler of the large build");
  if (BUILD != 0) return;
  low_mem = 3;
  high_mem = 12;
  dom = 1;
  rts_begin();
  rts_model.item_en = (32'(1) << (16 + low_mem)) | (32'(1) << (16 + high_mem));
  rts_model.mem_words = 16;
  rts_write_config();
  mem_fill_random(low_mem);
  mem_fill_random(high_mem);
  rts_enable();

  for (int round = 0; round < 2; round++) begin
    for (int open = 1; open <= WIN_CLOSE_MAX; open++) begin
      string what;
      int unsigned rises;
      int unsigned ops;
      bit rose;
      bit counted;
      what = $sformatf("round %0d, window open %0d cycles", round, open);
      rises = rts_busy_rises;
      ops = mem_test_ops[low_mem] + mem_test_ops[high_mem];
      rd(SCHED_SLICES, slices);
      win_open_for(open);
      win_release(what, 200, released);
      clocks(8);
      rose = rts_busy_rises != rises;
      rd(SCHED_SLICES, data);
      counted = data != slices;
      check(rose == counted, $sformatf("%s: rts_busy_o rose %0d times, SLICES moved by %0d", what,
                                       rts_busy_rises - rises, data - slices));

      win_check_start(what, open, rose);
      if (!rose) begin
        check_eq({what, ": test accesses"}, mem_test_ops[low_mem] + mem_test_ops[high_mem], ops);
      end else begin
        // every slice here is cut by the window, however early
        rts_abort_cycle = rts_slices.size() != 0 ? rts_slices[rts_slices.size()-1].start : 0;
        figure($sformatf("rts_close_%0d_release_cycles", open), released);
        check(released >= 0 && released <= mb_tlm_pkg::RTS_RELEASE_LIMIT, $sformatf(
              "%s: released %0d cycles after the window closed", what, released));
      end
      rts_check_slices(what);
      rts_check_state(what);
    end
  end

  // a full window afterwards follows the rotation
  rises_before = rts_busy_rises;
  rts_window(1'b1);
  while (rts_busy_rises < rises_before + 3 && cycle < rts_win_high_cycle + 5_000) @(posedge clk);
  wait (rts_busy === 1'b0);
  rts_window(1'b0);
  rts_wait_idle("full window");
  rts_check_slices("full window");
  rts_check_state("full window");

  // the same edges on a domain item
  wr(SCHED_ITEM_EN, 32'(1) << dom);
  rd(SCHED_DOM_STATE0 + 16'(4 * dom), dom_state);
  for (int open = 1; open <= WIN_CLOSE_MAX; open++) begin
    string what;
    logic [31:0] preempts;
    bit rose;
    what = $sformatf("domain %0d, window open %0d cycles", dom, open);
    rd(SCHED_SLICES, slices);
    rd(SCHED_PREEMPTS, preempts);
    lbt_mon_clear();
    rises_before = rts_busy_rises;
    win_open_for(open);
    win_release(what, 200, released);
    clocks(8);
    rose = rts_busy_rises != rises_before;
    win_check_start(what, open, rose);
    rts_slices.delete();
    rd_check(SCHED_SLICES, slices + rose, '1, {what, ": SLICES"});
    rd_check(SCHED_PREEMPTS, preempts + rose, '1, {what, ": PREEMPTS"});
    rd_check(SCHED_DOM_STATE0 + 16'(4 * dom), dom_state, '1, {what, ": DOM_STATE"});
    check(lbt_clamp_rise[dom] < 0 && lbt_rst_pulses[dom] == 0, {what, ": domain clamped or reset"});
    if (!rose) check(lbt_iso_rise[dom] < 0, {what, ": isolation requested without a slice"});
    if (rose) begin
      rd_check(SCHED_LAST, {1'b1, 2'd0, 5'(dom), 1'b0, MB_ST_ABORTED, MB_UNIT_LBIST, 16'd0}, '1,
               {what, ": LAST"});
      check(released >= 0 && released <= mb_tlm_pkg::RTS_RELEASE_LIMIT, $sformatf(
            "%s: released %0d cycles after the window closed", what, released));
    end
    win_wait_ack_low(what, dom);
  end
  check_flt("window edges");
endtask

// RELEASE OF A SLICE WITHDRAWN AROUND ITS ACKNOWLEDGE
// The acknowledge comes 12 cycles after every request and then stays high
// for the hold time. Windows that close just before it withdraw a request
// whose acknowledge is already high but not yet seen.
localparam int WIN_ACK_LATE = 12;
localparam int WIN_ACK_HOLDS[5] = '{4, 24, 48, 96, 200};
localparam int WIN_CLOSE_FIRST = 6;  // window close offsets from the request rise
localparam int WIN_CLOSE_LAST = 14;

int unsigned win_ack_hold[MB_NDOM];  // 0 leaves the responder's delay as it is

for (genvar d = 0; d < MB_NDOM; d++) begin : g_win_dom
  always @(win_ack_hold[d]) if (win_ack_hold[d] != 0) g_dom[d].iso.set_delay(win_ack_hold[d]);
end

task automatic win_wait_ack_low(input string what, input int dom);
  longint unsigned from;
  from = cycle;
  while (iso_ack[dom] !== 1'b0 && cycle - from < 600) @(posedge clk);
  check(iso_ack[dom] === 1'b0, {what, ": acknowledge still high"});
  clocks(4);
endtask

task automatic test_rts_held_ack();
  int dom;
  int worst;
  int unsigned trials;
  int unsigned late_releases;
  check(BUILD == 0, "rts_held_ack needs the scheduler of the large build");
  if (BUILD != 0) return;
  dom = 2;
  rts_begin();
  rts_logic_setup(dom);
  trials = 1;
  worst = 0;
  late_releases = 0;
  iso_ack_late[dom] = WIN_ACK_LATE;

  foreach (WIN_ACK_HOLDS[k]) begin
    int hold_worst;
    win_ack_hold[dom] = WIN_ACK_HOLDS[k];
    hold_worst = 0;
    for (int offset = WIN_CLOSE_FIRST; offset <= WIN_CLOSE_LAST; offset++) begin
      string what;
      int released;
      longint unsigned from;
      what = $sformatf("acknowledge held %0d cycles, window closed %0d cycles after the request",
                       WIN_ACK_HOLDS[k], offset);
      lbt_mon_clear();
      rts_window(1'b1);
      from = cycle;
      while (iso_req[dom] !== 1'b1 && cycle < from + 200) @(posedge clk);
      check(iso_req[dom] === 1'b1, {what, ": no isolation request"});
      clocks(offset - 1);
      @(negedge clk);
      rts_win = 1'b0;
      @(posedge clk);
      win_close_cycle = cycle;
      win_release(what, 600, released);
      trials++;
      if (released > hold_worst) hold_worst = released;
      if (released > mb_tlm_pkg::RTS_RELEASE_LIMIT) begin
        late_releases++;
        fail($sformatf("%s: rts_busy_o low %0d cycles after the window closed, limit %0d", what,
                       released, mb_tlm_pkg::RTS_RELEASE_LIMIT));
      end

      // no reset for a withdrawn request
      check(iso_req[dom] === 1'b0, {what, ": request still high after the release"});
      if (lbt_clamp_rise[dom] < 0)
        check(lbt_rst_pulses[dom] == 0, {what, ": domain reset on a domain that was never clamped"});
      win_wait_ack_low(what, dom);
      if (lbt_clamp_rise[dom] < 0)
        check(lbt_rst_pulses[dom] == 0, {what, ": domain reset after the acknowledge fell"});
    end
    figure($sformatf("rts_held_ack_%0d_release_worst_cycles", WIN_ACK_HOLDS[k]), hold_worst);
    if (hold_worst > worst) worst = hold_worst;
  end
  iso_ack_late[dom] = 0;
  win_ack_hold[dom] = 2;

  // ordinary preemptions afterwards still release within 64 cycles
  for (int k = 0; k < 8; k++) begin
    int released;
    rts_window(1'b1);
    wait (rts_busy === 1'b1);
    clocks(RTS_ISO_OFFSETS + $urandom_range(400));
    @(negedge clk);
    rts_win = 1'b0;
    @(posedge clk);
    win_close_cycle = cycle;
    win_release("ordinary preemption", 200, released);
    if (released > worst) worst = released;
    check(released >= 0 && released <= mb_tlm_pkg::RTS_RELEASE_LIMIT, $sformatf(
          "ordinary preemption %0d: released after %0d cycles", k, released));
    clocks(8);
    trials++;
  end
  figure("rts_held_ack_release_worst_cycles", worst);
  figure("rts_held_ack_releases_over_limit", late_releases);
  rts_logic_check(dom, trials);
  rd_check(SCHED_PREEMPTS, 32'(trials), '1, "PREEMPTS");
  check_flt("acknowledge held after a withdrawal");
endtask

// SLICE SPACING AND ELIGIBILITY IN ONE LONG WINDOW
localparam int WIN_BUSY_GAP = mb_tlm_pkg::RTS_NEXT_CYCLES + 1;

task automatic test_rts_spacing();
  int dom;
  int gaps;
  int wrong;
  longint unsigned opened;
  rts_slice_t done_slices[$];
  check(BUILD == 0, "rts_spacing needs the scheduler of the large build");
  if (BUILD != 0) return;
  dom = 1;
  rts_begin();
  rts_model.item_en = 32'h0821_0002;  // domain 1, memories 0, 5 and 11
  rts_model.mem_words = 12;
  rts_write_config();
  wr(SCHED_LB_SEG_MASK, 32'h0000_0303);  // no service segment

  // The slice checks take the service mask as fixed, so the model drops
  // the domain that the empty mask makes ineligible instead.
  rts_model.item_en[dom] = 1'b0;
  for (int m = 0; m < MB_NMEM; m++) if (rts_model.item_en[16+m]) mem_fill_random(m);
  lbt_mon_clear();
  rts_enable();

  // no register read of the state table while the window is open
  rts_window(1'b1);
  @(posedge clk);
  opened = cycle;
  while (rts_busy_rises < 12 && cycle < opened + 5_000) @(posedge clk);
  wait (rts_busy === 1'b0);
  rts_window(1'b0);
  rts_wait_idle("long window");
  check(iso_req[dom] === 1'b0 && lbt_iso_rise[dom] < 0, "domain isolated with no service segment");

  done_slices = rts_slices;
  check(done_slices.size() >= 12, $sformatf("%0d slices in the window", done_slices.size()));
  if (done_slices.size() != 0)
    check_eq("window seen open to the first rts_busy_o", 32'(done_slices[0].start - opened),
             mb_tlm_pkg::RTS_REQ_CYCLES + 2);
  gaps = 0;
  wrong = 0;
  for (int i = 1; i < done_slices.size(); i++) begin
    int gap;
    gap = int'(done_slices[i].start - done_slices[i-1].stop);
    gaps++;
    if (gap != WIN_BUSY_GAP) begin
      wrong++;
      if (wrong <= 4)
        fail($sformatf("slice %0d: rts_busy_o low for %0d cycles before it, expected %0d", i, gap,
                       WIN_BUSY_GAP));
    end
  end
  figure("rts_spacing_gaps_checked", gaps);
  check_eq("slice gaps off the spacing", wrong, 0);
  rts_check_slices("long window");
  rts_check_state("long window");
  check_flt("slice spacing");
endtask

// SETTINGS TAKEN WHEN A SLICE IS PREPARED
task automatic win_slices_until(input int unsigned count, input string what);
  int unsigned rises;
  longint unsigned from;
  rises = rts_busy_rises;
  from = cycle;
  rts_window(1'b1);
  while (rts_busy_rises < rises + count && cycle < from + 20_000) @(posedge clk);
  wait (rts_busy === 1'b0);
  rts_window(1'b0);
  rts_wait_idle(what);
endtask

task automatic test_rts_prepared();
  logic [31:0] data;
  check(BUILD == 0, "rts_prepared needs the scheduler of the large build");
  if (BUILD != 0) return;
  rts_begin();
  rts_model.item_en = 32'h0084_0000;  // memories 2 and 7
  rts_model.mem_words = 64;
  rts_write_config();
  mem_fill_random(2);
  mem_fill_random(7);
  rts_enable();

  rts_window(1'b1);
  wait (rts_busy === 1'b1);
  clocks(40);
  wr(SCHED_MEM_WORDS, 32'd8);
  wr(SCHED_ITEM_EN, 32'h0080_0000);
  wait (rts_busy === 1'b0);
  clocks(2);
  check_eq("slices done at the writes", rts_slices.size(), 1);
  rts_check_slices("slice running at the writes");
  rts_model.item_en = 32'h0080_0000;
  rts_model.mem_words = 8;
  wait (rts_busy === 1'b1);
  wait (rts_busy === 1'b0);
  rts_window(1'b0);
  rts_wait_idle("after the writes");
  rts_check_slices("after the writes");
  rts_check_state("after the writes");
  rd_check(SCHED_MEM_STATE0 + 16'(4 * 2), {4'd0, 12'd64, 4'd0, 12'd64}, '1,
           "MEM_STATE2 kept while disabled");

  win_slices_until(3, "memory 7 alone");
  rts_check_slices("memory 7 alone");
  rts_check_state("memory 7 alone");
  rd_check(SCHED_MEM_STATE0 + 16'(4 * 2), {4'd0, 12'd64, 4'd0, 12'd64}, '1,
           "MEM_STATE2 still kept");

  // enabled again, memory 2 resumes at word 64 on its turn
  wr(SCHED_ITEM_EN, 32'h0084_0000);
  rts_model.item_en = 32'h0084_0000;
  win_slices_until(4, "both memories again");
  rts_check_slices("both memories again");
  rts_check_state("both memories again");
  rd(SCHED_MEM_STATE0 + 16'(4 * 2), data);
  check(data[11:0] > 64, "memory 2 did not resume");
  check_flt("settings taken at preparation");
endtask

// CLOCK FAILURE DURING SLICES
task automatic test_rts_clock_fault();
  int m;
  int unsigned rises;
  longint unsigned from;
  check(BUILD == 0, "rts_clock_fault needs the scheduler of the large build");
  if (BUILD != 0) return;
  m = 10;
  rts_begin();
  clk_model.power_on_reset();
  clkm_clear_counts();
  wr(FLT_MIN_ACT, 32'd16);
  clkm_program();
  clkm_plan_sources();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clkm_post_wait("CLK stage");
  rd_check(CLKM_RESULT, {9'd0, MB_ST_PASS, MB_UNIT_CLK, 16'd0}, '1, "CLK stage");
  check(err_n === 1'b1 && clk_degraded === 1'b0, "clock fault before the slices");

  rts_model.item_en = 32'(1) << (16 + m);
  rts_model.mem_words = 64;
  rts_write_config();
  mem_fill_random(m);
  rts_enable();
  rts_window(1'b1);
  wait (rts_busy === 1'b1);
  clocks(100);

  // clock 2 stops inside the slice
  clkm_stop(2);
  from = cycle;
  while (err_n !== 1'b0 && cycle < from + 3_000) @(posedge clk);
  check(err_n === 1'b0, "the stopped clock was not flagged");
  figure("rts_clock_fault_flag_cycles", cycle - from);

  // the event crosses from clk_ref after the fatal flop has set
  from = cycle;
  while (clk_degraded !== 1'b1 && cycle < from + 200) @(posedge clk);
  check(clk_degraded === 1'b1, "clk_degraded_o low after the clock fault");
  rd_check(SCHED_STATUS, 32'h3, 32'h0000_0003, "scheduler STATUS after the clock fault");
  rd_check(FLT_STATUS, 32'h1 << MB_SRC_CLK, (32'h1 << MB_SRC_CLK) | (32'h1 << MB_SRC_SUP),
           "fault STATUS after the clock fault");

  rises = rts_busy_rises;
  from = cycle;
  while (rts_busy_rises < rises + 2 && cycle < from + 5_000) @(posedge clk);
  check(rts_busy_rises >= rises + 2, "slices stopped after the clock fault");
  wait (rts_busy === 1'b0);
  rts_window(1'b0);
  rts_wait_idle("clock fault");
  rts_check_slices("clock fault");
  rts_check_state("clock fault");
  rd_check(SCHED_PREEMPTS, 32'h0, '1, "slices preempted by the clock fault");
endtask

// ROTATION OVER PASSING DOMAIN SLICES AND MEMORY SLICES
task automatic test_rts_mixed_rotation();
  int unsigned rises;
  longint unsigned from;
  check(BUILD == 0, "rts_mixed_rotation needs the scheduler of the large build");
  if (BUILD != 0) return;
  rts_begin();
  lbt.power_on_reset();
  lbt_load(lbt_case_name("short"));
  lbt_program();
  rts_model.item_en = 32'h8002_0009;  // domains 0 and 3, memories 1 and 15
  rts_model.mem_words = 32;
  rts_write_config();
  mem_fill_random(1);
  mem_fill_random(15);
  rts_enable();

  rises = rts_busy_rises;
  from = cycle;
  rts_window(1'b1);
  while (rts_busy_rises < rises + 12 && cycle < from + 200_000) @(posedge clk);
  wait (rts_busy === 1'b0);
  rts_window(1'b0);
  rts_wait_idle("mixed rotation");
  check_eq("slices in the window", rts_slices.size(), 12);

  while (rts_slices.size() != 0) begin
    rts_slice_t slice;
    rts_words_t words;
    int predicted;
    int observed;
    int run_seg;
    logic [22:0] result;
    slice = rts_slices.pop_front();
    words = rts_slice_words(slice);
    predicted = rts_model.prepare(lbt.mask_service);
    observed = (words.mem >= 0) ? mb_tlm_pkg::RTS_FIRST_MEM_ITEM + words.mem : slice.dom;
    check_eq($sformatf("slice at %0d: item", slice.start), observed, predicted);
    if (observed != predicted) break;
    run_seg = 0;
    if (words.mem >= 0) begin
      check_eq($sformatf("slice at %0d: first word", slice.start), words.first,
               rts_model.mem_addr[words.mem]);
      check_eq($sformatf("slice at %0d: words", slice.start), words.complete, rts_model.mem_words);
      result = {MB_ST_PASS, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0};
      rts_model.slice_end(observed, 0, rts_model.mem_words, result,
                          (words.first + words.complete) % 4096, lbt.mask_service);
      mem_compare_macro(words.mem, $sformatf("slice at %0d", slice.start));
    end else begin
      run_seg = rts_model.segment(observed, lbt.mask_service);
      lbt.run(MB_OWN_SLICE, LBT_CONTINUE, observed, run_seg);
      result = lbt.result;
      check(result[22:20] == MB_ST_PASS, "model: domain slice does not pass");
      rts_model.slice_end(observed, run_seg, rts_model.mem_words, result, 0, lbt.mask_service);
    end
    rts_last_item = observed;
    rts_last_result = result;
    rts_last_valid = 1'b1;
  end
  mem_trace.delete();
  rts_check_state("mixed rotation");
  rd_check(SCHED_COVERED, 32'h0000_0009, 32'h8002_0009, "COVERED after three turns each");
  rd_check(SCHED_PREEMPTS, 32'h0, '1, "PREEMPTS");
  check_flt("mixed rotation");
endtask
