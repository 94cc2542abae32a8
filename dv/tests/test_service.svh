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

// SUPPLY CAUSE IN SERVICE
// A monitored rail keeps the supply cause high until a later measurement
// finds it good, so a W1C between its passes is ignored.
int          svc_sup_index;  // next adc_convs entry to fold into the model
int          svc_sup_next;  // rail expected next, or -1 for any
int unsigned svc_sup_timeouts;

task automatic svc_sup_begin(input int first);
  svc_sup_index = first;
  svc_sup_next = sup_mon_lowest();
  svc_sup_timeouts = 0;
endtask

// svc_sup_fold(what): finished monitored measurements and timed-out
// conversions into the model, with the events it expects. A conversion
// counts as timed out once a later one has started.
task automatic svc_sup_fold(input string what);
  while (svc_sup_index < adc_convs.size()) begin
    int chan;
    int complete;
    int samples[mb_tlm_pkg::SUP_GROUP];
    chan = adc_convs[svc_sup_index].chan;

    // timeout
    if (!adc_convs[svc_sup_index].answered) begin
      if (svc_sup_index + 1 >= adc_convs.size()) break;
      if (svc_sup_next >= 0) begin
        check(chan == svc_sup_next, $sformatf(
              "%s: monitoring converted rail %0d, expected %0d", what, chan, svc_sup_next));
      end
      figure("sup_monitor_timeout_to_next_start_cycles",
             adc_convs[svc_sup_index+1].start - adc_convs[svc_sup_index].start);
      check(adc_convs[svc_sup_index+1].start >= adc_convs[svc_sup_index].start + sup_model.timeout &&
                adc_convs[svc_sup_index+1].start <= adc_convs[svc_sup_index].start +
                sup_model.timeout + 40, $sformatf(
            "%s: conversion after a timeout of rail %0d started %0d cycles after it", what, chan,
            adc_convs[svc_sup_index+1].start - adc_convs[svc_sup_index].start));
      sup_model.monitor_timeout(chan);
      tlm.flt_event(MB_SRC_SUP, MB_CODE_SUP_ADC_TO, 8'(chan));
      svc_sup_timeouts++;
      svc_sup_next = sup_mon_following(chan);
      svc_sup_index++;
      continue;
    end

    // measurement of sixteen samples
    complete = 0;
    for (int j = 0; j < mb_tlm_pkg::SUP_GROUP && svc_sup_index + j < adc_convs.size(); j++) begin
      if (!adc_convs[svc_sup_index+j].answered || adc_convs[svc_sup_index+j].chan != chan) break;
      samples[j] = adc_convs[svc_sup_index+j].data;
      complete++;
    end
    if (complete < mb_tlm_pkg::SUP_GROUP) begin
      int after;
      after = svc_sup_index + complete;
      if (after >= adc_convs.size() || (!adc_convs[after].answered && after + 1 >= adc_convs.size()))
        break;
      if (!adc_convs[after].answered && adc_convs[after].chan == chan) begin
        // timed out in mid-measurement: the partial samples are dropped
        svc_sup_next  = chan;
        svc_sup_index = after;
        continue;
      end
      check(0, $sformatf("%s: monitored rail %0d left after %0d samples", what, chan, complete));
      svc_sup_index = after;
      svc_sup_next  = -1;
      continue;
    end
    if (adc_convs[svc_sup_index+mb_tlm_pkg::SUP_GROUP-1].done + 40 > cycle) break;
    if (svc_sup_next >= 0) begin
      check(chan == svc_sup_next, $sformatf(
            "%s: monitoring measured rail %0d, expected %0d", what, chan, svc_sup_next));
    end
    svc_sup_next = sup_mon_following(chan);
    if (sup_model.monitor(chan, mb_tlm_pkg::sup_sum(samples))) begin
      mb_tlm_pkg::eng_supply_event(tlm, mb_tlm_pkg::sup_window_code(sup_model.stat_dev[chan]),
                                   chan);
    end
    svc_sup_index += mb_tlm_pkg::SUP_GROUP;
  end
endtask

// svc_sup_wait_sample(rail, sample): returns once the given sample (from 0)
// of a monitored measurement of the rail has started
task automatic svc_sup_wait_sample(input int rail, input int sample);
  forever begin
    int size;
    int run;
    @(posedge clk);
    size = adc_convs.size();
    if (size == 0 || cycle - adc_convs[size-1].start > 1 || adc_convs[size-1].chan != rail) continue;
    run = 0;
    while (run < size && adc_convs[size-1-run].chan == rail) run++;
    if (run == sample + 1) break;
  end
endtask

// svc_sup_w1c(what): a W1C of the supply status, checked against the cause
task automatic svc_sup_w1c(input string what);
  logic [15:0] cause;
  svc_sup_fold(what);
  cause = 16'(sup_model.cause()) << MB_SRC_SUP;
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  tlm.flt_clear(16'h1 << MB_SRC_SUP, cause);
  clocks(4);
  rd_check(FLT_CAUSE, {16'd0, cause}, 32'h1 << MB_SRC_SUP, {what, ": CAUSE"});
  check_flt(what);
endtask

// Rail 1 stops converting, so each of its monitored passes times out.
task automatic test_sup_cause_timeout();
  int rails[$];
  int rail;
  longint unsigned clear_cycle;

  sup_begin("flat");
  wr(FLT_MIN_ACT, 32'd16);
  sup_model.timeout = 200;
  rails = '{0, 1, 2};
  sup_set_order(rails);
  sup_post("cause_timeout_post", 5'b00001);
  check_eq("cause_timeout_post: result", sup_model.result_status, MB_ST_PASS);
  svc_sup_begin(sup_run_first + mb_tlm_pkg::SUP_GROUP * rails.size());
  rail = 1;

  // the channel dies while rail 0 is measured
  svc_sup_wait_sample(0, 3);
  adc.dead[rail] = 1'b1;
  for (int pass = 0; pass < 3; pass++) begin
    string what;
    what = $sformatf("dead rail, pass %0d", pass);
    svc_sup_wait_sample(2, 0);
    clocks(2);
    svc_sup_fold(what);
    check_eq({what, ": timeouts seen"}, svc_sup_timeouts, pass + 1);
    check(err_n === 1'b0, {what, ": err_n_o high after the timeout"});

    // clears right after the timeout, within rail 2 and within rail 0
    svc_sup_w1c({what, ", W1C after the timeout"});
    svc_sup_wait_sample(2, 8);
    svc_sup_w1c({what, ", W1C during rail 2"});
    svc_sup_wait_sample(0, 5);
    svc_sup_w1c({what, ", W1C during rail 0"});
  end

  // the channel converts again, and the next good measurement ends the cause
  adc.dead[rail] = 1'b0;
  svc_sup_wait_sample(2, 0);
  clocks(40);
  svc_sup_fold("rail back");
  check(!sup_model.cause(), "model: the supply cause stays after a good measurement");
  rd_check(SUP_RAIL_STAT_REG + 16'(4 * rail), sup_model.stat_word(rail), '1, "RAIL_STAT1 back");
  check(err_n === 1'b0, "err_n_o rose before the clear");
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  clear_cycle = cycle;
  tlm.flt_clear(16'h1 << MB_SRC_SUP);
  clocks(6);
  check_flt("W1C with the rail back");
  check(err_rise_cycle > clear_cycle && err_rise_cycle - clear_cycle <= 4, $sformatf(
        "err_n_o rose %0d cycles after the clear", longint'(err_rise_cycle) - longint'(clear_cycle)));
  rd_check(SUP_STATUS_REG, sup_model.status_word(1'b0, 1'b1), '1, "SUP_STATUS with the rail back");
  figure("sup_cause_timeout_dead_starts", adc.dead_starts);
endtask

// Rail 1 leaves its window, comes inside it but not inside the hysteresis,
// then returns. The error must stay for its minimum active time after the clear.
localparam int SVC_LONG_MIN_ACT = 65_535;

task automatic test_sup_cause_window();
  int rails[$];
  int codes[3];
  int rail;
  int nom;
  longint unsigned fall;
  longint unsigned clear_cycle;
  int unsigned waited;

  sup_begin("flat");
  wr(FLT_MIN_ACT, SVC_LONG_MIN_ACT);
  rails = '{0, 1, 2};
  sup_set_order(rails);
  sup_post("cause_window_post", 5'b00001);
  check_eq("cause_window_post: result", sup_model.result_status, MB_ST_PASS);
  svc_sup_begin(sup_run_first + mb_tlm_pkg::SUP_GROUP * rails.size());
  rail = 1;
  nom = 'h800;

  // +35, +28 and +25 per mil against a window of 30 and a hysteresis of 5
  codes = '{nom + 72, nom + 57, nom + 52};
  foreach (codes[step]) begin
    string what;
    what = $sformatf("rail 1 at code %0d", codes[step]);
    svc_sup_wait_sample(0, 3);
    adc.set_rail(rail, codes[step], 0);
    svc_sup_wait_sample(2, 0);
    clocks(40);
    svc_sup_fold(what);
    rd_check(SUP_RAIL_STAT_REG + 16'(4 * rail), sup_model.stat_word(rail), '1, {what, ": RAIL_STAT"});
    rd_check(SUP_STATUS_REG, sup_model.status_word(1'b0, 1'b1), '1, {what, ": SUP_STATUS"});
    if (step == 0) begin
      fall = err_fall_cycle;
      check(err_n === 1'b0, {what, ": err_n_o high with the rail out"});
    end
    if (step == 2) break;

    // clears during rail 2, rail 0 and the rail's own next measurement
    svc_sup_w1c({what, ", W1C during rail 2"});
    svc_sup_wait_sample(0, 5);
    svc_sup_w1c({what, ", W1C during rail 0"});
    svc_sup_wait_sample(rail, 5);
    svc_sup_w1c({what, ", W1C during rail 1"});
  end
  check(!sup_model.cause(), "model: the supply cause stays inside the hysteresis");

  // the clear is taken, and err_n_o waits for its minimum active time
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  clear_cycle = cycle;
  tlm.flt_clear(16'h1 << MB_SRC_SUP);
  clocks(6);
  rd_check(FLT_STATUS, tlm.flt_status, 32'h0000_FFFF, "STATUS after the clear");
  figure("sup_cause_window_fall_to_clear_cycles", clear_cycle - fall);
  check(clear_cycle < fall + SVC_LONG_MIN_ACT - 100, "test timing: the clear comes too late");
  check(err_n === 1'b0, "err_n_o rose before its minimum active time");
  waited = 0;
  while (err_n !== 1'b1 && waited < SVC_LONG_MIN_ACT + 100) begin
    @(posedge clk);
    waited++;
  end
  clocks(1);
  figure("sup_cause_window_err_n_active_cycles", err_rise_cycle - fall);
  check(err_n === 1'b1 && err_rise_cycle - fall >= SVC_LONG_MIN_ACT &&
            err_rise_cycle - fall <= SVC_LONG_MIN_ACT + 1, $sformatf(
        "err_n_o low for %0d cycles with MIN_ACT %0d", err_rise_cycle - fall, SVC_LONG_MIN_ACT));
  svc_sup_fold("end");
  check_flt("end");
endtask

// ZERO SEEDS
// A run refuses to start when a segment it will load has a zero seed for
// one of its domains; a zero seed it does not load changes nothing.
task automatic svc_seed(input int entry, input logic [31:0] value);
  lbt.seed[entry] = value;
  wr(LBT_SEED + 16'(4 * entry), value);
endtask

// svc_no_scan(what): nothing was isolated or shifted since lbt_mon_clear
task automatic svc_no_scan(input string what);
  for (int d = 0; d < MB_NDOM; d++) begin
    check(lbt_iso_rise[d] < 0, $sformatf("%s: iso_req_o of domain %0d raised", what, d));
    check_eq($sformatf("%s: domain %0d shift cycles", what, d), lbt_shift[d], 0);
  end
endtask

// svc_seed_refused(what, mode): a software run the model refuses for its seed
task automatic svc_seed_refused(input string what, input logic [5:0] mode = '0);
  int all[$];
  lbt_sw_run(what, mode);
  check_eq({what, ": model code"}, lbt.result[15:8], MB_CODE_LB_CFG_SEED);
  svc_no_scan(what);
  for (int d = 0; d < MB_NDOM; d++) all.push_back(d);
  lbt_check_lanes({what, ", lanes untouched"}, all);
endtask

task automatic test_lbist_seed_sw();
  int dom;
  logic [31:0] kept[mb_tlm_pkg::LB_NENTRY];

  lbt_setup(lbt_case_name("short"));
  dom = (BUILD == 1) ? 0 : 2;
  lbt.mask_sw = 4'h3;
  lbt_program_run();
  kept = lbt.seed;

  // the second and the first segment of the run
  lbt_set_domains(4'(1 << dom));
  svc_seed(4 + dom, 32'h0);
  svc_seed_refused("sw_zero_segment1");
  svc_seed(4 + dom, kept[4+dom]);
  svc_seed(dom, 32'h0);
  svc_seed_refused("sw_zero_segment0");
  svc_seed(dom, kept[dom]);
  if (BUILD == 0) begin
    lbt_set_domains(4'b1001);
    svc_seed(3, 32'h0);
    svc_seed_refused("sw_zero_upper_domain");
    check_eq("sw_zero_upper_domain: model item", lbt.result[7:0], 3);
    svc_seed(3, kept[3]);
  end

  // zero seeds outside the mask and outside the run
  svc_seed(8 + dom, 32'h0);
  svc_seed(12 + dom, 32'h0);
  if (BUILD == 0) begin
    svc_seed(1, 32'h0);
    svc_seed(5, 32'h0);
  end
  lbt_set_domains(4'(1 << dom));
  lbt_sw_run("sw_zero_not_loaded");
  check_eq("sw_zero_not_loaded: model status", lbt.result[22:20], MB_ST_PASS);

  // a preload loads its own segment
  lbt.mask_sw = 4'h1;
  lbt_program_run();
  lbt_set_domains(4'(1 << dom), 0, 2);
  svc_seed_refused("sw_preload_zero", LBT_PRELOAD);
  for (int e = 0; e < mb_tlm_pkg::LB_NENTRY; e++) if (lbt.seed[e] != kept[e]) svc_seed(e, kept[e]);

  // a continue inside segment 0 resumes from the shadow and loads no seed
  lbt_set_domains(4'(1 << dom), 1);
  lbt_sw_run("sw_first_interval");
  svc_seed(dom, 32'h0);
  lbt_set_domains(4'(1 << dom), 0);
  lbt_sw_run("sw_continue_shadow", LBT_CONTINUE);
  check_eq("sw_continue_shadow: model status", lbt.result[22:20], MB_ST_PASS);
  lbt_check_lanes("sw_continue_shadow", '{dom});

  // the point is back at interval 0, so the next continue loads the zero seed
  svc_seed_refused("sw_continue_reload", LBT_CONTINUE);
  svc_seed(dom, kept[dom]);
  check(err_n === 1'b1, "err_n_o asserted by refused runs");
endtask

// svc_seed_post(what): keyed POST with the LOGIC stage alone
task automatic svc_seed_post(input string what);
  bit done;
  lbt_mon_clear();
  lbt.run(MB_OWN_POST);
  tlm.set_engine(MB_STG_LOGIC, lbt.result[22:20], MB_UNIT_LBIST, lbt.result[15:8], lbt.result[7:0],
                 1000);
  post_start_key();
  tlm.post();
  if (lbt.source >= 0) tlm.flt_event(lbt.source, lbt.result[15:8], lbt.result[7:0]);
  wait_post_done(2_000_000, done);
  check(done, {what, ": POST did not finish"});
  figure({what, "_post_cycles"}, post_done_cycle - post_start_cycle);
  clocks(4);
  check(post_pass === tlm.post_pass, {what, ": post_pass_o"});
  check_bank(what);
  check_flt(what);
  lbt_check_result(what);
  wr(LBT_STATUS, 32'h0000_00F6);
  if (lbt.isolates) begin
    lbt_check_signatures(what, lbt.run_doms);
    for (int d = 0; d < MB_NDOM; d++) begin
      check_eq($sformatf("%s: domain %0d shift cycles", what, d), lbt_shift[d], lbt.shift_cycles[d]);
      lbt_check_exit(what, d);
    end
  end else begin
    svc_no_scan(what);
  end
endtask

task automatic test_lbist_seed_post();
  int last;
  logic [31:0] kept;

  power_on_reset();
  lbt.power_on_reset();
  lbt_load(lbt_case_name("reset"));
  lbt_program();
  tlm.stg_en = 5'b01000;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_NONE);
  seq_configure();

  // segment 1 of the last domain, which the large build isolates second
  last = MB_NDOM - 1;
  kept = lbt.seed[4+last];
  svc_seed(4 + last, 32'h0);
  svc_seed_post("post_zero_seed");
  check_eq("post_zero_seed: model code", lbt.result[15:8], MB_CODE_LB_CFG_SEED);
  check_eq("post_zero_seed: model item", lbt.result[7:0], last);
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_LOGIC), {8'h00, 8'(last), MB_CODE_LB_CFG_SEED,
                                                 MB_UNIT_LBIST, 1'b0, MB_ST_FAIL}, '1,
           "post_zero_seed: LOGIC record");
  svc_seed(4 + last, kept);

  // zero seeds in the service segments only
  for (int d = 0; d < MB_NDOM; d++) begin
    svc_seed(8 + d, 32'h0);
    svc_seed(12 + d, 32'h0);
  end
  svc_seed_post("post_service_zero");
  check_eq("post_service_zero: model status", lbt.result[22:20], MB_ST_PASS);
endtask

// svc_seed_slice(what, dom): one slice that the model refuses for its seed
task automatic svc_seed_slice(input string what, input int dom);
  logic [31:0] state_before;
  logic [31:0] data;
  int seg;
  longint unsigned start;
  longint unsigned rise;
  rd(LBT_RTS_DOM_STATE + 16'(4 * dom), state_before);
  seg = int'(state_before[1:0]);
  while (!lbt.mask_service[seg]) seg = (seg + 1) % 4;
  lbt_mon_clear();
  lbt.run(MB_OWN_SLICE, LBT_CONTINUE, dom, seg);
  check_eq({what, ": model code"}, lbt.result[15:8], MB_CODE_LB_CFG_SEED);
  rts_win = 1'b1;
  start = cycle;
  while (rts_busy !== 1'b1 && cycle - start < 200) @(posedge clk);
  check(rts_busy === 1'b1, {what, ": slice did not start"});
  rise = cycle;
  while (rts_busy === 1'b1 && cycle - start < 200_000) @(posedge clk);
  rts_win = 1'b0;
  figure({what, "_busy_cycles"}, cycle - rise);
  clocks(8);
  rd(LBT_RTS_LAST, data);
  check_eq({what, ": rts LAST"}, data, {1'b1, 2'b00, 5'(dom), 1'b0, lbt.result});
  lbt_check_result(what);
  svc_no_scan(what);
  rd_check(LBT_RTS_DOM_STATE + 16'(4 * dom), {24'd0, state_before[7:4], 2'd0, 2'(seg == 2 ? 3 : 2)},
           32'h0000_00F3, {what, ": DOM_STATE"});
  tlm.flt_event(MB_SRC_LOGIC_CFG, MB_CODE_LB_CFG_SEED, 8'(dom));
  check_flt(what);
  wr(LBT_STATUS, 32'h0000_00F6);
endtask

task automatic test_lbist_seed_slice();
  int dom;
  logic [31:0] kept;

  check(BUILD == 0, "lbist_seed_slice needs the scheduler of the large build");
  if (BUILD != 0) return;
  lbt_setup(lbt_case_name("short"));
  dom = 1;
  kept = lbt.seed[8+dom];
  lbt_sched_on(4'(1 << dom));

  // segment 2 refused, segment 3 passes, segment 2 refused again
  svc_seed(8 + dom, 32'h0);
  svc_seed_slice("slice_zero_segment2", dom);
  lbt_slice("slice_segment3", dom);
  check_eq("slice_segment3: model status", lbt.result[22:20], MB_ST_PASS);
  svc_seed_slice("slice_zero_again", dom);
  lbt_slice("slice_segment3_again", dom);
  svc_seed(8 + dom, kept);

  // zero seeds the slice does not load: other segments and other domains
  svc_seed(dom, 32'h0);
  svc_seed(4 + dom, 32'h0);
  svc_seed(8, 32'h0);
  svc_seed(12 + 3, 32'h0);
  lbt_slice("slice_zero_not_loaded", dom);
  check_eq("slice_zero_not_loaded: model status", lbt.result[22:20], MB_ST_PASS);
  lbt_slice("slice_segment3_third", dom);

  // cut after its first interval, the slice resumes from the shadow
  lbt_preempt("slice_cut", dom, 0, 6);
  check(lbt.lane_seg[dom] == 2 && lbt.lane_int[dom] >= 1, $sformatf(
        "slice_cut: lane at segment %0d interval %0d, the test needs segment 2 past interval 0",
        lbt.lane_seg[dom], lbt.lane_int[dom]));
  svc_seed(8 + dom, 32'h0);
  lbt_slice("slice_resume_zero", dom, 1'b0);
  check_eq("slice_resume_zero: model status", lbt.result[22:20], MB_ST_PASS);
  svc_seed(8 + dom, kept);
  lbt_sched_off();
  check_flt("zero-seed slices");
  check(err_n === 1'b1, "err_n_o asserted by refused slices");
endtask

// TEST SELECTION
task automatic run_test_service(input string name, output bit found);
  found = 1'b0;
  if (mem_model == null) mem_model = new(BUILD);
  if (lbt == null) lbt = new(BUILD);
  fork
    `TB_TEST(rts_short_windows)
    `TB_TEST(sup_cause_timeout)
    `TB_TEST(sup_cause_window)
    `TB_TEST(lbist_seed_sw)
    `TB_TEST(lbist_seed_post)
    `TB_TEST(lbist_seed_slice)
  join
`ifndef MB_TB_GATE
  if (found && name.substr(0, 2) == "rts") begin
    figure("rts_slice_episodes_checked", dut.u_tb_mem_inv_chk.episodes);
    check_eq("slice episodes that changed memory", dut.u_tb_mem_inv_chk.violations, 0);
  end
`endif
endtask
