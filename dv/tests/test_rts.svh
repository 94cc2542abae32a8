// SCHEDULER REGISTERS
localparam logic [15:0] SCHED_STATUS = 16'h9000;
localparam logic [15:0] SCHED_ITEM_EN = 16'h9004;
localparam logic [15:0] SCHED_MEM_WORDS = 16'h9008;
localparam logic [15:0] SCHED_PRESCALE = 16'h900C;
localparam logic [15:0] SCHED_PERIOD = 16'h9010;
localparam logic [15:0] SCHED_LAST = 16'h9014;
localparam logic [15:0] SCHED_SLICES = 16'h9018;
localparam logic [15:0] SCHED_PREEMPTS = 16'h901C;
localparam logic [15:0] SCHED_COVERED = 16'h9020;
localparam logic [15:0] SCHED_LATE = 16'h9024;
localparam logic [15:0] SCHED_DOM_STATE0 = 16'h9040;
localparam logic [15:0] SCHED_MEM_STATE0 = 16'h9080;
localparam logic [15:0] SCHED_AGE0 = 16'h9100;

// LOGIC TEST REGISTERS USED BY SLICES
localparam logic [15:0] SCHED_LB_SEG_MASK = 16'h6004;
localparam logic [15:0] SCHED_LB_CHAIN_LEN0 = 16'h6020;
localparam logic [15:0] SCHED_LB_SEG_DESC0 = 16'h6030;
localparam logic [15:0] SCHED_LB_LANE0 = 16'h6040;

localparam logic [3:0] SCHED_SVC_MASK = 4'b1100;
localparam logic [31:0] SCHED_BUSY_EVENTS = 32'h0000_0040;

mb_tlm_pkg::mb_tlm_rts rts_model;

// SLICE MONITOR
// A slice runs from the rise of rts_busy_o to its fall. The domain comes
// from the isolation request, the memory from the test accesses.
typedef struct {
  longint unsigned start;
  longint unsigned stop;
  int              dom;
  longint unsigned win_low;  // first cycle of the window closing inside the slice, 0 if none
} rts_slice_t;

rts_slice_t      rts_slices[$];
rts_slice_t      rts_open;
bit              rts_busy_seen;
bit              rts_win_seen;
longint unsigned rts_win_low_cycle;
longint unsigned rts_win_high_cycle;
longint unsigned rts_release_worst;
int unsigned     rts_release_count;
int unsigned     rts_busy_rises;
int unsigned     rts_unseen_slices;
longint unsigned rts_abort_cycle;  // a stop key or supply fault inside a slice, set by the test
int              rts_last_item;
logic [22:0]     rts_last_result;
bit              rts_last_valid;

