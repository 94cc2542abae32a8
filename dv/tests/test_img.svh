// IMAGE CASES FROM ZLIB
typedef struct {
  string       name;
  logic [31:0] base;
  logic [31:0] len;
  logic [31:0] crc;
  logic [31:0] trailer;
} img_case_t;

// Random images come from the zlib case script, short ones from its companion.
localparam string IMG_RANDOM_DIR = "dv/tests/cases/crc";
localparam string IMG_SHORT_DIR = "dv/tests/cases/img";

task automatic img_read_cases(ref img_case_t cases[$], input string dir = IMG_RANDOM_DIR);
  int fd;
  string line;
  string name;
  string verdict;
  logic [31:0] base;
  logic [31:0] len;
  logic [31:0] crc;
  logic [31:0] trailer;
  cases.delete();
  fd = $fopen({dir, "/cases.txt"}, "r");
  check(fd != 0, {"cannot open ", dir, "/cases.txt"});
  if (fd == 0) return;
  while (!$feof(
      fd
  )) begin
    line = "";
    void'($fgets(line, fd));
    if ($sscanf(line, "%s %h %h %h %h %s", name, base, len, crc, trailer, verdict) == 6) begin
      cases.push_back('{{dir, "/", name}, base, len, crc, trailer});
      check((verdict == "pass") == (crc == trailer), {name, ": case file disagrees with itself"});
    end
  end
  $fclose(fd);
  check(cases.size() != 0, "no image cases");
endtask

task automatic img_pick(ref img_case_t cases[$], input string name, output img_case_t image,
                        input string dir = IMG_RANDOM_DIR);
  foreach (cases[i]) begin
    if (cases[i].name == {dir, "/", name}) begin
      image = cases[i];
      return;
    end
  end
  check(1'b0, {"image case missing: ", name});
  image = cases[0];
endtask

task automatic img_load(input img_case_t image);
  ahb.load_hex({image.name, ".hex"});
endtask

// img_copy(from, to, words): places a loaded image at another base
task automatic img_copy(input logic [31:0] from, input logic [31:0] to, input int unsigned words);
  for (int i = 0; i < words; i++) ahb.poke(to + 32'(4 * i), ahb.peek(from + 32'(4 * i)));
endtask

// SOFTWARE RUN AND ITS CHECKS
longint unsigned img_key_cycle;

task automatic img_start(input logic [31:0] base, input logic [31:0] len);
  wr(IMG_BASE_REG, base);
  wr(IMG_LEN_REG, len);
  ahb_clear();
  run_key(MB_TGT_IMG);
  img_key_cycle = cycle;
endtask

task automatic img_wait_done(input int unsigned limit, input string what);
  logic [31:0] data;
  int unsigned waited;
  clocks(4);
  waited = 4;
  do begin
    rd(IMG_STATUS_REG, data);
    waited += 3;
  end while (data[1] !== 1'b1 && waited < limit);
  check(data[1] === 1'b1, $sformatf("%s: IMG run not done after %0d cycles", what, waited));
endtask

// img_check_bus(what, base, len, waits): transfers against the plan; waits
// below zero skips the cycle count
task automatic img_check_bus(input string what, input logic [31:0] base, input logic [31:0] len,
                             input int waits);
  mb_tlm_pkg::img_transfer_t plan[$];
  int unsigned words;
  mb_tlm_pkg::img_plan(base, len, plan);
  words = len / 4;
  check_eq({what, ": transfers"}, ahb_log.size(), plan.size());
  check_eq({what, ": OKAY beats"}, ahb_beats, words);
  foreach (plan[i]) begin
    if (i >= ahb_log.size()) break;
    if (ahb_log[i].addr !== plan[i].addr || (ahb_log[i].trans == 2'b10) != plan[i].nonseq ||
        (ahb_log[i].burst == 3'b111) != plan[i].incr16) begin
      fail($sformatf(
           "%s: transfer %0d is 0x%h trans %0d burst %0d, expected 0x%h %s %s",
           what,
           i,
           ahb_log[i].addr,
           ahb_log[i].trans,
           ahb_log[i].burst,
           plan[i].addr,
           plan[i].nonseq ? "NONSEQ" : "SEQ",
           plan[i].incr16 ? "INCR16" : "SINGLE"
           ));
      break;
    end
  end
  if (ahb_log.size() == 0) return;
  if (img_key_cycle != 0) begin
    check_eq({what, ": key to first address phase"}, 32'(ahb_log[0].cycle - img_key_cycle), 3);
  end
  check_eq({what, ": IDLE cycles between transfers"},
           ahb_log[ahb_log.size()-1].idle_before - ahb_log[0].idle_before, 0);
  if (waits >= 0) begin
    check_eq({what, ": first address to last beat"}, 32'(ahb_last_beat - ahb_log[0].cycle),
             words * (waits + 1));
  end
endtask

// img_check_result(what, rec, crc, trailer, retries, err_addr): registers,
// status bits and fault events after a software run
task automatic img_check_result(input string what, input logic [31:0] rec, input logic [31:0] crc,
                                input logic [31:0] trailer, input int unsigned retries,
                                input logic [31:0] err_addr);
  bit read_trailer;
  read_trailer = (rec[2:0] == MB_ST_PASS) || (rec[15:8] == MB_CODE_IMG_CRC);
  rd_check(IMG_STATUS_REG, mb_tlm_pkg::img_status_word(rec, retries), '1, {what, ": IMG_STATUS"});
  rd_check(IMG_CRC_REG, read_trailer ? crc : 32'd0, '1, {what, ": IMG_CRC"});
  rd_check(IMG_TRAILER_REG, read_trailer ? trailer : 32'd0, '1, {what, ": IMG_TRAILER"});
  rd_check(IMG_ERR_ADDR_REG, err_addr, '1, {what, ": IMG_ERR_ADDR"});
  rd_check(REG_STATUS, (rec[2:0] == MB_ST_PASS) ? 32'h4 : 32'hC, ST_SW_EVENTS, {
           what, ": SW_DONE and SW_FAIL"});
  wr(REG_STATUS, ST_SW_EVENTS);
  mb_tlm_pkg::eng_result_event(tlm, rec);
  check_flt(what);
endtask

// img_case_run(what, image, waits): one software run of an image from the case file
task automatic img_case_run(input string what, input img_case_t image, input int waits,
                            input int unsigned limit = 40_000);
  logic [31:0] rec;
  rec = mb_tlm_pkg::img_result(image.crc, image.trailer);
  img_start(image.base, image.len);
  img_wait_done(limit, what);
  img_check_bus(what, image.base, image.len, waits);
  img_check_result(what, rec, image.crc, image.trailer, 0, 32'd0);
endtask

// GOOD AND CORRUPT IMAGES UNDER THREE WAIT-STATE SETTINGS
task automatic test_img_cases();
  img_case_t cases[$];
  img_case_t short_cases[$];
  logic [31:0] data;

  power_on_reset();
  img_read_cases(cases);
  img_read_cases(short_cases, IMG_SHORT_DIR);
  cases = {cases, short_cases};
  foreach (cases[i]) begin
    int waits;
    img_load(cases[i]);
    case (i % 3)
      0: begin
        ahb.set_waits(0, 0);
        waits = 0;
      end
      1: begin
        ahb.set_waits(1, 1);
        waits = 1;
      end
      default: begin
        ahb.set_waits(0, 3, 32'(seed * 977 + i));
        waits = -1;
      end
    endcase
    img_case_run($sformatf("%s waits %0d", cases[i].name, waits), cases[i], waits);
  end

  // the engine is owned by software only while it runs
  rd_check(SEQ_OWNER, 32'h0, 32'h3FF, "OWNER after the runs");
  img_load(cases[0]);
  img_start(cases[0].base, cases[0].len);
  clocks(4);
  rd(SEQ_OWNER, data);
  check_eq("OWNER of mb_crc during a software run", data[2*MB_ENG_CRC+:2], MB_OWN_SW);
  img_wait_done(40_000, "owner run");
  img_check_result("owner run", mb_tlm_pkg::img_result(cases[0].crc, cases[0].trailer),
                   cases[0].crc, cases[0].trailer, 0, 32'd0);
  figure("img_cases_run", cases.size());
endtask

// BEATS PER CYCLE AT THE PORT
task automatic test_img_throughput();
  img_case_t   cases [$];
  img_case_t   image;
  int unsigned words;

  power_on_reset();
  img_read_cases(cases);
  img_pick(cases, "burst", image);
  img_load(image);
  words = image.len / 4;

  for (int waits = 0; waits <= 1; waits++) begin
    ahb.set_waits(waits, waits);
    img_case_run($sformatf("burst waits %0d", waits), image, waits);
    figure($sformatf("img_cycles_per_100_beats_wait%0d", waits),
           100 * (ahb_last_beat - ahb_log[0].cycle) / words);
    figure($sformatf("img_run_cycles_wait%0d", waits), mb_tlm_pkg::img_cycles(words, waits));
  end

  // the same bytes off the 64-byte grid: leading and trailing SINGLEs
  image.base = 32'h0001_0014;
  img_copy(32'h0, image.base, words);
  for (int waits = 0; waits <= 1; waits++) begin
    ahb.set_waits(waits, waits);
    img_case_run($sformatf("unaligned waits %0d", waits), image, waits);
    figure($sformatf("img_unaligned_cycles_per_100_beats_wait%0d", waits),
           100 * (ahb_last_beat - ahb_log[0].cycle) / words);
  end
endtask

// ERROR RESPONSES AND RETRIES
task automatic img_error_run(input string what, input img_case_t image, input int retry,
                             input logic [31:0] rec, input int unsigned retries,
                             input logic [31:0] err_addr);
  int unsigned responses_before;
  responses_before = ahb.error_responses;
  wr(IMG_RETRY_REG, retry);
  img_start(image.base, image.len);
  img_wait_done(40_000, what);
  check_eq({what, ": ERROR responses given"}, ahb.error_responses - responses_before,
           retries + (rec[15:8] == MB_CODE_IMG_BUS));
  img_check_result(what, rec, image.crc, image.trailer, retries, err_addr);
endtask

task automatic test_img_errors();
  img_case_t cases[$];
  img_case_t image;
  img_case_t short_image;
  logic [31:0] pass_rec;
  logic [31:0] bus_rec;

  power_on_reset();
  img_read_cases(cases);
  img_pick(cases, "burst", image);
  img_pick(cases, "good01", short_image);
  pass_rec = mb_tlm_pkg::record(MB_ST_PASS, MB_UNIT_CRC, MB_CODE_NONE, 8'd0);
  bus_rec  = mb_tlm_pkg::record(MB_ST_FAIL, MB_UNIT_CRC, MB_CODE_IMG_BUS, 8'd0);
  img_load(image);
  ahb.set_waits(0, 0);
  rd_check(IMG_RETRY_REG, 32'd2, '1, "IMG_RETRY reset value");

  // two errors inside one burst, both retried
  ahb.set_error(32'h48, 2);
  img_error_run("two retries in a burst", image, 2, pass_rec, 2, 32'h48);

  // a third error on the same burst runs out of retries
  ahb.set_error(32'h100, 3);
  img_error_run("retries run out", image, 2, bus_rec, 2, 32'h100);

  // errors in different bursts do not add up
  ahb.set_error(32'h10, 2);
  ahb.set_error(32'h200, 2);
  img_error_run("retries per burst", image, 2, pass_rec, 4, 32'h200);

  // no retry at all, error on the first beat of a burst
  ahb.set_error(32'h3C0, 1);
  img_error_run("no retry", image, 0, bus_rec, 0, 32'h3C0);

  // error on the trailer, the last beat of the last burst
  ahb.set_error(32'h3FC, 1);
  img_error_run("error on the trailer", image, 1, pass_rec, 1, 32'h3FC);

  // fifteen retries are the most
  ahb.set_error(32'h80, 15);
  img_error_run("fifteen retries", image, 15, pass_rec, 15, 32'h80);
  ahb.set_error(32'h80, 16);
  img_error_run("sixteen errors", image, 15, bus_rec, 15, 32'h80);

  // a SINGLE counts as a burst of one
  img_load(short_image);
  ahb.set_error(short_image.base + 32'h4, 1);
  img_error_run("error on a SINGLE", short_image, 2, pass_rec, 1, short_image.base + 32'h4);
  ahb.set_error(short_image.base + 32'h4, 2);
  img_error_run("SINGLE out of retries", short_image, 1, bus_rec, 1, short_image.base + 32'h4);

  // retries with wait states
  ahb.set_waits(1, 1);
  img_load(image);
  ahb.set_error(32'h1C4, 1);
  img_error_run("retry with a wait state", image, 2, pass_rec, 1, 32'h1C4);
endtask

// CONFIGURATION ERRORS AND THE TOP OF THE ADDRESS SPACE
task automatic img_config_run(input string what, input logic [31:0] base, input logic [31:0] len);
  logic [31:0] rec;
  check(mb_tlm_pkg::img_cfg_bad(base, len), {what, ": model does not call it a config error"});
  rec = mb_tlm_pkg::record(MB_ST_FAIL, MB_UNIT_CRC, MB_CODE_IMG_CFG, 8'd0);
  img_start(base, len);
  img_wait_done(100, what);
  check_eq({what, ": bus transfers"}, ahb_log.size(), 0);
  img_check_result(what, rec, 32'd0, 32'd0, 0, 32'd0);
endtask

task automatic test_img_config();
  img_case_t cases [$];
  img_case_t image;

  power_on_reset();
  img_read_cases(cases);
  img_pick(cases, "burst", image);
  img_load(image);

  img_config_run("length not a multiple of 4", 32'h0, 32'h0000_03FE);
  img_config_run("length 4", 32'h0, 32'd4);
  img_config_run("length 0", 32'h0, 32'd0);
  img_config_run("base not word aligned", 32'h2, 32'h0000_0400);
  img_config_run("image past the top", 32'hFFFF_FF00, 32'h0000_0104);
  img_config_run("base at the top", 32'hFFFF_FFFC, 32'd8);
  check_eq("IMG_CFG events are not fatal", err_n, 1'b1);

  // an image that ends exactly at 0xFFFFFFFF is legal
  image.base = 32'hFFFF_FC00;
  img_copy(32'h0, image.base, image.len / 4);
  check(!mb_tlm_pkg::img_cfg_bad(image.base, image.len), "model refuses the top image");
  img_case_run("image at the top", image, 0);
endtask

// ABORT THROUGH THE STOP KEY
task automatic test_img_abort();
  img_case_t cases[$];
  img_case_t image;
  logic [31:0] rec;
  int unsigned beats_at_stop;
  longint unsigned stop_cycle;
  bit found;

  power_on_reset();
  img_read_cases(cases);
  img_pick(cases, "burst", image);
  img_load(image);
  ahb.set_waits(3, 3);

  // stop in the middle of the third burst
  img_start(image.base, image.len);
  while (ahb_beats < 40) @(posedge clk);
  @(posedge clk);
  beats_at_stop = ahb_beats;
  run_key(MB_TGT_IMG, KEY_STOP);
  stop_cycle = cycle;
  img_wait_done(600, "stopped run");
  rec = mb_tlm_pkg::record(MB_ST_ABORTED, MB_UNIT_CRC, MB_CODE_NONE, 8'd0);
  check(ahb_beats % 16 == 0, $sformatf("stopped run ended inside a burst, %0d beats", ahb_beats));
  check(ahb_beats >= beats_at_stop && ahb_beats <= beats_at_stop + 32, $sformatf(
        "stopped run read %0d beats, %0d at the stop", ahb_beats, beats_at_stop));
  check_eq("stopped run: transfers", ahb_log.size(), ahb_beats);
  figure("img_stop_to_last_beat_cycles", ahb_last_beat - stop_cycle);
  img_check_result("stopped run", rec, 32'd0, 32'd0, 0, 32'd0);

  // a stop after the trailer was issued leaves the run its own result
  img_start(image.base, image.len);
  found = 1'b0;
  while (!found) begin
    @(posedge clk);
    if (ahb_log.size() == image.len / 4) found = 1'b1;
  end
  run_key(MB_TGT_IMG, KEY_STOP);
  img_wait_done(200, "stop after the trailer");
  img_check_bus("stop after the trailer", image.base, image.len, 3);
  img_check_result("stop after the trailer", mb_tlm_pkg::img_result(image.crc, image.trailer),
                   image.crc, image.trailer, 0, 32'd0);

  // the engine takes the next run normally
  ahb.set_waits(0, 0);
  img_case_run("run after the stops", image, 0);
endtask

// IMG AS A STAGE OF POST
// img_post_setup(image, waits): SUP on two flat rails, then IMG
task automatic img_post_setup(input img_case_t image, input int waits);
  int rails[$];
  sup_begin("flat");
  wr(FLT_MIN_ACT, 32'd16);
  rails = '{0, 1};
  sup_set_order(rails);
  img_load(image);
  ahb.set_waits(waits, waits);
  wr(IMG_BASE_REG, image.base);
  wr(IMG_LEN_REG, image.len);
endtask

// img_post_expect(image, waits): the model's engines for SUP and IMG
task automatic img_post_expect(input img_case_t image, input int waits);
  logic [31:0] rec;
  rec = mb_tlm_pkg::img_result(image.crc, image.trailer);
  tlm.set_engine(MB_STG_SUP, MB_ST_PASS, MB_UNIT_SUP, MB_CODE_NONE, 8'd0,
                 mb_tlm_pkg::sup_run_cycles(2, ADC_LATENCY));
  tlm.set_engine(MB_STG_IMG, rec[2:0], rec[7:4], rec[15:8], rec[23:16], mb_tlm_pkg::img_cycles(
                 image.len / 4, waits));
endtask

task automatic test_img_post();
  img_case_t cases[$];
  string names[2] = '{"good03", "bad03"};
  bit done;

  img_read_cases(cases);
  foreach (names[i]) begin
    img_case_t image;
    int sums[8];
    int groups;
    string what;
    what = {"img_post_", names[i]};
    img_pick(cases, names[i], image);
    img_post_setup(image, 1);
    tlm.stg_en = 5'b10001;
    seq_configure();
    sup_write_config();
    wait_quiet_start();
    sup_run_first = adc_convs.size();
    ahb_clear();
    img_key_cycle = 0;
    post_start_key();
    wait_post_done(20_000, done);
    check(done, {what, ": POST did not finish"});
    clocks(4);
    sup_run_sums(sup_run_first, sums, groups);
    void'(sup_model.run(sums));
    check_eq({what, ": SUP result"}, sup_model.result_status, MB_ST_PASS);
    img_post_expect(image, 1);
    tlm.post();
    mb_tlm_pkg::eng_post_events(tlm);
    tlm.print_bank(what);
    post_check_window(what);
    check(post_pass === tlm.post_pass, {what, ": post_pass_o"});
    check_bank(what);
    check_flt(what);
    img_check_bus(what, image.base, image.len, 1);
    rd_check(IMG_CRC_REG, image.crc, '1, {what, ": IMG_CRC"});
    rd_check(IMG_TRAILER_REG, image.trailer, '1, {what, ": IMG_TRAILER"});
  end
endtask

// DR3: CRC MISMATCH, THEN A SUPPLY FAILURE WHILE MEM RUNS
// MEM is enabled with a long watchdog so that it is still running when the
// rail fails; LOGIC stays disabled and records ABORTED with the rest.
localparam int DR3_MEM_LIMIT = 200_000;

task automatic dr3_start(input string what, ref img_case_t image);
  img_case_t cases[$];
  int sums[8];
  int groups;
  logic [31:0] data;
  int waited;

  img_read_cases(cases);
  img_pick(cases, "bad00", image);
  img_post_setup(image, 0);
  tlm.stg_en = 5'b10101;
  tlm.wdog[MB_STG_MEM] = DR3_MEM_LIMIT;
  seq_configure();
  sup_write_config();
  wait_quiet_start();
  sup_run_first = adc_convs.size();
  post_start_key();

  // IMG fails and waits in the pending slot
  waited = 0;
  do begin
    clocks(50);
    waited += 53;
    rd(REG_PEND, data);
  end while (data[31] !== 1'b1 && waited < 20_000);
  check(data[31] === 1'b1, {what, ": IMG never reached the pending slot"});
  sup_run_sums(sup_run_first, sums, groups);
  void'(sup_model.run(sums));
  check_eq({what, ": SUP result"}, sup_model.result_status, MB_ST_PASS);
  sup_mon_index = sup_run_first + mb_tlm_pkg::SUP_GROUP * groups;
  sup_mon_next  = sup_mon_lowest();
  img_post_expect(image, 0);
  data = mb_tlm_pkg::img_result(image.crc, image.trailer);
  rd_check(REG_PEND, {1'b1, 7'd0, data[23:0]}, '1, {what, ": PEND"});
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_IMG), 32'h0, '1, {what, ": IMG record before LOGIC"});
  rd_check(REG_FIRST, {1'b1, 7'd0, 8'd0, MB_CODE_IMG_CRC, MB_UNIT_CRC, 1'b0, MB_STG_IMG}, '1, {
           what, ": FIRST names IMG"});
  rd(SEQ_STATUS, data);
  check_eq({what, ": MEM still running"}, data[10:8], MB_STG_MEM);
endtask

task automatic test_post_img_supply();
  img_case_t image;
  bit done;
  longint unsigned fail_cycle;
  logic [31:0] data;
  int nom;
  logic [15:0] snapshot_status;
  int unsigned snapshot_count[MB_NUM_SRC];
  logic [31:0] snapshot_first;

  dr3_start("dr3_supply", image);
  nom = 'h800;

  // rail 1 fails while MEM runs
  adc.set_rail(1, nom + 80, 0);
  fail_cycle = cycle;
  wait_post_done(4 * sup_mon_round_cycles() + 4_000, done);
  check(done, "dr3_supply: POST did not end after the supply failure");
  figure("dr3_rail_move_to_post_done_cycles", post_done_cycle - fail_cycle);
  clocks(4);

  // the bank: IMG keeps its failure, the running and later stages are aborted
  snapshot_status = tlm.flt_status;
  foreach (snapshot_count[s]) snapshot_count[s] = tlm.flt_count[s];
  snapshot_first = tlm.flt_first;
  tlm.post(MB_STG_MEM, MB_CODE_ABORT_SUPPLY, 1'b1);
  tlm.flt_status = snapshot_status;
  foreach (snapshot_count[s]) tlm.flt_count[s] = snapshot_count[s];
  tlm.flt_first = snapshot_first;
  mb_tlm_pkg::eng_result_event(tlm, tlm.stage_rec[MB_STG_IMG]);
  sup_mon_process("dr3_supply");
  tlm.print_bank("dr3_supply");
  check(post_pass === 1'b0, "dr3_supply: post_pass_o");
  check_bank("dr3_supply");
  check_flt("dr3_supply");
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_IMG), mb_tlm_pkg::img_result(image.crc, image.trailer), '1,
           "dr3_supply: IMG keeps FAIL");

  // the supply cause holds the error until the rail is back
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP | 32'h1 << MB_SRC_IMG);
  tlm.flt_clear(16'h1 << MB_SRC_SUP | 16'h1 << MB_SRC_IMG, 16'h1 << MB_SRC_SUP);
  clocks(6);
  check_flt("dr3_supply: W1C with the rail out");
  sup_mon_step("dr3_supply: rail 1 back", 1, nom, 1'b0);
  wr(FLT_STATUS, 32'h1 << MB_SRC_SUP);
  tlm.flt_clear(16'h1 << MB_SRC_SUP);
  clocks(6);
  check_flt("dr3_supply: W1C with the rail back");
  check_eq("dr3_supply: err_n_o after the clears", err_n, 1'b1);
endtask

// DR3: CRC MISMATCH, THEN A WARM RESET WHILE MEM RUNS
task automatic test_post_img_warm();
  img_case_t image;
  logic [15:0] snapshot_status;
  int unsigned snapshot_count[MB_NUM_SRC];
  logic [31:0] snapshot_first;
  logic [31:0] data;

  dr3_start("dr3_warm", image);
  clocks(500);

  // the model's POST up to the reset: only the IMG failure has happened
  snapshot_status = tlm.flt_status;
  foreach (snapshot_count[s]) snapshot_count[s] = tlm.flt_count[s];
  snapshot_first = tlm.flt_first;
  tlm.post();
  tlm.flt_status = snapshot_status;
  foreach (snapshot_count[s]) tlm.flt_count[s] = snapshot_count[s];
  tlm.flt_first = snapshot_first;
  mb_tlm_pkg::eng_result_event(tlm, tlm.stage_rec[MB_STG_IMG]);
  sup_mon_process("dr3_warm");
  check_flt("dr3_warm before the reset");
  tlm.interrupt(MB_STG_MEM, 1'b1);

  warm_reset(6, 12);
  sup_model.warm_reset();
  check_eq("dr3_warm: err_n_o kept through the warm reset", err_n, 1'b0);
  check_eq("dr3_warm: post_done_o after the warm reset", post_done, 1'b0);
  tlm.print_bank("dr3_warm");
  check_bank("dr3_warm recovered");
  check_flt("dr3_warm recovered");
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_IMG), mb_tlm_pkg::img_result(image.crc, image.trailer), '1,
           "dr3_warm: IMG written from the pending slot");
  rd_check(IMG_STATUS_REG, 32'h0, '1, "dr3_warm: IMG_STATUS back to reset");
  rd_check(IMG_BASE_REG, 32'h0, '1, "dr3_warm: IMG_BASE back to reset");
  rd_check(SUP_STATUS_REG, sup_model.status_word(1'b0, 1'b0), '1,
           "dr3_warm: SUP_STATUS after reset");

  // no conversion in the quiet time, and monitoring stays off until the next SUP pass
  data = adc_convs.size();
  clocks(400);
  check_eq("dr3_warm: conversions after the warm reset", adc_convs.size() - data, 0);
endtask
