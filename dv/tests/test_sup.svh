// RAIL PROGRAMMES
typedef struct {
  int    rail;
  int    nom;
  int    window;
  int    hyst;
  int    code;
  int    noise;
  int    outliers;
  string kind;
  int    offset;
} rail_line_t;

localparam string SUP_CASE_DIR = "dv/tests/cases/sup";

function automatic int sup_number(input string text);
  int value;
  value = 0;
  if (text.len() > 2 && text.substr(0, 1) == "0x") begin
    void'($sscanf(text.substr(2, text.len() - 1), "%h", value));
  end else begin
    void'($sscanf(text, "%d", value));
  end
  return value;
endfunction

task automatic sup_read_programme(input string name, ref rail_line_t lines[$]);
  int fd;
  string line;
  string field[9];
  lines.delete();
  fd = $fopen({SUP_CASE_DIR, "/", name, ".txt"}, "r");
  check(fd != 0, {"cannot open rail programme ", name});
  if (fd == 0) return;
  while (!$feof(
      fd
  )) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(
            line,
            "%s %s %s %s %s %s %s %s %s",
            field[0],
            field[1],
            field[2],
            field[3],
            field[4],
            field[5],
            field[6],
            field[7],
            field[8]
        ) == 9) begin
      lines.push_back('{sup_number(field[0]), sup_number(field[1]), sup_number(field[2]),
                      sup_number(field[3]), sup_number(field[4]), sup_number(field[5]),
                      sup_number(field[6]), field[7], sup_number(field[8])});
    end
  end
  $fclose(fd);
endtask