always @(posedge clk) begin
  if (rst_ret_n !== 1'b1) begin
    rts_busy_seen = 1'b0;
    rts_win_seen  = 1'b0;
  end else begin
    if (rts_win === 1'b0 && rts_win_seen) rts_win_low_cycle = cycle;
    if (rts_win === 1'b1 && !rts_win_seen) rts_win_high_cycle = cycle;
    if (rts_busy === 1'b1 && !rts_busy_seen) begin
      rts_open = '{cycle, 0, -1, 0};
      rts_busy_rises++;
    end
    if (rts_busy === 1'b1) begin
      for (int d = 0; d < MB_NDOM; d++) if (iso_req[d] === 1'b1) rts_open.dom = d;
      if (rts_win === 1'b0 && rts_open.win_low == 0) rts_open.win_low = cycle;
    end
    if (rts_busy === 1'b0 && rts_busy_seen) begin
      rts_open.stop = cycle;
      if (rts_open.win_low != 0) begin
        longint unsigned released;
        released = cycle - rts_open.win_low;
        rts_release_count++;
        if (released > rts_release_worst) rts_release_worst = released;
        if (released > mb_tlm_pkg::RTS_RELEASE_LIMIT) begin
          fail($sformatf("rts_busy_o fell %0d cycles after the window closed", released));
        end
      end
      rts_slices.push_back(rts_open);
    end
    rts_busy_seen = rts_busy === 1'b1;
    rts_win_seen  = rts_win === 1'b1;
  end
end

// SET-UP
task automatic rts_begin();
  mem_begin();
  rts_model = new();
  rts_slices.delete();
  rts_unseen_slices = 0;
  rts_abort_cycle = 0;
  rts_last_valid = 1'b0;
  mem_trace.delete();
  mem_capture = MEM_CAPTURE_ALL;
  for (int d = 0; d < MB_NDOM; d++) wr(SCHED_LB_CHAIN_LEN0 + 16'(4 * d), CHAIN_LEN - 1);
endtask

task automatic rts_write_config();
  wr(SCHED_ITEM_EN, rts_model.item_en);
  wr(SCHED_MEM_WORDS, 32'(rts_model.mem_words));
  wr(SCHED_PRESCALE, 32'(rts_model.prescale));
  wr(SCHED_PERIOD, 32'(rts_model.period));
endtask

task automatic rts_enable(input bit on = 1'b1);
  run_key(MB_TGT_SCHED, on ? MB_KEY_START : KEY_STOP);
  clocks(3);
endtask

task automatic rts_window(input bit open);
  @(negedge clk);
  rts_win = open;
endtask

// rts_wait_idle(what): busy low, with the limit of a released slice; a
// grant can still come two cycles after the window closes
task automatic rts_wait_idle(input string what, input int unsigned limit = 200);
  int unsigned waited;
  clocks(3);
  waited = 3;
  while (rts_busy !== 1'b0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(rts_busy === 1'b0, $sformatf("%s: rts_busy_o still high after %0d cycles", what, waited));
  clocks(4);
endtask

// TRANSPARENT WORDS OF ONE SLICE
// A word is complete once its five accesses have reached the macro; the
// collar's own restore write of a cut word makes at most four.
typedef struct {
  int mem;
  int first;
  int complete;
  int accesses;
} rts_words_t;

function automatic rts_words_t rts_slice_words(input rts_slice_t slice);
  rts_words_t words;
  int last;
  int count;
  words = '{-1, -1, 0, 0};
  last = -1;
  count = 0;
  foreach (mem_trace[i]) begin
    if (mem_trace[i].at < slice.start || mem_trace[i].at > slice.stop) continue;
    words.accesses++;
    if (words.mem < 0) begin
      words.mem = mem_trace[i].mem;
      words.first = mem_trace[i].addr;
    end
    if (mem_trace[i].addr != last) begin
      if (count >= 5) words.complete++;
      last = mem_trace[i].addr;
      count = 0;
    end
    count++;
  end
  if (count >= 5) words.complete++;
  return words;
endfunction

// rts_check_slices(what): every finished slice against the rotation, the
// resume points and the scoreboard
task automatic rts_check_slices(input string what);
  while (rts_slices.size() != 0) begin
    rts_slice_t slice;
    rts_words_t words;
    int predicted;
    int observed;
    int run_seg;
    int next;
    logic [22:0] result;
    slice = rts_slices.pop_front();
    words = rts_slice_words(slice);
    predicted = rts_model.prepare(SCHED_SVC_MASK);
    observed = (words.mem >= 0) ? mb_tlm_pkg::RTS_FIRST_MEM_ITEM + words.mem : slice.dom;

    // a memory slice cut before its first access shows nothing at the ports
    if (observed < 0 && predicted >= mb_tlm_pkg::RTS_FIRST_MEM_ITEM && slice.win_low != 0) begin
      observed = predicted;
      words.mem = predicted - mb_tlm_pkg::RTS_FIRST_MEM_ITEM;
      words.first = rts_model.mem_addr[words.mem];
      rts_unseen_slices++;
    end
    if (observed != predicted) begin
      fail($sformatf("%s: slice at %0d took item %0d, rotation expects %0d", what, slice.start,
                     observed, predicted));
    end
    run_seg = 0;
    next = 0;
    if (words.mem >= 0) begin
      int m;
      m = words.mem;
      check_eq($sformatf("%s: memory %0d slice starts at its resume address", what, m), words.first,
               rts_model.mem_addr[m]);
      next = (words.first + words.complete) % 4096;

      // aborted when the abort (two cycles after the window closes) rises before done
      if ((slice.win_low != 0 && slice.win_low + 5 <= slice.stop) ||
          (rts_abort_cycle >= slice.start && rts_abort_cycle < slice.stop)) begin
        result = {MB_ST_ABORTED, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0};
      end else begin
        result = {MB_ST_PASS, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0};
        check_eq($sformatf("%s: memory %0d words of a whole slice", what, m), words.complete,
                 rts_model.mem_words);
      end
      mem_compare_macro(m, $sformatf("%s: after the slice at %0d", what, slice.start));
    end else begin
      check(slice.dom >= 0, $sformatf("%s: slice at %0d owns neither memory nor domain", what,
                                      slice.start));
      if (slice.dom >= 0) begin
        run_seg = rts_model.segment(slice.dom, SCHED_SVC_MASK);
        result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_CFG, 8'd0};
        tlm.flt_event(MB_SRC_LOGIC_CFG, MB_CODE_LB_CFG, 8'd0);
      end
    end
    if (observed == predicted) begin
      rts_model.slice_end(observed, run_seg, rts_model.mem_words, result, next, SCHED_SVC_MASK);
    end
    rts_last_item = observed;
    rts_last_result = result;
    rts_last_valid = 1'b1;
  end
  if (rts_busy !== 1'b1) mem_trace.delete();
endtask

// rts_check_state(what): counters and per-item state against the model
task automatic rts_check_state(input string what);
  if (rts_last_valid) begin
    rd_check(SCHED_LAST, {1'b1, 2'd0, 5'(rts_last_item), 1'b0, rts_last_result}, '1, {what, ": LAST"});
  end
  rd_check(SCHED_SLICES, rts_model.slices, '1, {what, ": SLICES"});
  rd_check(SCHED_PREEMPTS, rts_model.preempts, '1, {what, ": PREEMPTS"});
  rd_check(SCHED_COVERED, rts_model.covered, '1, {what, ": COVERED"});
  for (int m = 0; m < MB_NMEM; m++) begin
    if (!rts_model.item_en[16+m]) continue;
    rd_check(SCHED_MEM_STATE0 + 16'(4 * m), {4'd0, 12'(rts_model.mem_done[m]), 4'd0,
                                             12'(rts_model.mem_addr[m])}, '1, $sformatf(
             "%s: MEM_STATE%0d", what, m));
  end
  for (int d = 0; d < MB_NDOM; d++) begin
    if (!rts_model.item_en[d]) continue;
    rd_check(SCHED_DOM_STATE0 + 16'(4 * d), {24'd0, rts_model.seg_done[d], 2'd0,
                                             2'(rts_model.seg[d])}, 32'h0000_00F3, $sformatf(
             "%s: DOM_STATE%0d", what, d));
  end
endtask

// SCHEDULER ENABLE, WINDOW TIMING AND THE STOP KEY
// Small build: window 9 is unmapped and the scheduler key is ignored.
task automatic rts_absent();
  logic [31:0] data;
  logic err;
  mem_begin();
  apb.read(SCHED_STATUS, data, err);
  check(err === 1'b1, "window 9 read without PSLVERR in the small build");
  run_key(MB_TGT_SCHED);
  rts_window(1'b1);
  clocks(300);
  check_eq("slices in the small build", rts_busy_rises, 0);
  check(rts_busy === 1'b0, "rts_busy_o in the small build");
  rd_check(REG_STATUS, 32'h0, 32'h0004_00FF, "STATUS after a scheduler key in the small build");
  rts_window(1'b0);
  check_flt("scheduler key in the small build");
endtask

task automatic test_rts_enable();
  logic [31:0] data;
  logic err;
  longint unsigned opened;
  if (BUILD == 1) begin
    rts_absent();
    return;
  end
  rts_begin();
  rts_model.item_en = 32'h0010_0000;
  rts_model.mem_words = 64;
  rts_write_config();
  mem_fill_random(4);

  // no slice while the scheduler is disabled, nor after an unprivileged key
  rts_window(1'b1);
  clocks(200);
  check_eq("slices with the scheduler disabled", rts_busy_rises, 0);
  apb.write_err(REG_RUN_CTRL, {24'd0, MB_TGT_SCHED, MB_KEY_START}, PROT_USER, err);
  check(err === 1'b1, "unprivileged scheduler key without PSLVERR");
  tlm.flt_event(MB_SRC_ACCESS, MB_CODE_ACCESS, 8'(MB_WIN_REG));
  clocks(50);
  check_eq("slices after an unprivileged key", rts_busy_rises, 0);
  rd_check(SCHED_STATUS, 32'h2, 32'h0000_000F, "STATUS with the window open, disabled");
  rts_window(1'b0);
  clocks(4);

  // keyed enable: STATUS in three windows
  rts_enable();
  rd_check(SCHED_STATUS, 32'h1, 32'h0000_000F, "STATUS.EN");
  rd_check(REG_STATUS, 32'h1 << 18, 32'h0004_0000, "STATUS.SCHED_ON");
  rd_check(SEQ_STATUS, 32'h10, 32'h0000_0010, "seq STATUS.SCHED");

  // request four cycles after the window is seen, busy two cycles later
  rts_window(1'b1);
  @(posedge clk);
  opened = cycle;
  while (rts_busy !== 1'b1 && cycle < opened + 40) @(posedge clk);
  figure("rts_window_to_busy_cycles", cycle - opened);
  check_eq("window seen to rts_busy_o", 32'(cycle - opened), mb_tlm_pkg::RTS_REQ_CYCLES + 2);
  mem_fn_random(4, 20);
  clocks(64 * 7 + 100);
  rts_window(1'b0);
  rts_wait_idle("first window");
  mem_fn_drain(400, "first window");
  rts_check_slices("first window");
  rts_check_state("first window");

  // the stop key aborts a running slice and disables the scheduler
  rts_window(1'b1);
  wait (rts_busy === 1'b1);
  clocks(100);
  rts_abort_cycle = cycle;
  rts_enable(1'b0);
  rts_wait_idle("stop key", 80);
  rd_check(SCHED_STATUS, 32'h2, 32'h0000_000F, "STATUS after the stop key");
  rd_check(REG_STATUS, 32'h0, 32'h0004_0000, "STATUS.SCHED_ON after the stop key");
  clocks(100);
  check(rts_busy === 1'b0, "slice started after the stop key");
  rts_window(1'b0);
  rts_check_slices("stop key");
  rts_check_state("stop key");
  check_flt("scheduler enable");
endtask

// rts_memory_active(): a memory slice is between its first and last access
function automatic bit rts_memory_active();
  if (rts_busy !== 1'b1) return 1'b0;
  for (int m = 0; m < MB_NMEM; m++) begin
    if (mem_test_ops[m] != 0 && mem_test_last[m] >= rts_open.start && mem_test_last[m] + 3 >= cycle)
      return 1'b1;
  end
  return 1'b0;
endfunction

// ROTATION OVER DOMAINS AND MEMORIES
// Domain slices meet a service segment with no records, which fails as a
// configuration error, so the rotation sees failing domains as well.
task automatic test_rts_rotation();
  int windows;
  rts_begin();
  rts_model.item_en = 32'h1008_0006;  // domains 1 and 2, memories 3 and 12
  rts_model.mem_words = 1024;
  rts_write_config();
  wr(SCHED_LB_SEG_DESC0 + 16'h8, 32'h0000_0010);
  wr(SCHED_LB_SEG_DESC0 + 16'hC, 32'h0000_0018);
  mem_fill_random(3);
  mem_fill_random(12);
  rts_enable();
  windows = 10;
  for (int w = 0; w < windows; w++) begin
    int started;
    started = rts_busy_rises;
    rts_window(1'b1);
    mem_fn_random(3, 20);
    mem_fn_random(12, 20);

    // close inside a memory slice, at a random point after the second slice
    while (rts_busy_rises < started + 2 && cycle < rts_win_high_cycle + 40_000) @(posedge clk);
    clocks($urandom_range(6_000));
    while (!rts_memory_active() && cycle < rts_win_high_cycle + 60_000) @(posedge clk);
    rts_window(1'b0);
    rts_wait_idle($sformatf("window %0d", w));
    rts_check_slices($sformatf("window %0d", w));
    rts_check_state($sformatf("window %0d", w));

    // traffic between windows
    mem_fn_random(3, 30);
    mem_fn_random(12, 30);
    mem_fn_drain(400, $sformatf("traffic after window %0d", w));
  end
  check(rts_model.covered[19] || rts_model.covered[28], "no memory covered in ten windows");
  figure("rts_rotation_slices", rts_model.slices);
  check_flt("rotation");
endtask

// PREEMPTION AT EVERY CYCLE OF A MEMORY SLICE AND ACROSS A LOGIC SLICE
// ISOLATION RULES AT THE PORTS
// A clamped domain is released only after a domain reset. A request that is
// withdrawn before the clamps rose owes no reset, even when its acknowledge
// comes later, and a domain that was never clamped never sees a reset.
bit          rts_clamp_seen     [MB_NDOM];
bit          rts_reset_in_clamp [MB_NDOM];
bit          rts_req_seen       [MB_NDOM];
bit          rts_reset_in_req   [MB_NDOM];
bit          rts_ack_seen       [MB_NDOM];
bit          rts_unclamped_seen [MB_NDOM];
int unsigned rts_withdrawals;
int unsigned rts_late_acks;  // acknowledges that rose after their request was withdrawn
int unsigned rts_unclamped_resets;
int unsigned iso_ack_late       [MB_NDOM];  // late-acknowledge delay of each responder, 0 off

for (genvar d = 0; d < MB_NDOM; d++) begin : g_rts_dom
  always @(iso_ack_late[d]) g_dom[d].iso.set_late(iso_ack_late[d]);
end

always @(posedge clk) begin
  for (int d = 0; d < MB_NDOM; d++) begin
    if (rst_ret_n !== 1'b1) begin
      rts_clamp_seen[d] = 1'b0;
      rts_req_seen[d]   = 1'b0;
      rts_ack_seen[d]   = 1'b0;
      rts_unclamped_seen[d] = 1'b0;
      continue;
    end

    // no reset reaches a domain without its clamps
    if (dom_rst_n[d] === 1'b0 && clamp[d] !== 1'b1) begin
      if (!rts_unclamped_seen[d]) begin
        rts_unclamped_resets++;
        fail($sformatf("domain %0d: domain reset while the domain is not clamped", d));
      end
      rts_unclamped_seen[d] = 1'b1;
    end else begin
      rts_unclamped_seen[d] = 1'b0;
    end

    // clamps
    if (clamp[d] === 1'b1 && !rts_clamp_seen[d]) rts_reset_in_clamp[d] = 1'b0;
    if (clamp[d] === 1'b1 && dom_rst_n[d] === 1'b0) rts_reset_in_clamp[d] = 1'b1;
    if (clamp[d] !== 1'b1 && rts_clamp_seen[d] && !rts_reset_in_clamp[d]) begin
      fail($sformatf("domain %0d left its clamps without a domain reset", d));
    end
    rts_clamp_seen[d] = clamp[d] === 1'b1;

    // requests withdrawn without a reset, and acknowledges after them
    if (iso_req[d] === 1'b1 && !rts_req_seen[d]) rts_reset_in_req[d] = 1'b0;
    if (iso_req[d] === 1'b1 && dom_rst_n[d] === 1'b0) rts_reset_in_req[d] = 1'b1;
    if (iso_req[d] !== 1'b1 && rts_req_seen[d] && !rts_reset_in_req[d]) rts_withdrawals++;
    if (iso_req[d] !== 1'b1 && iso_ack[d] === 1'b1 && !rts_ack_seen[d]) rts_late_acks++;
    rts_req_seen[d] = iso_req[d] === 1'b1;
    rts_ack_seen[d] = iso_ack[d] === 1'b1;
  end
end

task automatic rts_preempt_trial(input string what, input int offset, input bit on_capture = 1'b0,
                                 input int dom = 0);
  rts_window(1'b1);
  wait (rts_busy === 1'b1);
  if (on_capture) begin
    clocks(offset);
    while (!(cg_en[2*dom+:2] === 2'b11 && scan_en[dom] === 1'b0)) @(posedge clk);
  end else begin
    clocks(offset);
  end
  rts_win <= 1'b0;
  rts_wait_idle(what);
endtask

// rts_logic_setup(dom): a short first interval, then one that never ends,
// so every later slice of the domain resumes at interval 1
task automatic rts_logic_setup(input int dom);
  logic [31:0] lane;
  rts_slices.delete();
  rts_model.item_en = 32'(1) << dom;
  rts_write_config();
  wr(SCHED_LB_SEG_DESC0 + 16'h8, 32'h0000_0210);
  wr(16'h6100 + 16'(4 * 16), 32'h0000_000A);
  wr(16'h6100 + 16'(4 * 17), 32'h0000_EA60);
  rts_enable();
  rts_window(1'b1);
  wait (rts_busy === 1'b1);
  clocks(3_000);
  rts_win <= 1'b0;
  rts_wait_idle("logic first interval");
  rd(SCHED_DOM_STATE0 + 16'(4 * dom), lane);
  check_eq("lane interval after the first logic slice", lane[23:18], 1);
endtask

// rts_logic_check(dom, trials): the lane still resumes at interval 1
task automatic rts_logic_check(input int dom, input int unsigned trials);
  logic [31:0] lane;
  rd(SCHED_DOM_STATE0 + 16'(4 * dom), lane);
  note($sformatf("domain %0d lane after %0d preemptions: segment %0d interval %0d owner %0d", dom,
                 trials, lane[17:16], lane[23:18], lane[25:24]));
  check_eq("logic slices resume: lane owner", lane[25:24], MB_OWN_SLICE);
  check_eq("logic slices resume: lane segment", lane[17:16], 2);
  check_eq("logic slices resume: lane interval", lane[23:18], 1);
  rd_check(SCHED_DOM_STATE0 + 16'(4 * dom), 32'h0, 32'h0000_00F3,
           "logic item SEG and DONE after preemptions only");
  rd_check(SCHED_LAST, {1'b1, 2'd0, 5'(dom), 1'b0, MB_ST_ABORTED, MB_UNIT_LBIST, 16'd0}, '1,
           "LAST after a preempted logic slice");
  rts_slices.delete();
  figure("rts_isolation_withdrawals", rts_withdrawals);
  figure("rts_late_acknowledges", rts_late_acks);
  check_eq("domain resets without clamps", rts_unclamped_resets, 0);
endtask

// The logic sweep starts past the isolation handshake; rts_preempt_iso
// covers the first cycles.
localparam int RTS_ISO_OFFSETS = 16;

task automatic test_rts_preempt();
  int dom;
  int m;
  int unsigned trials;
  m = 9;
  dom = 2;
  rts_begin();
  rts_model.item_en = 32'(1) << (16 + m);
  rts_model.mem_words = 16;
  rts_write_config();
  mem_fill_random(m);
  rts_enable();

  // memory slice: every offset from the grant to beyond the slice
  for (int offset = 0; offset < 16 * 7 + 24; offset++) begin
    rts_preempt_trial($sformatf("memory offset %0d", offset), offset);
    rts_check_slices($sformatf("memory offset %0d", offset));
  end
  for (int k = 0; k < 40; k++) begin
    rts_preempt_trial("memory random", $urandom_range(140));
    rts_check_slices("memory random");
  end
  rts_check_state("memory preemption");
  figure("rts_release_worst_memory_cycles", rts_release_worst);
  figure("rts_slices_cut_before_any_access", rts_unseen_slices);

  // logic slice: every offset over 600 cycles, random ones and capture pulses
  rts_enable(1'b0);
  rts_logic_setup(dom);
  trials = 1;
  for (int offset = RTS_ISO_OFFSETS; offset < RTS_ISO_OFFSETS + 600; offset++) begin
    rts_preempt_trial($sformatf("logic offset %0d", offset), offset);
    trials++;
  end
  for (int k = 0; k < 20; k++) begin
    rts_preempt_trial("logic random", RTS_ISO_OFFSETS + $urandom_range(3_000));
    trials++;
  end
  for (int k = 0; k < 12; k++) begin
    rts_preempt_trial("logic capture", $urandom_range(400), 1'b1, dom);
    trials++;
  end
  rts_logic_check(dom, trials);
  rd_check(SCHED_PREEMPTS, 32'(rts_model.preempts + trials), '1, "PREEMPTS");
  figure("rts_preemptions", rts_release_count);
  figure("rts_release_worst_cycles", rts_release_worst);
  check(rts_release_worst <= mb_tlm_pkg::RTS_RELEASE_LIMIT, "release target missed");
  check_flt("preemption");
endtask

localparam int RTS_LATE_ACK_MIN = 4;
localparam int RTS_LATE_ACK_MAX = 16;

// rts_wait_ack_low(what, dom): the responder has dropped a late acknowledge
task automatic rts_wait_ack_low(input string what, input int dom);
  int unsigned waited;
  waited = 0;
  while (iso_ack[dom] !== 1'b0 && waited < 100) begin
    @(posedge clk);
    waited++;
  end
  check(iso_ack[dom] === 1'b0, {what, ": acknowledge still high"});
  clocks(4);
endtask

// Preemption inside the isolation handshake of a logic slice, where a
// request withdrawn before its acknowledge is seen owes no domain reset.
task automatic test_rts_preempt_iso();
  int dom;
  int unsigned trials;
  dom = 2;
  rts_begin();
  rts_logic_setup(dom);
  trials = 1;
  for (int round = 0; round < 4; round++) begin
    for (int offset = 0; offset < RTS_ISO_OFFSETS; offset++) begin
      rts_preempt_trial($sformatf("isolation offset %0d", offset), offset);
      trials++;
    end
  end

  // the responder acknowledges late, also after the request was withdrawn
  for (int delay = RTS_LATE_ACK_MIN; delay <= RTS_LATE_ACK_MAX; delay += 4) begin
    iso_ack_late[dom] = delay;
    for (int offset = 0; offset < RTS_ISO_OFFSETS; offset++) begin
      rts_preempt_trial($sformatf("late acknowledge %0d, offset %0d", delay, offset), offset);
      rts_wait_ack_low($sformatf("late acknowledge %0d, offset %0d", delay, offset), dom);
      trials++;
    end
  end
  iso_ack_late[dom] = 0;
  check(rts_late_acks != 0, "no acknowledge came after a withdrawn request");
  rts_logic_check(dom, trials);
  rd_check(SCHED_PREEMPTS, 32'(trials), '1, "PREEMPTS");
  figure("rts_release_worst_isolation_cycles", rts_release_worst);
  check(rts_release_worst <= mb_tlm_pkg::RTS_RELEASE_LIMIT, "release target missed");
  check_flt("preemption in the isolation handshake");
endtask

// PERIOD MISS
task automatic test_rts_period();
  logic [31:0] age16;
  logic [31:0] age17;
  logic [31:0] late;
  int misses;
  rts_begin();
  rts_model.item_en = 32'h0003_0000;
  rts_model.prescale = 9;
  rts_model.period = 5;
  rts_model.mem_words = 2048;
  rts_write_config();
  rts_enable();
  clocks(273);
  rts_enable(1'b0);

  // equal ages, and five misses of each item: 27 or 28 ticks of period 5
  rd(SCHED_AGE0 + 16'(4 * 16), age16);
  rd(SCHED_AGE0 + 16'(4 * 17), age17);
  rd(SCHED_LATE, late);
  figure("rts_period_age_ticks", age16);
  check_eq("ages of both items", age16, age17);
  check(age16 == 2 || age16 == 3, $sformatf("AGE16 is %0d after 27 or 28 ticks", age16));
  check_eq("LATE", late, 32'h0003_0000);
  rd_check(SCHED_AGE0, 32'h0, '1, "AGE0 of a disabled item");
  misses = 5;
  for (int k = 0; k < misses; k++) begin
    tlm.flt_event(MB_SRC_RTS_PERIOD, MB_CODE_RTS_PERIOD, 8'd16);
    tlm.flt_event(MB_SRC_RTS_PERIOD, MB_CODE_RTS_PERIOD, 8'd17);
  end
  check_flt("period misses");
  rd_check(FLT_CAUSE, 32'h1 << MB_SRC_RTS_PERIOD, 32'h1 << MB_SRC_RTS_PERIOD, "CAUSE while late");
  wr(FLT_STATUS, 32'h1 << MB_SRC_RTS_PERIOD);
  rd_check(FLT_STATUS, 32'h1 << MB_SRC_RTS_PERIOD, 32'h1 << MB_SRC_RTS_PERIOD,
           "W1C ignored while an item is late");

  // ages hold while disabled
  clocks(200);
  rd_check(SCHED_AGE0 + 16'(4 * 16), age16, '1, "AGE16 held while disabled");

  // two full slices cover memory 0: AGE zero, LATE clear, COVERED set
  wr(SCHED_PERIOD, 0);
  rts_model.period = 0;
  mem_fill_random(0);
  rts_model.item_en = 32'h0001_0000;
  wr(SCHED_ITEM_EN, rts_model.item_en);
  rts_enable();
  rts_window(1'b1);
  while (rts_busy_rises < 2) @(posedge clk);
  wait (rts_busy === 1'b0);
  begin
    longint unsigned covered_at;
    covered_at = cycle;
    clocks(3);
    rd(SCHED_AGE0 + 16'(4 * 16), age16);
    check(age16 <= (cycle - covered_at) / 10 + 1, $sformatf(
          "AGE16 is %0d, %0d cycles after the covering slice", age16, cycle - covered_at));
  end
  rts_window(1'b0);
  rts_wait_idle("cover memory 0");
  rts_check_slices("cover memory 0");
  rts_check_state("cover memory 0");
  rd_check(SCHED_LATE, 32'h0, '1, "LATE after covering memory 0 and disabling memory 1");
  wr(SCHED_COVERED, 32'h0001_0000);
  rd_check(SCHED_COVERED, 32'h0, '1, "COVERED after W1C");
  wr(FLT_STATUS, 32'h1 << MB_SRC_RTS_PERIOD);
  tlm.flt_clear(16'h1 << MB_SRC_RTS_PERIOD);
  check_flt("after the coverage");
endtask

// DR2: SOFTWARE STARTS REFUSED WHILE THE SCHEDULER IS ENABLED
task automatic rts_refused_starts(input string what);
  run_key(MB_TGT_LBIST);
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_LBIST));
  run_key(MB_TGT_MBIST, MB_KEY_START, 6'b000001);
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_MBIST));
  run_key(MB_TGT_MBIST);
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_MBIST));
  run_key(MB_TGT_POST);
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_POST));
  wr(REG_SELFCHK, {28'd0, MB_KEY_START});
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'h0F);
  clocks(4);
  rd_check(REG_STATUS, 32'h1 << ST_BUSY_REFUSED, 32'h0003_00FF, {what, ": STATUS"});
  rd_check(REG_RUN, 32'h0, 32'h0001_FFFF, {what, ": no POST"});
  check_flt(what);
  wr(REG_STATUS, 32'h0000_00FF);
endtask

task automatic test_rts_dr2();
  int m;
  m = 11;
  rts_begin();
  rts_model.item_en = 32'(1) << (16 + m);
  rts_model.mem_words = 512;
  rts_write_config();
  mem_fill_random(m);
  rts_enable();
  rts_refused_starts("window closed");
  rts_window(1'b1);
  wait (rts_busy === 1'b1);
  rts_refused_starts("slice running");
  rts_window(1'b0);
  rts_wait_idle("DR2");
  rts_check_slices("DR2");
  rts_check_state("DR2");

  // after the stop key the same software start runs
  rts_enable(1'b0);
  wr(MBI_TR_MEM, m);
  wr(MBI_TR_WORDS, 32);
  mem_capture = -1;
  mem_model.run_transparent(m, 0, 32);
  mem_sw_run("software after the stop", 1'b1);
  mem_check_result("software after the stop");
  mem_compare_macro(m, "software after the stop");
endtask

// DR7: A KEY START AND A WINDOW RISE THAT MEET
// The key's request reaches the arbiter one cycle after its access cycle
// and the slice request four cycles after the window is seen, so the
// offsets sweep both requests across each other.
task automatic test_rts_dr7();
  int m;
  m = 6;
  rts_begin();
  rts_model.item_en = 32'(1) << (16 + m);
  rts_model.mem_words = 32;
  rts_write_config();
  mem_fill_random(m);
  rts_enable();
  for (int offset = -4; offset <= 6; offset++) begin
    string what;
    int unsigned rises;
    what = $sformatf("DR7 offset %0d", offset);
    rises = rts_busy_rises;
    @(posedge clk);
    fork
      run_key(MB_TGT_MBIST);
      begin
        // the key's access cycle is the second cycle of the transfer
        clocks(4 + offset);
        rts_win <= 1'b1;
      end
    join
    tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_MBIST));
    wait (rts_busy === 1'b1);
    rd_check(SEQ_OWNER, 32'(MB_OWN_SLICE) << (2 * MB_ENG_MBIST), 32'h0000_03FF, {
             what, ": OWNER while the slice runs"});
    clocks(300);
    rts_window(1'b0);
    rts_wait_idle(what);
    check(rts_busy_rises > rises, {what, ": no slice"});
    rts_check_slices(what);
    rd_check(REG_STATUS, 32'h1 << ST_BUSY_REFUSED, 32'h0002_00FF, {what, ": STATUS"});
    wr(REG_STATUS, 32'h0000_00FF);
    check_flt(what);
  end
  rts_check_state("DR7");

  // the enable key itself meeting the window rise: one slice, no overlap
  rts_enable(1'b0);
  for (int offset = -2; offset <= 4; offset++) begin
    string what;
    int unsigned rises;
    what = $sformatf("DR7 enable offset %0d", offset);
    rises = rts_busy_rises;
    @(posedge clk);
    fork
      rts_enable();
      begin
        clocks(2 + offset);
        rts_win <= 1'b1;
      end
    join
    clocks(40);
    check_eq({what, ": slices started"}, rts_busy_rises - rises, 1);
    rts_window(1'b0);
    rts_wait_idle(what);
    rts_enable(1'b0);
    rts_check_slices(what);
  end
  rts_check_state("DR7 enable");
  check_flt("DR7");
endtask

// A SUPPLY FAULT DISABLES THE SCHEDULER
task automatic test_rts_supply();
  int rails[$];
  int m;
  m = 2;
  sup_begin("flat");
  if (mem_model == null) mem_model = new(BUILD);
  rts_model = new();
  rts_slices.delete();
  mem_capture = MEM_CAPTURE_ALL;
  for (int k = 0; k < MB_NMEM; k++) mem_test_ops[k] = 0;
  wr(FLT_MIN_ACT, 32'd16);
  rails = '{0, 1, 2};
  sup_set_order(rails);
  rts_abort_cycle = 0;
  rts_last_valid = 1'b0;
  sup_post("rts_supply_post", 5'b00001);
  check_eq("supply POST result", sup_model.result_status, MB_ST_PASS);

  rts_model.item_en = 32'(1) << (16 + m);
  rts_model.mem_words = 2048;
  rts_write_config();
  mem_fill_random(m);
  rts_enable();
  rts_window(1'b1);
  wait (rts_busy === 1'b1);
  clocks(500);

  // a rail leaves its window while the slice runs
  adc.set_rail(1, 'h800 + 72, 0);
  rts_abort_cycle = cycle + 1;
  fork
    begin
      wait (rts_busy === 1'b0);
    end
    begin
      clocks(20_000);
    end
  join_any
  disable fork;
  check(rts_busy === 1'b0, "slice still running after the supply fault");
  rd_check(SCHED_STATUS, 32'h2, 32'h0000_0005, "scheduler disabled by the supply fault");
  clocks(500);
  check(rts_busy === 1'b0, "slice started after the supply fault");
  rts_window(1'b0);
  rts_check_slices("supply fault");
  check(err_n === 1'b0, "err_n_o high after the supply fault");

  // a new key enables it again, with the item's resume address kept
  adc.set_rail(1, 'h800, 0);
  clocks(8_000);
  rts_enable();
  rts_window(1'b1);
  wait (rts_busy === 1'b1);
  clocks(200);
  rts_window(1'b0);
  rts_wait_idle("re-enabled");
  rts_check_slices("re-enabled");
  rts_check_state("re-enabled");
endtask

// WARM RESET DURING A MEMORY SLICE
// The reset falls at a random point of a transparent slice. The cut word
// is restored after the freeze, a read of it waits at the functional port
// from the release, and the scheduler comes back disabled and cleared.
task automatic test_rts_warm();
  int m;
  m = 13;
  rts_begin();
  mem_fill_random(m);
  for (int trial = 0; trial < 12; trial++) begin
    string what;
    int resume;
    what = $sformatf("warm reset %0d", trial);
    rts_model.reset();
    rts_model.item_en = 32'(1) << (16 + m);
    rts_model.mem_words = 64;
    rts_write_config();
    rts_enable();
    rts_window(1'b1);
    wait (rts_busy === 1'b1);
    clocks(20 + $urandom_range(400));
    resume = -1;
    for (int i = mem_trace.size() - 1; i >= 0; i--) begin
      if (mem_trace[i].mem == m) begin
        resume = mem_trace[i].addr;
        break;
      end
    end
    if ($urandom_range(1)) #(tb_top.CLK_PERIOD_NS * 0.4);
    rst_n = 1'b0;
    clocks(5);
    @(negedge clk);
    rst_n = 1'b1;
    tlm.warm_reset();
    if (resume >= 0) mem_fn_push(m, 1'b0, resume);
    mem_fn_push(m, 1'b0, 0);
    mem_fn_drain(100, what);
    rts_window(1'b0);
    rts_slices.delete();
    mem_compare_macro(m, what);

    // the reset cleared the scheduler
    rd_check(SCHED_STATUS, 32'h0, 32'h0000_000F, {what, ": STATUS"});
    rd_check(SCHED_SLICES, 32'h0, '1, {what, ": SLICES"});
    rd_check(SCHED_MEM_STATE0 + 16'(4 * m), 32'h0, '1, {what, ": MEM_STATE"});
    rd_check(SCHED_ITEM_EN, 32'hFFFF_000F, '1, {what, ": ITEM_EN"});
    check_flt(what);
  end
endtask
