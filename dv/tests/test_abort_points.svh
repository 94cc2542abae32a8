// LAST ABORT POINTS OF THE SUPPLY AND IMAGE ENGINES
localparam int ABORT_SWEEP_BEFORE = 6;
localparam int SUPA_LATENCY = 8;  // short conversions keep the runs short

// wait_first_address(limit, what, first): cycle of the run's first accepted address phase
task automatic wait_first_address(input int unsigned limit, input string what,
                                  output longint first);
  int unsigned waited;
  waited = 0;
  while (ahb_log.size() == 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(ahb_log.size() != 0, {what, ": no address phase"});
  first = (ahb_log.size() != 0) ? longint'(ahb_log[0].cycle) : longint'(cycle);
endtask

// img_check_words(what, image, words): transfers of a run cut after words
task automatic img_check_words(input string what, input img_case_t image, input int words);
  mb_tlm_pkg::img_transfer_t plan[$];
  mb_tlm_pkg::img_plan(image.base, image.len, plan);
  check_eq({what, ": transfers"}, ahb_log.size(), words);
  check_eq({what, ": OKAY beats"}, ahb_beats, words);
  foreach (ahb_log[i]) begin
    if (i >= plan.size() || ahb_log[i].addr !== plan[i].addr ||
        (ahb_log[i].trans == 2'b10) != plan[i].nonseq) begin
      fail($sformatf("%s: transfer %0d at 0x%h off the plan", what, i, ahb_log[i].addr));
      break;
    end
  end
endtask

// SUPPLY ENGINE, SUP STAGE OF POST
// The abort cycle is placed from the run's first conversion, not from the
// key, so a start that waits on the ADC does not move it.
task automatic test_sup_abort_point();
  int rails[$];
  int conversions;
  longint last_span;
  int aborted;
  int kept;

  sup_begin("flat");
  sup_model.mon_en = 1'b0;
  rails = '{0};
  sup_set_order(rails);
  adc.latency = SUPA_LATENCY;
  tlm.stg_en = 5'b00001;
  seq_configure();
  sup_write_config();
  wait_quiet_start();
  stop_key_calibrate();
  conversions = mb_tlm_pkg::SUP_GROUP * sup_model.count;

  // from the last ABORTED cycle to done
  last_span = mb_tlm_pkg::sup_done(0) - mb_tlm_pkg::sup_last_abort(0);

  aborted = 0;
  kept = 0;
  for (int offset = -ABORT_SWEEP_BEFORE; offset <= last_span; offset++) begin
    string what;
    int first;
    int late;
    longint start;
    longint last_done;
    longint point;
    longint rise;
    bit finished;
    bit done;
    logic [31:0] rec;

    what = $sformatf("SUP abort %0d cycles after its last ABORTED cycle", offset);
    first = adc_convs.size();
    post_start_key();
    start = cycle;
    while (adc_convs.size() == first && cycle - start < 200) @(posedge clk);
    check(adc_convs.size() != first, {what, ": no conversion"});
    if (adc_convs.size() == first) break;

    last_done = mb_tlm_pkg::sup_last_done(adc_convs[first].start, conversions, SUPA_LATENCY);
    point = mb_tlm_pkg::sup_last_abort(last_done);
    rise = point + offset;
    stop_key_at(MB_TGT_POST, rise, what);
    wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 400, done);
    check(done, {what, ": POST did not end"});
    clocks(4);

    // the conversions the run made keep their spacing, so last_done holds
    late = 0;
    for (int i = first; i < adc_convs.size(); i++) begin
      longint due;
      due = mb_tlm_pkg::sup_last_done(adc_convs[first].start, i - first + 1, SUPA_LATENCY);
      check(adc_convs[i].answered && longint'(adc_convs[i].done) == due, $sformatf(
            "%s: conversion %0d answered in cycle %0d, expected %0d", what, i - first,
            adc_convs[i].done, due));
      if (longint'(adc_convs[i].start) > rise) late++;
    end
    check(late <= 1, $sformatf("%s: %0d conversions started after the abort", what, late));
    check(adc_convs.size() - first <= conversions, {what, ": conversions beyond the run"});

    finished = (rise > point);
    if (finished) begin
      check_eq({what, ": conversions of a kept run"}, adc_convs.size() - first, conversions);
      kept++;
      rec = mb_tlm_pkg::record(MB_ST_PASS, MB_UNIT_SUP, MB_CODE_NONE, 8'd0);
    end else begin
      aborted++;
      rec = mb_tlm_pkg::record(MB_ST_ABORTED, MB_UNIT_SUP, MB_CODE_NONE, 8'd0);
    end
    tlm.set_engine(MB_STG_SUP, MB_ST_PASS, MB_UNIT_SUP, MB_CODE_NONE, 8'd0,
                   mb_tlm_pkg::sup_run_cycles(sup_model.count, SUPA_LATENCY));
    tlm.post(MB_STG_SUP, MB_CODE_ABORT_KEY, 1'b0, finished);
    check(post_pass === tlm.post_pass, {what, ": post_pass_o"});
    check_bank(what);
    check_flt(what);
    rd_check(SUP_RESULT_REG, {8'd0, rec[23:16], rec[15:8], 5'd0, rec[2:0]}, '1, {what,
             ": SUP_RESULT"});
  end
  figure("sup_abort_point_aborted", aborted);
  figure("sup_abort_point_kept", kept);
  check_eq("SUP stops that gave ABORTED", aborted, ABORT_SWEEP_BEFORE + 1);
endtask

// IMAGE ENGINE, SOFTWARE RUN
// Two INCR16 bursts without wait states: the last ABORTED cycle is the
// acceptance of the first burst's last address phase.
task automatic test_img_abort_point();
  img_case_t cases[$];
  img_case_t image;
  int words;
  longint last_span;
  int aborted;
  int kept;

  power_on_reset();
  img_read_cases(cases, IMG_SHORT_DIR);
  img_pick(cases, "pair128", image, IMG_SHORT_DIR);
  img_load(image);
  ahb.set_waits(0, 0);
  wr(REG_IRQ_EN, 32'h1 << ST_SW_DONE);
  stop_key_calibrate();
  words = int'(image.len / 4);
  last_span = mb_tlm_pkg::img_cycles(words, 0) - 1 -
      mb_tlm_pkg::img_last_abort(image.base, image.len, 0, 0);

  aborted = 0;
  kept = 0;
  for (int offset = -ABORT_SWEEP_BEFORE; offset <= last_span; offset++) begin
    string what;
    longint first;
    longint point;
    longint rise;
    bit finished;
    logic [31:0] rec;

    what = $sformatf("IMG abort %0d cycles after its last ABORTED cycle", offset);
    irq_rise_cycle = -1;
    img_start(image.base, image.len);
    wait_first_address(40, what, first);
    point = mb_tlm_pkg::img_last_abort(image.base, image.len, 0, first);
    rise = point + offset;
    stop_key_at(MB_TGT_IMG, rise, what);
    img_wait_done(400, what);
    clocks(SW_DONE_TO_IRQ + 2);

    finished = (rise > point);
    img_check_words(what, image, mb_tlm_pkg::img_words_read(image.base, image.len, 0, first, rise));
    check_eq({what, ": done to irq_o"}, 32'(irq_rise_cycle - mb_tlm_pkg::img_done(
             ahb_last_beat, !finished)), SW_DONE_TO_IRQ);
    if (finished) begin
      kept++;
      rec = mb_tlm_pkg::img_result(image.crc, image.trailer);
    end else begin
      aborted++;
      rec = mb_tlm_pkg::record(MB_ST_ABORTED, MB_UNIT_CRC, MB_CODE_NONE, 8'd0);
    end
    img_check_result(what, rec, image.crc, image.trailer, 0, 32'd0);
  end
  figure("img_abort_point_aborted", aborted);
  figure("img_abort_point_kept", kept);
  check_eq("IMG stops that gave ABORTED", aborted, ABORT_SWEEP_BEFORE + 1);
endtask

// IMAGE ENGINE, IMG STAGE OF POST
// One INCR16 burst and the trailer as a SINGLE, with one wait state: the
// last ABORTED cycle is the acceptance of the burst's last address phase.
task automatic test_img_post_abort_point();
  img_case_t cases[$];
  img_case_t image;
  int words;
  int waits;
  longint last_span;
  int aborted;
  int kept;

  power_on_reset();
  img_read_cases(cases, IMG_SHORT_DIR);
  img_pick(cases, "line68", image, IMG_SHORT_DIR);
  img_load(image);
  waits = 1;
  ahb.set_waits(waits, waits);
  wr(IMG_BASE_REG, image.base);
  wr(IMG_LEN_REG, image.len);
  tlm.stg_en = 5'b10000;
  seq_configure();
  stop_key_calibrate();
  words = int'(image.len / 4);
  last_span = mb_tlm_pkg::img_cycles(words, waits) - 1 -
      mb_tlm_pkg::img_last_abort(image.base, image.len, waits, 0);

  aborted = 0;
  kept = 0;
  for (int offset = -ABORT_SWEEP_BEFORE; offset <= last_span; offset++) begin
    string what;
    longint first;
    longint point;
    longint rise;
    bit finished;
    bit done;
    logic [31:0] rec;

    what = $sformatf("IMG stage abort %0d cycles after its last ABORTED cycle", offset);
    ahb_clear();
    post_start_key();
    wait_first_address(40, what, first);
    point = mb_tlm_pkg::img_last_abort(image.base, image.len, waits, first);
    rise = point + offset;
    stop_key_at(MB_TGT_POST, rise, what);
    wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 400, done);
    check(done, {what, ": POST did not end"});
    clocks(4);

    finished = (rise > point);
    img_check_words(what, image, mb_tlm_pkg::img_words_read(image.base, image.len, waits, first,
                                                             rise));
    rec = finished ? mb_tlm_pkg::img_result(image.crc, image.trailer) :
        mb_tlm_pkg::record(MB_ST_ABORTED, MB_UNIT_CRC, MB_CODE_NONE, 8'd0);
    if (finished) kept++;
    else aborted++;
    tlm.set_engine(MB_STG_IMG, rec[2:0], rec[7:4], rec[15:8], rec[23:16],
                   mb_tlm_pkg::img_cycles(words, waits));
    tlm.post(MB_STG_IMG, MB_CODE_ABORT_KEY, finished);
    check(post_pass === tlm.post_pass, {what, ": post_pass_o"});
    check_bank(what);
    check_flt(what);
    rd_check(IMG_STATUS_REG, mb_tlm_pkg::img_status_word(rec, 0), '1, {what, ": IMG_STATUS"});
  end
  figure("img_post_abort_point_aborted", aborted);
  figure("img_post_abort_point_kept", kept);
  check_eq("IMG stage stops that gave ABORTED", aborted, ABORT_SWEEP_BEFORE + 1);
endtask