// sup_apply(lines): rail registers, the model and the ADC from one programme
task automatic sup_apply(ref rail_line_t lines[$]);
  foreach (lines[i]) begin
    int r;
    r = lines[i].rail;
    if (r >= MB_NRAIL) continue;
    sup_model.nom[r]    = lines[i].nom;
    sup_model.window[r] = lines[i].window;
    sup_model.hyst[r]   = lines[i].hyst;
    wr(SUP_RAIL_NOM_REG + 16'(16 * r), lines[i].nom);
    wr(SUP_RAIL_WIN_REG + 16'(16 * r), sup_model.win_word(r));
    adc.set_rail(r, lines[i].code, lines[i].noise);
    adc.outlier_count[r]  = lines[i].outliers;
    adc.outlier_offset[r] = lines[i].offset;
    // The ADC model's kinds run high, low, split. Stepping through them
    // avoids a reference to its enum items, which Verilator cannot elaborate.
    adc.outlier_kind[r]   = adc.outlier_kind[r].first();
    if (lines[i].kind != "high") adc.outlier_kind[r] = adc.outlier_kind[r].next();
    if (lines[i].kind == "split") adc.outlier_kind[r] = adc.outlier_kind[r].next();
  end
endtask

task automatic sup_write_config();
  wr(SUP_CTRL_REG, {31'd0, sup_model.mon_en});
  wr(SUP_ORDER_REG, sup_model.order_word());
  wr(SUP_TIMEOUT_REG, sup_model.timeout);
  for (int r = 0; r < MB_NRAIL; r++)
    wr(SUP_RAIL_PARENT_REG + 16'(16 * r), sup_model.parent_word(r));
endtask

// sup_set_order(rails): order entries and COUNT from a list
task automatic sup_set_order(input int rails[$]);
  foreach (rails[k]) sup_model.order[k] = rails[k];
  sup_model.count = rails.size();
endtask

rail_line_t sup_lines[$];  // programme of the running test

task automatic sup_begin(input string programme);
  power_on_reset();
  engines_setup();
  sup_model = new(BUILD);
  sup_read_programme(programme, sup_lines);
  sup_apply(sup_lines);
  adc.set_seed(32'(seed) * 32'h9E37_79B9 + 1);
endtask

// RUN SAMPLES FROM THE ADC PORT
// sup_run_sums(first, sums): whole measurements of the run whose first
// conversion is adc_convs[first], in the order of the model's copy
task automatic sup_run_sums(input int first, output int sums[8], output int groups);
  groups = 0;
  foreach (sums[r]) sums[r] = 0;
  for (int k = 0; k < sup_model.count && k < 8; k++) begin
    int samples[mb_tlm_pkg::SUP_GROUP];
    for (int j = 0; j < mb_tlm_pkg::SUP_GROUP; j++) begin
      int index;
      index = first + mb_tlm_pkg::SUP_GROUP * k + j;
      if (index >= adc_convs.size()) return;
      if (!adc_convs[index].answered || adc_convs[index].chan != sup_model.order[k]) return;
      samples[j] = adc_convs[index].data;
    end
    sums[sup_model.order[k]] = mb_tlm_pkg::sup_sum(samples);
    groups++;
  end
endtask

// sup_check_spacing(what, first, conversions): back-to-back conversions of one run
task automatic sup_check_spacing(input string what, input int first, input int conversions);
  int bad;
  bad = 0;
  for (int i = first + 1; i < first + conversions && i < adc_convs.size(); i++) begin
    if (adc_convs[i].start != adc_convs[i-1].done + mb_tlm_pkg::SUP_GAP_CYCLES) bad++;
  end
  check(bad == 0, $sformatf(
        "%s: %0d conversions not started two cycles after the last done", what, bad));
endtask

// NUMPY CROSS-CHECK
// sup_numpy_check(what, programme, first, groups): the run's samples go to
// median_check.py, whose S and DEV must match the model and RAIL_STAT
task automatic sup_numpy_check(input string what, input string programme, input int first,
                               input int groups);
  string dir;
  string log_file;
  string out_file;
  string line;
  int fd;
  int status;
  int rail;
  int group;
  int sum;
  int dev;
  int out;
  int monitor_out;
  int compared;
  dir      = eng_outdir();
  log_file = $sformatf("%s/%s_s%0d_b%0d.adc", dir, programme, seed, BUILD);
  out_file = {log_file, ".numpy"};
  void'($system({"mkdir -p ", dir}));
  fd = $fopen(log_file, "w");
  check(fd != 0, {"cannot write ", log_file});
  if (fd == 0) return;
  for (int i = first; i < first + mb_tlm_pkg::SUP_GROUP * groups; i++) begin
    $fdisplay(fd, "%0d %0d", adc_convs[i].chan, adc_convs[i].data);
  end
  $fclose(fd);
  status = $system(
      {
        eng_python(),
        " dv/model/median_check.py ",
        SUP_CASE_DIR,
        "/",
        programme,
        ".txt ",
        log_file,
        " --out ",
        out_file
      }
  );
  check(status == 0, $sformatf("%s: median_check.py exited with %0d", what, status));
  if (status != 0) return;
  fd = $fopen(out_file, "r");
  check(fd != 0, {"cannot read ", out_file});
  if (fd == 0) return;
  compared = 0;
  while (!$feof(
      fd
  )) begin
    line = "";
    void'($fgets(line, fd));
    if ($sscanf(line, "%d %d %d %d %d %d", rail, group, sum, dev, out, monitor_out) == 6) begin
      logic [31:0] data;
      check_eq($sformatf("%s: rail %0d S, model against NumPy", what, rail),
               sup_model.stat_sum[rail], sum);
      check_eq($sformatf("%s: rail %0d DEV, model against NumPy", what, rail),
               sup_model.stat_dev[rail], dev);
      rd(SUP_RAIL_STAT_REG + 16'(4 * rail), data);
      check_eq($sformatf("%s: rail %0d RAIL_STAT.SUM against NumPy", what, rail), data[12:0], sum);
      check_eq($sformatf("%s: rail %0d RAIL_STAT.DEV against NumPy", what, rail), data[27:16], {
               20'd0, 12'(dev)});
      compared++;
    end
  end
  $fclose(fd);
  check_eq({what, ": rails compared with NumPy"}, compared, groups);
  figure({what, "_rails_checked_by_numpy"}, compared);
endtask

// STATUS CHECKS
task automatic sup_check_regs(input string what, input bit mon_active);
  rd_check(SUP_STATUS_REG, sup_model.status_word(1'b0, mon_active), '1, {what, ": SUP_STATUS"});
  rd_check(SUP_RESULT_REG, {
           8'd0, sup_model.result_item, sup_model.result_code, 5'd0, sup_model.result_status}, '1, {
           what, ": SUP_RESULT"});
  for (int r = 0; r < MB_NRAIL; r++) begin
    if (sup_model.stat_unknown[r]) continue;
    rd_check(SUP_RAIL_STAT_REG + 16'(4 * r), sup_model.stat_word(r), '1, $sformatf(
             "%s: RAIL_STAT%0d", what, r));
  end
endtask

// POST WITH A REAL SUP STAGE
int sup_run_first;  // adc_convs index of the run's first conversion
int sup_run_groups;
int sup_stall_conversion;  // index in the run of the conversion left unanswered
longint unsigned sup_key_to_first;

// sup_post(what, enables, slack): keyed POST whose SUP run starts with no
// conversion in flight; checks the records, faults and registers
task automatic sup_post(input string what, input logic [4:0] enables, input int slack = 0);
  int sums[8];
  int measured;
  bit done;
  logic [31:0] rec;
  int unsigned length;

  tlm.stg_en = enables;
  seq_configure();
  sup_write_config();
  wait_quiet_start();
  sup_run_first = adc_convs.size();
  post_start_key();
  wait_post_done(16 * 8 * 100 + 20_000, done);
  check(done, {what, ": POST did not finish"});
  clocks(4);

  sup_run_sums(sup_run_first, sums, sup_run_groups);
  measured = sup_model.run(sums);
  check_eq({what, ": measurements taken by the run"}, sup_run_groups, measured);
  rec = sup_model.result_record();
  if (rec[15:8] == MB_CODE_SUP_ADC_TO) begin
    length = mb_tlm_pkg::sup_timeout_cycles(sup_stall_conversion, ADC_LATENCY, sup_model.timeout);
  end else if (measured == 0) begin
    length = mb_tlm_pkg::SUP_START_CYCLES;
  end else begin
    length = mb_tlm_pkg::sup_run_cycles(measured, ADC_LATENCY);
  end
  tlm.set_engine(MB_STG_SUP, rec[2:0], rec[7:4], rec[15:8], rec[23:16], length);
  if (rec[2:0] == MB_ST_PASS) tlm.post();
  else tlm.post(MB_STG_CLK, MB_CODE_ABORT_SUPPLY);
  mb_tlm_pkg::eng_post_events(tlm);
  tlm.print_bank(what);

  // window: a failing run may still finish one conversion of the next rail
  if (rec[2:0] != MB_ST_PASS && measured != 0) slack += ADC_LATENCY + 32;
  tlm.post_max += slack;
  post_check_window(what);
  check(post_pass === tlm.post_pass, {what, ": post_pass_o"});
  check_bank(what);
  check_flt(what);
  if (measured != 0 && sup_run_first < adc_convs.size()) begin
    sup_key_to_first = adc_convs[sup_run_first].start - post_start_cycle;
    sup_check_spacing(what, sup_run_first, mb_tlm_pkg::SUP_GROUP * measured);
  end else begin
    check_eq({what, ": conversions of a run refused at start"}, adc_convs.size() - sup_run_first,
             0);
  end
endtask

// PASSING SUP STAGE, MEDIANS AGAINST NUMPY, REFERENCE CYCLE COUNT
task automatic test_sup_post_pass();
  int last;
  int span;
  logic [31:0] data;

  sup_begin("nominal");
  sup_model.mon_en = 1'b0;
  sup_post("sup_pass", 5'b00001);
  check_eq("sup_pass: result", sup_model.result_status, MB_ST_PASS);
  sup_check_regs("sup_pass", 1'b0);
  sup_numpy_check("sup_pass", "nominal", sup_run_first, sup_run_groups);

  // reference configuration: every rail, ADC converting in 96 cycles
  last = sup_run_first + mb_tlm_pkg::SUP_GROUP * MB_NRAIL - 1;
  span = int'(adc_convs[last].done - adc_convs[sup_run_first].start);
  check_eq("first conversion start to last conversion done", span,
           (mb_tlm_pkg::SUP_GROUP * MB_NRAIL - 1) * (ADC_LATENCY + 2) + ADC_LATENCY);
  figure("sup_adc_span_cycles", span);
  figure("sup_stage_cycles", mb_tlm_pkg::SUP_START_CYCLES + span + mb_tlm_pkg::SUP_EVAL_CYCLES);
  figure("sup_key_to_first_conversion_cycles", sup_key_to_first);
  check(adc_convs.size() == sup_run_first + mb_tlm_pkg::SUP_GROUP * MB_NRAIL,
        "conversions after the run with monitoring disabled");

  // monitoring starts at the lowest passed rail once it is allowed
  wr(SUP_CTRL_REG, 32'h1);
  sup_model.mon_en = 1'b1;
  clocks(40);
  rd(SUP_STATUS_REG, data);
  check_eq("MON_ACTIVE after MON_EN", data[1], 1'b1);
  check(adc_convs.size() > last + 1 && adc_convs[last+1].chan == 0,
        "monitoring does not start at rail 0");
endtask

// SEVEN OUTLIERS AMONG SIXTEEN SAMPLES
task automatic test_sup_outliers();
  sup_begin("outliers");
  sup_model.mon_en = 1'b0;
  sup_post("sup_outliers", 5'b00001);
  check_eq("sup_outliers: result", sup_model.result_status, MB_ST_PASS);

  // the samples really carry seven outliers of the programmed kind
  foreach (sup_lines[i]) begin
    int rail;
    int high;
    int low;
    rail = sup_lines[i].rail;
    if (rail >= MB_NRAIL) continue;
    high = 0;
    low  = 0;
    for (int k = 0; k < sup_model.count; k++) begin
      if (sup_model.order[k] != rail) continue;
      for (int j = 0; j < mb_tlm_pkg::SUP_GROUP; j++) begin
        int value;
        value = adc_convs[sup_run_first+mb_tlm_pkg::SUP_GROUP*k+j].data;
        if (value > sup_lines[i].code + sup_lines[i].offset / 2) high++;
        if (value < sup_lines[i].code - sup_lines[i].offset / 2) low++;
      end
    end
    case (sup_lines[i].kind)
      "high": check(high == 7 && low == 0, $sformatf("rail %0d: %0d high outliers", rail, high));
      "low": check(low == 7 && high == 0, $sformatf("rail %0d: %0d low outliers", rail, low));
      default:
      check(high == 4 && low == 3, $sformatf(
            "rail %0d: %0d high and %0d low outliers", rail, high, low));
    endcase
  end
  sup_check_regs("sup_outliers", 1'b0);
  sup_numpy_check("sup_outliers", "outliers", sup_run_first, sup_run_groups);
endtask

// A RAIL OUT OF ITS WINDOW STOPS THE POST
task automatic test_sup_rail_fail();
  int rails[$];
  logic [31:0] data;
  longint unsigned clear_cycle;

  sup_begin("edges");
  wr(FLT_MIN_ACT, 32'd16);

  // reset configuration: every later stage records ABORTED
  sup_post("sup_rail_fail", 5'b11111);
  check_eq("sup_rail_fail: item", sup_model.result_item, 3);
  check_eq("sup_rail_fail: code", sup_model.result_code, MB_CODE_SUP_HIGH);
  sup_check_regs("sup_rail_fail", 1'b0);
  check_eq("err_n_o after the supply failure", err_n, 1'b0);

  // the cause holds the error while the rail is out
  clocks(40);
  rd_check(FLT_CAUSE, 32'h1 << MB_SRC_SUP, 32'h1 << MB_SRC_SUP, "CAUSE of the supply source");
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  tlm.flt_clear(16'h1 << MB_SRC_SUP, 16'h1 << MB_SRC_SUP);
  check_flt("W1C while the rail is out");

  // a good rail is not back until it is measured again
  adc.set_rail(3, 2000, 0);
  clocks(200);
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  check_flt("W1C with the rail good but not measured");

  // the next POST measures it back, then the clear is taken
  rails = '{0, 1, 2, 3};
  sup_set_order(rails);
  sup_post("sup_rail_back", 5'b00001);
  check_eq("sup_rail_back: result", sup_model.result_status, MB_ST_PASS);
  rd_check(FLT_CAUSE, 32'h0, 32'h1 << MB_SRC_SUP, "CAUSE after the rail is back");
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  clear_cycle = cycle;
  tlm.flt_clear(16'h1 << MB_SRC_SUP);
  clocks(6);
  check_flt("W1C after the rail is back");
  check(err_rise_cycle > clear_cycle && err_rise_cycle - clear_cycle <= 4, $sformatf(
        "err_n_o rose %0d cycles after the clear", err_rise_cycle - clear_cycle));
  figure("sup_w1c_to_err_n_rise_cycles", err_rise_cycle - clear_cycle);
endtask

// RAILS IN DEPENDENCY ORDER AND REFUSED CONFIGURATIONS
task automatic test_sup_order();
  int rails[$];
  sup_begin("flat");
  sup_model.mon_en = 1'b0;

  // children after their parents
  rails = '{2, 0, 1};
  sup_set_order(rails);
  sup_model.no_parent[1] = 1'b0;
  sup_model.parent[1] = 0;
  sup_model.no_parent[2] = 1'b1;
  sup_post("order_good", 5'b00001);
  check_eq("order_good: result", sup_model.result_status, MB_ST_PASS);
  sup_check_regs("order_good", 1'b0);

  // a parent later in the order
  sup_model.no_parent[0] = 1'b0;
  sup_model.parent[0] = 1;
  sup_post("order_parent_later", 5'b00001);
  check_eq("order_parent_later: code", sup_model.result_code, MB_CODE_SUP_CFG);
  sup_check_regs("order_parent_later", 1'b0);
  check_eq("configuration errors are not fatal", err_n, 1'b1);

  // a rail that is its own parent
  rails = '{0, 1};
  sup_set_order(rails);
  sup_model.no_parent[0] = 1'b1;
  sup_model.parent[1] = 1;
  sup_post("order_own_parent", 5'b00001);
  check_eq("order_own_parent: item", sup_model.result_item, 1);

  // a rail with no nominal code
  sup_model.parent[1] = 0;
  sup_model.nom[1] = 0;
  wr(SUP_RAIL_NOM_REG + 16'h10, 32'd0);
  sup_post("order_nom_zero", 5'b00001);
  check_eq("order_nom_zero: code", sup_model.result_code, MB_CODE_SUP_CFG);

  // COUNT of zero and above eight, and an entry past the rails
  sup_model.count = 0;
  sup_post("order_count0", 5'b00001);
  check_eq("order_count0: item", sup_model.result_item, 8'hFF);
  sup_model.count = 9;
  sup_post("order_count9", 5'b00001);
  check_eq("order_count9: item", sup_model.result_item, 8'hFF);
  if (MB_NRAIL < 8) begin
    rails = '{0, MB_NRAIL};
    sup_set_order(rails);
    sup_post("order_entry_past_rails", 5'b00001);
    check_eq("order_entry_past_rails: item", sup_model.result_item, 8'hFF);
  end
  sup_check_regs("order_end", 1'b0);
endtask

// ADC CONVERSION TIMEOUT
int unsigned sup_stall_after;  // ADC answers before it stalls
task automatic test_sup_adc_timeout();
  logic [31:0] data;
  int stalled;
  longint unsigned event_cycle;
  int rails[$];

  sup_begin("flat");
  wr(FLT_MIN_ACT, 32'd16);
  sup_model.timeout = 200;
  rails = '{0, 1, 2};
  sup_set_order(rails);

  // the sixth sample of rail 2 is never answered
  stalled = 2 * mb_tlm_pkg::SUP_GROUP + 5;
  sup_stall_conversion = stalled;
  sup_model.stall_entry = 2;
  sup_stall_after = adc.conversions + stalled;
  fork
    begin
      while (adc.conversions < sup_stall_after) @(posedge clk);
      adc.stall = 1'b1;
    end
  join_none
  sup_post("sup_adc_timeout", 5'b00001, 300);
  check_eq("sup_adc_timeout: result", sup_model.result_status, MB_ST_FAIL);
  rd_check(SUP_RESULT_REG, {8'd0, 8'd2, MB_CODE_SUP_ADC_TO, 5'd0, MB_ST_FAIL}, '1,
           "SUP_RESULT after the timeout");
  rd(FLT_FIRST_TIME, data);
  event_cycle = flt_cycle(data);
  figure("sup_timeout_start_to_event_cycles", event_cycle - adc_convs[sup_run_first+stalled].start);
  check(
      event_cycle >= adc_convs[sup_run_first+stalled].start + 200 &&
          event_cycle <= adc_convs[sup_run_first+stalled].start + 240,
      $sformatf(
      "timeout event %0d cycles after the start, SUP_TIMEOUT is 200",
      event_cycle - adc_convs[sup_run_first+stalled].start
      ));
  check_eq("sup_adc_timeout: err_n_o", err_n, 1'b0);

  // the late answer is ignored, and rail 2 stays unmeasured, so its cause
  // holds and the clear is refused
  adc.stall = 1'b0;
  clocks(200);
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  clocks(6);
  check_flt("clear after the timeout");

  // the next run measures rail 2 good, which drops the cause
  sup_model.stall_entry = -1;
  sup_post("sup_after_timeout", 5'b00001);
  check_eq("sup_after_timeout: result", sup_model.result_status, MB_ST_PASS);
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  tlm.flt_clear(16'h1 << MB_SRC_SUP);
  clocks(6);
  check_flt("clear after the good measurement");
endtask

// MONITORING SEEN AT THE ADC PORT
int sup_mon_index;  // next adc_convs entry to fold into the model
int sup_mon_next;  // rail expected next, or -1 for any

function automatic int sup_mon_lowest();
  for (int r = 0; r < 8; r++) if (sup_model.mon[r]) return r;
  return -1;
endfunction

function automatic int sup_mon_following(input int rail);
  for (int step = 1; step <= 8; step++) if (sup_model.mon[(rail+step)%8]) return (rail + step) % 8;
  return -1;
endfunction

// sup_mon_process(what, limit): folds every finished monitored measurement
// before adc_convs[limit] into the model, with the events it expects
task automatic sup_mon_process(input string what, input int limit = -1);
  if (limit < 0) limit = adc_convs.size();
  while (sup_mon_index + mb_tlm_pkg::SUP_GROUP <= limit) begin
    int chan;
    int complete;
    int samples  [mb_tlm_pkg::SUP_GROUP];
    chan = adc_convs[sup_mon_index].chan;
    complete = 0;
    for (int j = 0; j < mb_tlm_pkg::SUP_GROUP; j++) begin
      if (!adc_convs[sup_mon_index+j].answered || adc_convs[sup_mon_index+j].chan != chan) break;
      samples[j] = adc_convs[sup_mon_index+j].data;
      complete++;
    end
    if (complete < mb_tlm_pkg::SUP_GROUP) begin
      if (!adc_convs[sup_mon_index+complete].answered) break;
      check(0, $sformatf("%s: monitored rail %0d left after %0d samples", what, chan, complete));
      sup_mon_index += complete;
      continue;
    end
    if (adc_convs[sup_mon_index+mb_tlm_pkg::SUP_GROUP-1].done + 40 > cycle) break;
    if (sup_mon_next >= 0) begin
      check(chan == sup_mon_next, $sformatf(
            "%s: monitoring measured rail %0d, expected %0d", what, chan, sup_mon_next));
    end
    sup_mon_next = sup_mon_following(chan);
    if (sup_model.monitor(chan, mb_tlm_pkg::sup_sum(samples))) begin
      mb_tlm_pkg::eng_supply_event(tlm, mb_tlm_pkg::sup_window_code(sup_model.stat_dev[chan]),
                                   chan);
    end
    sup_mon_index += mb_tlm_pkg::SUP_GROUP;
  end
endtask

// sup_mon_align(): returns early in a measurement, after the last one was written
task automatic sup_mon_align();
  int size;
  forever begin
    @(posedge clk);
    size = adc_convs.size();
    if (size >= 2 && adc_convs[size-1].chan != adc_convs[size-2].chan &&
        cycle - adc_convs[size-1].start < 4) begin
      break;
    end
  end
  clocks(40);
endtask

function automatic int sup_mon_round_cycles();
  return $countones(sup_model.mon) * mb_tlm_pkg::SUP_GROUP * (ADC_LATENCY + 2);
endfunction

// sup_mon_step(what, rail, code, out): moves a rail and checks the flags after two rounds
task automatic sup_mon_step(input string what, input int rail, input int code, input bit out);
  adc.set_rail(rail, code, 0);
  clocks(2 * sup_mon_round_cycles());
  sup_mon_align();
  sup_mon_process(what);
  check_eq({what, ": model OUT against the expected flag"}, sup_model.out[rail], out);
  rd_check(SUP_RAIL_STAT_REG + 16'(4 * rail), sup_model.stat_word(rail), '1, {what, ": RAIL_STAT"});
  rd_check(SUP_STATUS_REG, sup_model.status_word(1'b0, 1'b1), '1, {what, ": SUP_STATUS"});
  rd_check(FLT_CAUSE, {28'd0, |sup_model.out, 3'd0}, 32'h1 << MB_SRC_SUP, {what, ": CAUSE"});
  check_flt(what);
endtask

// CONTINUOUS MONITORING WITH HYSTERESIS
task automatic test_sup_monitor();
  int rails[$];
  int nom;
  longint unsigned clear_cycle;

  sup_begin("flat");
  wr(FLT_MIN_ACT, 32'd16);
  rails = '{0, 1, 2};
  sup_set_order(rails);
  sup_post("mon_post", 5'b00001);
  check_eq("mon_post: result", sup_model.result_status, MB_ST_PASS);
  sup_mon_index = sup_run_first + mb_tlm_pkg::SUP_GROUP * 3;
  sup_mon_next = sup_mon_lowest();
  nom = 'h800;

  // out beyond the window, back only inside the window less the hysteresis
  sup_mon_step("rail 1 at +35", 1, nom + 72, 1'b1);
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  tlm.flt_clear(16'h1 << MB_SRC_SUP, 16'h1 << MB_SRC_SUP);
  check_flt("W1C while rail 1 is out");
  sup_mon_step("rail 1 at +28", 1, nom + 57, 1'b1);
  sup_mon_step("rail 1 at +25", 1, nom + 52, 1'b0);
  sup_mon_step("rail 1 at +30", 1, nom + 61, 1'b0);
  sup_mon_step("rail 1 at -35", 1, nom - 72, 1'b1);
  sup_mon_step("rail 1 back", 1, nom, 1'b0);

  // hysteresis not below the window: only a zero deviation comes back
  sup_model.hyst[2] = sup_model.window[2];
  wr(SUP_RAIL_WIN_REG + 16'h20, sup_model.win_word(2));
  sup_mon_step("rail 2 out, hysteresis at the window", 2, nom + 72, 1'b1);
  sup_mon_step("rail 2 at +6", 2, nom + 12, 1'b1);
  sup_mon_step("rail 2 at 0", 2, nom + 1, 1'b0);

  // every rail back, so the clear is taken
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  clear_cycle = cycle;
  tlm.flt_clear(16'h1 << MB_SRC_SUP);
  clocks(6);
  check_flt("W1C with every rail back");
  check(err_rise_cycle > clear_cycle && err_rise_cycle - clear_cycle <= 4, $sformatf(
        "err_n_o rose %0d cycles after the clear", err_rise_cycle - clear_cycle));
  figure("sup_monitor_round_cycles", sup_mon_round_cycles());
endtask

// KEYED POST WHILE MONITORING CONVERTS
task automatic test_sup_keyed_post();
  int rails[$];
  int offsets[$];
  int interrupted;
  int first_latency;
  int longest_wait;

  sup_begin("flat");
  rails = (MB_NRAIL == 8) ? '{1, 5, 3} : '{1, 3, 2};
  sup_set_order(rails);
  interrupted = rails[1];
  sup_post("dr8_first", 5'b00001);
  check_eq("dr8_first: result", sup_model.result_status, MB_ST_PASS);
  first_latency = int'(sup_key_to_first);
  sup_mon_index = sup_run_first + mb_tlm_pkg::SUP_GROUP * rails.size();
  sup_mon_next = sup_mon_lowest();
  longest_wait = 0;

  // the run's start lands near the end of the sixth monitored sample
  offsets = '{0, 40, 90, 92, 93, 94, 95, 96, 97, 98, 100};
  foreach (offsets[i]) begin
    string what;
    int sixth;
    int lead;
    int run_first;
    int partial;
    int sums[8];
    int groups;
    int ended;
    bit done;
    longint unsigned sixth_start;

    what = $sformatf("dr8_offset%0d", offsets[i]);

    // the sixth sample of the interrupted rail starts
    forever begin
      int size;
      @(posedge clk);
      size = adc_convs.size();
      if (size >= 6 && cycle - adc_convs[size-1].start <= 1 && adc_convs[size-1].chan == interrupted &&
          adc_convs[size-6].chan == interrupted &&
          (size < 7 || adc_convs[size-7].chan != interrupted)) begin
        sixth = size - 1;
        break;
      end
    end
    sixth_start = adc_convs[sixth].start;
    lead = offsets[i] - first_latency + 1;
    if (lead > 0) clocks(lead);
    post_start_key();
    figure({what, "_start_after_sixth"}, post_start_cycle + first_latency - 3 - sixth_start);
    wait_post_done(20_000, done);
    check(done, {what, ": POST did not finish"});
    clocks(4);

    // the run is the last block of conversions before post_done_o
    ended = adc_convs.size();
    while (ended > 0 && !(adc_convs[ended-1].answered && adc_convs[ended-1].done < post_done_cycle))
    ended--;
    run_first = ended - mb_tlm_pkg::SUP_GROUP * rails.size();
    sup_run_sums(run_first, sums, groups);
    check_eq({what, ": whole measurements in the run"}, groups, rails.size());
    partial = run_first - sixth + 5;
    check(partial == 6 || partial == 7, $sformatf(
          "%s: monitoring took %0d samples of rail %0d before the run", what, partial, interrupted
          ));
    check(adc_convs[run_first].start > adc_convs[run_first-1].done, {what, ": run started early"});
    if (int'(adc_convs[run_first].start - post_start_cycle) > longest_wait)
      longest_wait = int'(adc_convs[run_first].start - post_start_cycle);
    check(adc_convs[run_first].start - post_start_cycle <= first_latency + ADC_LATENCY + 4,
          $sformatf(
          "%s: run waited %0d cycles for its first conversion",
          what,
          adc_convs[run_first].start - post_start_cycle
          ));
    sup_check_spacing(what, run_first, mb_tlm_pkg::SUP_GROUP * rails.size());

    // monitoring before the run, the run, and monitoring again from the lowest rail
    sup_mon_process(what, sixth - 5);
    void'(sup_model.run(sums));
    tlm.set_engine(MB_STG_SUP, MB_ST_PASS, MB_UNIT_SUP, MB_CODE_NONE, 8'd0,
                   mb_tlm_pkg::sup_run_cycles(rails.size(), ADC_LATENCY));
    tlm.post();
    tlm.post_max += ADC_LATENCY + 4;
    post_check_window(what);
    check_bank(what);
    check_flt(what);
    clocks(200);
    check(adc_convs.size() > ended && adc_convs[ended].chan == sup_mon_lowest(), $sformatf(
          "%s: monitoring resumed on rail %0d", what, adc_convs[ended].chan));
    rd_check(SUP_STATUS_REG, sup_model.status_word(1'b0, 1'b1), '1, {what, ": SUP_STATUS"});
    sup_mon_index = ended;
    sup_mon_next  = sup_mon_lowest();
  end
  check_eq("ADC starts while a conversion was in flight", adc_overlaps, 0);
  figure("dr8_longest_key_to_run_conversion_cycles", longest_wait);
endtask

// STOP KEY DURING THE SUP STAGE
task automatic test_sup_stop();
  int rails[$];
  int sums[8];
  int groups;
  int late;
  bit done;
  longint unsigned stop_cycle;

  sup_begin("flat");
  rails = '{0, 1, 2};
  sup_set_order(rails);
  tlm.stg_en = 5'b00001;
  seq_configure();
  sup_write_config();
  wait_quiet_start();
  sup_run_first = adc_convs.size();
  post_start_key();

  // stop on the fifth sample of the second rail
  while (adc_convs.size() < sup_run_first + mb_tlm_pkg::SUP_GROUP + 5) @(posedge clk);
  @(posedge clk);
  run_key(MB_TGT_POST, KEY_STOP);
  stop_cycle = cycle;
  wait_post_done(2_000, done);
  check(done, "sup_stop: POST did not end after the stop");
  figure("sup_stop_to_post_done_cycles", post_done_cycle - stop_cycle);
  clocks(4);
  late = 0;
  for (int i = sup_run_first; i < adc_convs.size(); i++) begin
    if (adc_convs[i].start > stop_cycle + 2) late++;
  end
  check(late <= 1, $sformatf("sup_stop: %0d conversions started after the stop", late));
  check(
      adc_convs[adc_convs.size()-1].answered && adc_convs[adc_convs.size()-1].done < post_done_cycle,
      "sup_stop: a conversion still in flight at the end of the POST");

  // the first rail passed before the stop, and monitoring stays unarmed
  sup_run_sums(sup_run_first, sums, groups);
  check(groups == 1, $sformatf("sup_stop: %0d whole measurements before the stop", groups));
  sup_model.measure(0, sums[0]);
  sup_model.passed = 8'h01;
  sup_model.result_status = MB_ST_ABORTED;
  tlm.post(MB_STG_SUP, MB_CODE_ABORT_KEY);
  check_bank("sup_stop");
  check_flt("sup_stop");
  sup_check_regs("sup_stop", 1'b0);

  // the next run is whole
  sup_post("sup_after_stop", 5'b00001);
  check_eq("sup_after_stop: result", sup_model.result_status, MB_ST_PASS);
  sup_check_regs("sup_after_stop", 1'b1);
endtask

// QUIET TIME AFTER EACH RESET, STRAP POST
longint unsigned rst_ret_rise_cycle;
longint unsigned rst_rise_cycle;

always @(posedge rst_ret_n) rst_ret_rise_cycle <= cycle;
always @(posedge rst_n) rst_rise_cycle <= cycle;

task automatic sup_wait_recorded(input string what);
  logic [31:0] data;
  int unsigned waited;
  waited = 0;
  do begin
    clocks(50);
    waited += 53;
    rd(SEQ_STATUS, data);
  end while (data[16] !== 1'b1 && waited < 20_000);
  check(data[16] === 1'b1, {what, ": SUP stage never recorded"});
endtask

task automatic test_sup_reset_quiet();
  int sums[8];
  int groups;
  int first;
  int mark;

  // strap POST on the reset configuration, ADC at mid-scale
  power_on_reset(1'b1);
  sup_model = new(BUILD);
  while (adc_convs.size() == 0) @(posedge clk);
  figure("sup_por_to_first_conversion_cycles", adc_convs[0].start - rst_ret_rise_cycle);
  check(adc_convs[0].start - rst_ret_rise_cycle >= mb_tlm_pkg::SUP_QUIET_CYCLES,
        "conversion inside the quiet time after the power-on reset");
  sup_wait_recorded("strap POST");
  sup_run_sums(0, sums, groups);
  void'(sup_model.run(sums));
  check_eq("strap POST: SUP result", sup_model.result_status, MB_ST_PASS);
  rd_check(REG_STAGE0, sup_model.result_record(), '1, "strap POST: SUP record");

  // warm reset in the middle of a monitored conversion
  while (adc_convs.size() <= MB_NRAIL * mb_tlm_pkg::SUP_GROUP + 3) @(posedge clk);
  clocks(40);
  mark = adc_convs.size();
  check(!adc_convs[mark-1].answered, "no conversion in flight at the warm reset");
  warm_reset(6, 0);
  sup_model.warm_reset();
  while (adc_convs.size() <= mark) @(posedge clk);
  first = int'(adc_convs[mark].start - rst_rise_cycle);
  figure("sup_warm_to_first_conversion_cycles", first);
  check(first >= mb_tlm_pkg::SUP_QUIET_CYCLES,
        "conversion inside the quiet time after a warm reset");
  check(adc_convs[mark-1].answered && adc_convs[mark-1].done < adc_convs[mark].start,
        "conversion started before the old one was answered");
  sup_wait_recorded("strap POST after the warm reset");
  sup_run_sums(mark, sums, groups);
  void'(sup_model.run(sums));
  rd_check(REG_STAGE0, sup_model.result_record(), '1,
           "strap POST after the warm reset: SUP record");
  post_en = 1'b0;
endtask
