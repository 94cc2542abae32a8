// ROTATION PAST A DOMAIN THAT NEVER FITS A WINDOW
// The domain's service segment is one interval of 60,000 patterns, so no
// window holds it and every domain slice is preempted. Three memories share
// the windows with it and must still be covered within the period.
localparam int SVC_WINDOW_CYCLES = 6_500;
localparam int SVC_FRAME_CYCLES = 8_000;  // window rise to window rise
localparam int SVC_WINDOWS = 32;
localparam int SVC_PRESCALE = 999;
localparam int SVC_PERIOD = 200;  // ticks, about 25 frames
localparam int SVC_MEM_WORDS = 256;

int unsigned svc_unseen_slices;

// svc_rts_slices(what): finished slices against the rotation. Every domain
// slice must have been preempted; memory slices are checked for their
// resume address, their words and the scoreboard.
task automatic svc_rts_slices(input string what);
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

    // cut before its first access or isolation request, the slice shows nothing
    if (observed < 0 && slice.win_low != 0) begin
      observed = predicted;
      if (predicted >= mb_tlm_pkg::RTS_FIRST_MEM_ITEM) begin
        words.mem = predicted - mb_tlm_pkg::RTS_FIRST_MEM_ITEM;
        words.first = rts_model.mem_addr[words.mem];
      end
      svc_unseen_slices++;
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
      if (slice.win_low != 0 && slice.win_low + 5 <= slice.stop) begin
        result = {MB_ST_ABORTED, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0};
      end else begin
        result = {MB_ST_PASS, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0};
        check_eq($sformatf("%s: memory %0d words of a whole slice", what, m), words.complete,
                 rts_model.mem_words);
      end
      mem_compare_macro(m, $sformatf("%s: after the slice at %0d", what, slice.start));
    end else begin
      run_seg = (observed >= 0) ? rts_model.segment(observed, SCHED_SVC_MASK) : 0;
      result  = {MB_ST_ABORTED, MB_UNIT_LBIST, MB_CODE_NONE, 8'd0};
      check(slice.win_low != 0, $sformatf(
            "%s: domain slice at %0d ended inside its window", what, slice.start));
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

task automatic test_rts_short_windows();
  int dom;
  int mems[$];
  int first_cover[16];
  longint unsigned enabled;
  longint unsigned frame;
  longint unsigned elapsed;
  int ticks_low;
  int ticks_high;
  int misses;
  logic [31:0] data;

  check(BUILD == 0, "rts_short_windows needs the scheduler of the large build");
  if (BUILD != 0) return;
  dom = 2;
  mems = '{1, 6, 11};
  rts_begin();
  svc_unseen_slices = 0;
  rts_model.item_en = 32'(1) << dom;
  foreach (mems[i]) rts_model.item_en[mb_tlm_pkg::RTS_FIRST_MEM_ITEM+mems[i]] = 1'b1;
  rts_model.mem_words = SVC_MEM_WORDS;
  rts_model.prescale = SVC_PRESCALE;
  rts_model.period = SVC_PERIOD;
  rts_write_config();
  wr(SCHED_LB_SEG_DESC0 + 16'h8, 32'h0000_0110);
  wr(16'h6100 + 16'(4 * 16), 32'h0000_EA60);
  foreach (mems[i]) begin
    mem_fill_random(mems[i]);
    first_cover[mems[i]] = -1;
  end
  rts_enable();
  enabled = cycle;

  // windows at a fixed frame rate, traffic waiting at the functional ports
  for (int w = 0; w < SVC_WINDOWS; w++) begin
    string what;
    what  = $sformatf("window %0d", w);
    frame = cycle;
    rts_window(1'b1);
    foreach (mems[i]) mem_fn_random(mems[i], 8);
    clocks(SVC_WINDOW_CYCLES);
    rts_window(1'b0);
    rts_wait_idle(what);
    svc_rts_slices(what);
    rts_check_state(what);
    mem_fn_drain(400, what);
    foreach (mems[i]) begin
      mem_compare_macro(mems[i], what);
      if (first_cover[mems[i]] < 0 && rts_model.covered[mb_tlm_pkg::RTS_FIRST_MEM_ITEM+mems[i]])
        first_cover[mems[i]] = w;
    end
    while (cycle < frame + SVC_FRAME_CYCLES) @(posedge clk);
  end

  // every memory covered, none late
  foreach (mems[i]) begin
    int item;
    item = mb_tlm_pkg::RTS_FIRST_MEM_ITEM + mems[i];
    figure($sformatf("rts_short_windows_mem%0d_covered_in_window", mems[i]), first_cover[mems[i]]);
    figure($sformatf("rts_short_windows_mem%0d_words", mems[i]),
           rts_model.mem_done[mems[i]] + (first_cover[mems[i]] >= 0 ? 4096 : 0));
    check(first_cover[mems[i]] >= 0, $sformatf(
          "memory %0d not covered in %0d windows beside a domain that never fits", mems[i],
          SVC_WINDOWS));
    rd(SCHED_AGE0 + 16'(4 * item), data);
    check(data < SVC_PERIOD, $sformatf("AGE%0d is %0d ticks, period %0d", item, data, SVC_PERIOD));
  end
  figure("rts_short_windows_slices", rts_model.slices);
  figure("rts_short_windows_preemptions", rts_model.preempts);
  figure("rts_short_windows_unseen_slices", svc_unseen_slices);

  // the domain alone misses its period; the tick count is known to a few cycles
  rd(SCHED_AGE0 + 16'(4 * dom), data);
  elapsed = cycle - enabled;
  ticks_low = int'((elapsed - 16) / (SVC_PRESCALE + 1));
  ticks_high = int'((elapsed + 8) / (SVC_PRESCALE + 1));
  misses = ticks_low / SVC_PERIOD;
  check(misses >= 1 && ticks_high / SVC_PERIOD == misses, $sformatf(
        "test timing: %0d to %0d ticks against a period of %0d", ticks_low, ticks_high, SVC_PERIOD));
  figure("rts_short_windows_domain_age_ticks", data);
  check(data >= ticks_low - misses * SVC_PERIOD && data <= ticks_high - misses * SVC_PERIOD,
        $sformatf("AGE%0d is %0d after %0d to %0d ticks and %0d misses", dom, data, ticks_low,
                  ticks_high, misses));
  rd_check(SCHED_LATE, 32'(1) << dom, '1, "LATE after the windows");
  rd_check(SCHED_COVERED, rts_model.covered, '1, "COVERED after the windows");
  repeat (misses) tlm.flt_event(MB_SRC_RTS_PERIOD, MB_CODE_RTS_PERIOD, 8'(dom));
  rd_check(FLT_CAUSE, 32'h1 << MB_SRC_RTS_PERIOD, 32'h1 << MB_SRC_RTS_PERIOD,
           "CAUSE while the domain is late");
  wr(FLT_STATUS, 32'h1 << MB_SRC_RTS_PERIOD);
  tlm.flt_clear(16'h1 << MB_SRC_RTS_PERIOD, 16'h1 << MB_SRC_RTS_PERIOD);
  check_flt("after the windows");
endtask

// TEST SELECTION
task automatic run_test_service(input string name, output bit found);
  found = 1'b1;
  if (mem_model == null) mem_model = new(BUILD);
  if (lbt == null) lbt = new(BUILD);
  case (name)
    "rts_short_windows": test_rts_short_windows();
    default: found = 1'b0;
  endcase
  if (found && name.substr(0, 2) == "rts") begin
    figure("rts_slice_episodes_checked", dut.u_tb_mem_inv_chk.episodes);
    check_eq("slice episodes that changed memory", dut.u_tb_mem_inv_chk.violations, 0);
  end
endtask
