// ENGINE REGISTERS
localparam logic [15:0] FULL_SUP_STATUS = 16'h300C;
localparam logic [15:0] FULL_CLK_STATUS = 16'h4004;
localparam logic [15:0] FULL_MBI_RESULT = 16'h5008;
localparam logic [15:0] FULL_MBI_FAIL_MAP = 16'h500C;
localparam logic [15:0] FULL_MBI_LOG_STAT = 16'h5080;
localparam logic [15:0] FULL_MBI_LOG_INFO = 16'h5100;
localparam logic [15:0] FULL_LB_STATUS = 16'h6000;
localparam logic [15:0] FULL_LB_RESULT = 16'h6018;
localparam logic [15:0] FULL_LB_CHAIN_LEN = 16'h6020;
localparam logic [15:0] FULL_LB_SEG_DESC = 16'h6030;
localparam logic [15:0] FULL_LB_RECORD = 16'h6100;
localparam logic [15:0] FULL_PM_SEED = 16'h7000;
localparam logic [15:0] FULL_PM_GOLDEN = 16'h7080;
localparam logic [15:0] FULL_PM_XMASK = 16'h7100;
localparam logic [15:0] FULL_PM_SIG = 16'h7180;
localparam logic [15:0] FULL_IMG_BASE = 16'h8000;
localparam logic [15:0] FULL_IMG_LEN = 16'h8004;
localparam logic [15:0] FULL_IMG_STATUS = 16'h800C;
localparam logic [15:0] FULL_IMG_CRC = 16'h8010;

// REFERENCE SETTINGS
localparam int FULL_ADC_LATENCY = 96;
localparam int FULL_CLK_WINDOW = 128;
localparam int FULL_CLK_LOCK = 1024;
localparam int FULL_ISO_ACK = 3;  // responder delay plus synchronizer
localparam int FULL_DOM_RST = 16;
localparam int FULL_NOMINAL = 'h800;
localparam int FULL_RAIL_HIGH = 'h8A4;  // 80 per mil above nominal
localparam int FULL_BUDGET = 2_500_000;
localparam real FULL_PLAN_NS[4] = '{1000.0 / 96.0, 1000.0 / 48.0, 5.0, 25.0};
localparam real FULL_NEVER_NS = 1.0e9;

mb_tlm_pkg::mb_tlm_post full_model;

// DOMAIN AND MEMORY HOOKS
// Generate scopes take no variable index, so each domain and memory watches
// these and acts on its own entry.
int          full_stuck_domain = -1;
int unsigned full_stuck_requests;
int          full_cell_memory = -1;
int          full_cell_address;
int          full_cell_bit;
bit          full_cell_value;
int unsigned full_cell_requests;

for (genvar d = 0; d < MB_NDOM; d++) begin : g_full_dom
  always @(full_stuck_requests) begin
    if (full_stuck_domain == d) g_dom[d].cut.inject_stuck(0, 3, 1'b1);
    else g_dom[d].cut.release_stuck();
  end
end

for (genvar m = 0; m < MB_NMEM; m++) begin : g_full_mem
  always @(full_cell_requests) begin
    g_mem[m].sram.clear_faults();
    if (full_cell_memory == m) g_mem[m].sram.stuck_at(full_cell_address, full_cell_bit, full_cell_value);
  end
end

longint unsigned full_release_cycle;
longint unsigned full_done_rise;
logic            full_done_seen;

always @(posedge rst_ret_n) full_release_cycle <= cycle;

always @(posedge clk) begin
  if (post_done === 1'b1 && full_done_seen !== 1'b1) full_done_rise <= cycle;
  full_done_seen <= post_done;
end

// CLOCK SOURCES
task automatic full_source(input int k, input real period_ns, input real lock_ns);
  mclk_command(k, MCLK_STOP);
  #1;
  mclk_command(k, MCLK_CONFIGURE, period_ns, 0.0, lock_ns);
  #1;
  mclk_command(k, MCLK_START);
  #1;
endtask

// full_clock_plan(dead_lock): every source at its reset-plan rate; with
// dead_lock set, clock 0 never locks
task automatic full_clock_plan(input bit dead_lock = 1'b0);
  for (int k = 0; k < MB_NCLK; k++) begin
    full_source(k, FULL_PLAN_NS[k], (k == 0 && dead_lock) ? FULL_NEVER_NS : 0.0);
    if (k >= 2) begin
      mclk_command(k, MCLK_LOCK, 1.0);
      #1;
    end
  end
endtask

// LOGIC PROGRAM FROM A MODEL CASE
int          full_lb_chain;
logic [15:0] full_lb_segment[4];
logic [25:0] full_lb_record [64];
logic [31:0] full_lb_seed   [16];
logic [63:0] full_lb_golden [16];
logic [63:0] full_lb_xmask  [16];

function automatic string full_lbist_case(input string kind);
  string dir;
  if (!$value$plusargs("LBIST_CASES=%s", dir)) dir = "dv/tests/cases/lbist";
  return (BUILD == 1) ? $sformatf("%s/%s_small_l%0d.txt", dir, kind, CHAIN_LEN) :
      $sformatf("%s/%s_l%0d.txt", dir, kind, CHAIN_LEN);
endfunction

task automatic full_lbist_read(input string path);
  int fd;
  string line;
  string key;
  int index;
  logic [63:0] value;
  int lines;
  fd = $fopen(path, "r");
  check(fd != 0, {"cannot open logic case ", path});
  if (fd == 0) return;
  lines = 0;
  while (!$feof(fd)) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(line, "%s %d %h", key, index, value) != 3) continue;
    lines++;
    case (key)
      "chain_len": full_lb_chain = int'(value);
      "segment": full_lb_segment[index] = value[15:0];
      "record": full_lb_record[index] = value[25:0];
      "seed": full_lb_seed[index] = value[31:0];
      "golden": full_lb_golden[index] = value;
      "xmask": full_lb_xmask[index] = value;
      default: ;
    endcase
  end
  $fclose(fd);
  check(lines > 64, {"logic case too short: ", path});
  check(full_lb_chain == CHAIN_LEN, $sformatf("%s is for %0d-flop chains, the testbench has %0d",
                                               path, full_lb_chain, CHAIN_LEN));
endtask

task automatic full_wr64(input logic [15:0] addr, input logic [63:0] value);
  wr(addr, value[31:0]);
  wr(addr + 16'd4, value[63:32]);
endtask

task automatic full_lbist_program();
  for (int d = 0; d < MB_NDOM; d++) wr(FULL_LB_CHAIN_LEN + 16'(4 * d), full_lb_chain - 1);
  for (int s = 0; s < 4; s++) wr(FULL_LB_SEG_DESC + 16'(4 * s), {16'd0, full_lb_segment[s]});
  for (int r = 0; r < 64; r++) wr(FULL_LB_RECORD + 16'(4 * r), {6'd0, full_lb_record[r]});
  for (int e = 0; e < 16; e++) wr(FULL_PM_SEED + 16'(4 * e), full_lb_seed[e]);
  for (int e = 0; e < 16; e++) full_wr64(FULL_PM_GOLDEN + 16'(8 * e), full_lb_golden[e]);
  for (int i = 0; i < 4 * MB_NDOM; i++) full_wr64(FULL_PM_XMASK + 16'(8 * i), full_lb_xmask[i]);
endtask

// full_lbist_records(segments, records, ends): the records of the POST
// segments (0 and 1 with the reset masks), in run order
task automatic full_lbist_records(input int segments, ref mb_tlm_pkg::post_record_t records[$],
                                  output int ends);
  records.delete();
  ends = 0;
  for (int s = 0; s < segments; s++) begin
    int start;
    int count;
    start = full_lb_segment[s][5:0];
    count = full_lb_segment[s][14:8];
    for (int r = start; r < start + count; r++) begin
      logic [25:0] word;
      word = full_lb_record[r];
      records.push_back('{int'(word[15:0]), int'(word[18:16]), int'(word[21:19]),
                          word[24] ? 2 : 1, word[25]});
    end
    ends++;
  end
endtask

task automatic full_logic_expect(input int stuck_domain = -1);
  mb_tlm_pkg::post_record_t records[$];
  mb_tlm_pkg::post_record_t first[$];
  int ends;
  int first_ends;
  full_lbist_records(2, records, ends);
  full_model.logic_pass(records, ends, CHAIN_LEN, FULL_ISO_ACK, FULL_DOM_RST);
  if (stuck_domain >= 0) begin
    full_lbist_records(1, first, first_ends);
    full_model.logic_misr(stuck_domain, first, CHAIN_LEN, FULL_ISO_ACK, FULL_DOM_RST,
                          full_model.logic_pair_cycles(records, ends, CHAIN_LEN, FULL_ISO_ACK,
                                                       FULL_DOM_RST));
  end
endtask

// BOOT IMAGE FROM THE ZLIB CASES
typedef struct {
  string       file;
  logic [31:0] base;
  logic [31:0] len;
  logic [31:0] crc;
  logic [31:0] trailer;
} full_image_t;

task automatic full_image(input string name, output full_image_t image);
  string dir;
  int fd;
  string line;
  string found;
  string verdict;
  if (!$value$plusargs("IMG_CASES=%s", dir)) dir = "dv/tests/cases/crc";
  image.file = "";
  fd = $fopen({dir, "/cases.txt"}, "r");
  check(fd != 0, {"cannot open ", dir, "/cases.txt"});
  if (fd == 0) return;
  while (!$feof(fd) && image.file == "") begin
    line = "";
    void'($fgets(line, fd));
    if ($sscanf(line, "%s %h %h %h %h %s", found, image.base, image.len, image.crc, image.trailer,
                verdict) == 6 && found == name)
      image.file = {dir, "/", name, ".hex"};
  end
  $fclose(fd);
  check(image.file != "", {"image case missing: ", name});
  if (image.file != "") ahb.load_hex(image.file);
endtask

// SET-UP AND CHECKS
full_image_t full_img;
int          full_waits;

// full_prepare(lbist_kind, image, waits, dead_lock): sources, image memory
// and model before the power-on reset
task automatic full_prepare(input string lbist_kind, input string image, input int waits = 0,
                            input bit dead_lock = 1'b0);
  realtime start_time;
  // The sources start at time 0 with the testbench's own rates, so wait for
  // that before setting the reset plan.
  clocks(2);
  start_time = $realtime;
  #0.001;
  check($realtime > start_time, "the clock plan needs a time precision of 1 ps (timescale 1ns/1ps)");
  clk_stopped = 1'b0;
  clk_mux_en  = 1'b1;
  full_clock_plan(dead_lock);
  full_image(image, full_img);
  full_waits = waits;
  ahb.set_waits(waits, waits);
  if (lbist_kind != "") full_lbist_read(full_lbist_case(lbist_kind));
  full_model = new(BUILD);
endtask

// full_program(lbist): the registers that differ from their reset values
task automatic full_program(input bit lbist = 1'b1);
  wr(FULL_IMG_BASE, full_img.base);
  wr(FULL_IMG_LEN, full_img.len);
  if (lbist) full_lbist_program();
endtask

// full_expect(quiet, monitoring, first_clk): every stage of a passing POST
task automatic full_expect(input bit quiet, input bit monitoring, input bit first_clk,
                           input int stuck_domain = -1);
  full_model.clear();
  full_model.sup_pass(MB_NRAIL, FULL_ADC_LATENCY, quiet, monitoring);
  if (first_clk) full_model.clk_first(FULL_CLK_WINDOW);
  else full_model.clk_again();
  full_model.mem_pass();
  full_logic_expect(stuck_domain);
  full_model.img_run(full_img.len / 4, full_waits, full_img.crc, full_img.trailer);
endtask

// full_done_at(from): cycle of the rise of post_done_o. A poller may have
// returned late, or the waiting task may have seen the rise first.
function automatic longint unsigned full_done_at(input longint unsigned from);
  return (full_done_rise >= from && full_done_rise <= post_done_cycle) ? full_done_rise :
      post_done_cycle;
endfunction

// full_wait(what, from, limit): the end of the POST, its length against the model
task automatic full_wait(input string what, input longint unsigned from, input int unsigned spread,
                         input int unsigned limit = 400_000);
  bit done;
  longint unsigned took;
  wait_post_done(limit, done);
  check(done, {what, ": POST did not finish"});
  if (!done) return;
  post_done_cycle = full_done_at(from);
  took = post_done_cycle - from;
  figure({what, "_post_cycles"}, took);
  check(took + 16 >= tlm.post_min && took <= tlm.post_max + spread + 16, $sformatf(
        "%s: POST took %0d cycles, model allows %0d to %0d", what, took, tlm.post_min,
        tlm.post_max + spread));
  clocks(8);
endtask

// full_stage_times(what, from, limit): polls RUN.CUR_STAGE until the POST
// ends and gives the cycle at which each stage had recorded
task automatic full_stage_times(input string what, input longint unsigned from,
                                input int unsigned limit);
  logic [31:0] data;
  int stage;
  longint unsigned start;
  start = cycle;
  stage = 0;
  while (post_done !== 1'b1 && cycle - start < limit) begin
    rd(REG_RUN, data);
    check(data[16] !== 1'b1 || int'(data[22:20]) >= stage, $sformatf(
          "%s: RUN.CUR_STAGE went back from %0d to %0d", what, stage, data[22:20]));
    while (data[16] === 1'b1 && stage < int'(data[22:20])) begin
      figure($sformatf("%s_stage%0d_recorded_cycles", what, stage), cycle - from);
      stage++;
    end
  end
endtask

// full_check(what, degraded): bank, faults and outputs against the model
task automatic full_check(input string what, input bit degraded = 1'b0);
  logic [31:0] data;
  tlm.print_bank(what);
  check_eq({what, ": post_done_o"}, post_done, 1'b1);
  check_eq({what, ": post_pass_o"}, post_pass, tlm.post_pass);
  check_eq({what, ": clk_degraded_o"}, clk_degraded, degraded);
  check_bank(what);
  check_flt(what);
  rd(SEQ_STATUS, data);
  check_eq({what, ": seq STATUS.STAGE"}, data[10:8], 5);
  check_eq({what, ": seq STATUS.RECORDED"}, data[20:16], 5'b11111);
  check_eq({what, ": seq STATUS.PASS"}, data[SEQ_ST_PASS], tlm.post_pass);
  check_eq({what, ": seq STATUS.DEGRADED"}, data[3], degraded);
  rd(REG_STATUS, data);
  check_eq({what, ": STATUS.POST_FAIL"}, data[ST_POST_FAIL], !tlm.post_pass);
  check_eq({what, ": STATUS.CLK_DEGRADED"}, data[19], degraded);
endtask

// full_signatures(what): each lane ends on the golden of its last POST segment
task automatic full_signatures(input string what);
  logic [31:0] low;
  logic [31:0] high;
  for (int d = 0; d < MB_NDOM; d++) begin
    rd(FULL_PM_SIG + 16'(8 * d), low);
    rd(FULL_PM_SIG + 16'(8 * d + 4), high);
    tb_checks++;
    if ({high, low} !== full_lb_golden[4 + d])
      fail($sformatf("%s: SIG[%0d] is %h, expected %h", what, d, {high, low},
                     full_lb_golden[4 + d]));
  end
endtask

task automatic full_image_regs(input string what);
  rd_check(FULL_IMG_CRC, full_img.crc, '1, {what, ": IMG_CRC"});
  rd_check(FULL_IMG_STATUS, {12'd0, 4'd0, (full_img.crc == full_img.trailer) ? MB_CODE_NONE :
                             MB_CODE_IMG_CRC, 3'd0, (full_img.crc == full_img.trailer) ?
                             MB_ST_PASS : MB_ST_FAIL, 2'b10}, 32'h000F_FF1F, {what, ": IMG_STATUS"});
endtask

// full_keyed(what): keyed POST with the model's engines
task automatic full_keyed(input string what, output int unsigned spread);
  post_start_key();
  spread = full_model.apply(tlm);
  tlm.post();
endtask

// wait_logic_running(limit): returns once the first domain of the logic stage is isolated
task automatic full_wait_logic(input int unsigned limit, output bit seen);
  int unsigned waited;
  waited = 0;
  while (iso_req[0] !== 1'b1 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  seen = (iso_req[0] === 1'b1);
endtask

// PASSING POST, STRAP THEN KEY
task automatic test_post_full_pass();
  int unsigned spread;
  longint unsigned from_release;

  full_prepare("short", "good00");
  power_on_reset(1'b1);
  post_en = 1'b0;

  // the boot software programs the later stages while SUP runs
  full_program();
  full_expect(1'b1, 1'b0, 1'b1);
  spread = full_model.apply(tlm);
  tlm.post();
  full_model.raise(tlm, 5'b11111);
  full_stage_times("strap", full_release_cycle, 400_000);
  full_wait("strap", full_release_cycle, spread);
  figure("strap_release_to_post_done_cycles", post_done_cycle - full_release_cycle);
  full_check("strap");
  check_eq("strap: err_n_o", err_n, 1'b1);
  check_eq("strap: fallback_req_o", fallback_req, 1'b0);
  full_signatures("strap");
  full_image_regs("strap");
  rd_check(FULL_MBI_FAIL_MAP, 32'h0, '1, "strap: MBIST FAIL_MAP");
  rd_check(FULL_MBI_LOG_STAT, 32'h0, 32'hFFFF_001F, "strap: MBIST LOG_STAT");

  // keyed POST: monitoring is suspended, every clock stays monitored
  full_expect(1'b0, 1'b1, 1'b0);
  full_keyed("keyed", spread);
  full_model.raise(tlm, 5'b11111);
  full_wait("keyed", post_start_cycle, spread);
  full_check("keyed");
  check_eq("keyed: err_n_o", err_n, 1'b1);
  check_eq("keyed: fallback_req_o", fallback_req, 1'b0);
  full_signatures("keyed");
  full_image_regs("keyed");
  rd_check(FULL_SUP_STATUS, 32'h0000_0002, 32'h0000_FF03, "keyed: monitoring resumes, no rail out");
endtask

// RAIL OUT OF ITS WINDOW: SUP FAILS, EVERY LATER STAGE ABORTED
task automatic test_post_full_rail();
  int unsigned spread;
  int rail;

  rail = MB_NRAIL / 2;
  full_prepare("short", "good00");
  power_on_reset();
  full_program();
  adc.set_rail(rail, FULL_RAIL_HIGH, 0);
  clocks(300);

  full_model.clear();
  full_model.sup_fail(rail, rail, MB_CODE_SUP_HIGH, FULL_ADC_LATENCY);
  post_start_key();
  spread = full_model.apply(tlm);
  tlm.post(MB_STG_CLK, MB_CODE_ABORT_SUPPLY);
  full_model.raise(tlm, 5'b00001);
  full_wait("rail", post_start_cycle, spread, 40_000);
  full_check("rail");
  check_eq("rail: err_n_o", err_n, 1'b0);
  rd_check(FULL_SUP_STATUS, 32'(1) << (8 + rail), 32'h0000_FF01, "rail: SUP_STATUS.OUT");
  rd_check(FLT_CAUSE, 32'(1) << MB_SRC_SUP, 32'(1) << MB_SRC_SUP, "rail: supply cause held");
  rd_check(FULL_IMG_STATUS, 32'h0, 32'h0000_0003, "rail: IMG never started");
endtask

// CLOCK 0 NEVER LOCKS: CLK DEGRADED, THE REST RUNS ON THE OSCILLATOR
task automatic test_post_full_clock();
  int unsigned spread;
  logic [31:0] data;
  realtime edge_time;

  full_prepare("short", "good00", 0, 1'b1);
  power_on_reset();
  full_program();
  clocks(300);

  full_expect(1'b0, 1'b0, 1'b1);
  full_model.clk_lock_timeout(0, FULL_CLK_LOCK, FULL_CLK_WINDOW);
  full_keyed("clock", spread);
  full_model.raise(tlm, 5'b11111);
  full_wait("clock", post_start_cycle, spread);
  full_check("clock", 1'b1);
  check_eq("clock: fallback_req_o", fallback_req, 1'b1);
  check_eq("clock: err_n_o", err_n, 1'b0);
  @(posedge clk);
  edge_time = $realtime;
  @(posedge clk);
  check($realtime - edge_time > 60.0 && $realtime - edge_time < 65.0, $sformatf(
        "clock: clk period %0.3f ns, expected the oscillator's 62.5 ns", $realtime - edge_time));
  rd(FULL_CLK_STATUS, data);
  check_eq("clock: CLK STATUS.FALLBACK", data[2], 1'b1);
  check_eq("clock: CLK STATUS.FATAL", data[3], 1'b1);
  check_eq("clock: CLK STATUS.FAILED", data[12], 1'b1);
  full_signatures("clock");
endtask

// STUCK-AT CELL: MEM FAILS WITH ITS LOG, LOGIC SKIPPED
task automatic test_post_full_mem();
  int unsigned spread;
  int memory;
  logic [31:0] data;

  memory = (MB_NMEM > 4) ? 6 : 2;
  full_prepare("short", "good00");
  power_on_reset();
  full_program();
  full_cell_memory  = memory;
  full_cell_address = 'h155;
  full_cell_bit     = 41;
  full_cell_value   = 1'b1;
  full_cell_requests++;
  clocks(300);

  // the stage's own failure, so repair is off
  wr(16'hA000, 32'h0);
  full_model.repair_en = 1'b0;
  full_expect(1'b0, 1'b0, 1'b1);
  full_model.mem_stuck(memory, 'h155, 41, 1'b1);
  full_keyed("mem", spread);
  full_model.raise(tlm, 5'b11111);
  full_wait("mem", post_start_cycle, spread);
  full_check("mem");
  check_eq("mem: err_n_o", err_n, 1'b0);
  rd_check(FULL_MBI_RESULT, {9'd0, MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_FAIL, 8'(memory)}, '1,
           "mem: MBIST RESULT");
  rd_check(FULL_MBI_FAIL_MAP, 32'(1) << memory, '1, "mem: MBIST FAIL_MAP");
  rd(FULL_MBI_LOG_STAT, data);
  check_eq("mem: LOG_STAT.COUNT", data[4:0], full_model.log.size());
  foreach (full_model.log[i]) begin
    rd_check(FULL_MBI_LOG_INFO + 16'(16 * i), full_model.log_info(i), 32'hF777_0FFF, $sformatf(
             "mem: LOG_INFO[%0d]", i));
    rd_check(FULL_MBI_LOG_INFO + 16'(16 * i + 4), full_model.log[i].bits[31:0], '1, $sformatf(
             "mem: LOG_BITS0[%0d]", i));
    rd_check(FULL_MBI_LOG_INFO + 16'(16 * i + 8), full_model.log[i].bits[63:32], '1, $sformatf(
             "mem: LOG_BITS1[%0d]", i));
  end
  full_cell_memory = -1;
  full_cell_requests++;
endtask

// STUCK-AT IN THE CIRCUIT UNDER TEST: LOGIC FAILS ON ITS SIGNATURE
task automatic test_post_full_logic();
  int unsigned spread;
  int domain;

  domain = (MB_NDOM > 2) ? 2 : 0;
  full_prepare("short", "good00");
  power_on_reset();
  full_program();
  full_stuck_domain = domain;
  full_stuck_requests++;
  clocks(300);

  full_expect(1'b0, 1'b0, 1'b1, domain);
  full_keyed("logic", spread);
  full_model.raise(tlm, 5'b11111);
  full_wait("logic", post_start_cycle, spread);
  full_check("logic");
  check_eq("logic: err_n_o", err_n, 1'b0);
  rd_check(FULL_LB_RESULT, {9'd0, MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_MISR, 8'(domain)}, '1,
           "logic: LBIST RESULT");
  rd_check(FULL_LB_STATUS, {8'd0, 8'(domain), MB_CODE_LB_MISR, 2'(domain), 2'd0, 4'b0011}, '1,
           "logic: LBIST STATUS");
  full_stuck_domain = -1;
  full_stuck_requests++;
endtask

// CORRUPT IMAGE: IMG FAILS, RECORDED LAST FROM THE PENDING SLOT
task automatic test_post_full_image();
  int unsigned spread;

  full_prepare("short", "bad00");
  power_on_reset();
  full_program();
  clocks(300);

  full_expect(1'b0, 1'b0, 1'b1);
  full_keyed("image", spread);
  full_model.raise(tlm, 5'b11111);
  full_wait("image", post_start_cycle, spread);
  full_check("image");
  check_eq("image: err_n_o", err_n, 1'b0);
  full_image_regs("image");
  full_signatures("image");
  rd_check(REG_PEND, {1'b0, 7'd0, 8'd0, MB_CODE_IMG_CRC, MB_UNIT_CRC, 1'b0, MB_ST_FAIL}, '1,
           "image: PEND keeps its fields once written");
endtask

// DR3: CRC MISMATCH, THEN A SUPPLY FAILURE WHILE LOGIC RUNS
task automatic test_post_full_dr3_supply();
  bit seen;
  bit done;
  longint unsigned fail_cycle;
  logic [31:0] data;

  full_prepare("reset", "bad00");
  power_on_reset();
  full_program();
  clocks(300);

  full_expect(1'b0, 1'b0, 1'b1);
  void'(full_model.apply(tlm));
  post_start_key();
  full_wait_logic(300_000, seen);
  check(seen, "dr3_supply: the logic stage never isolated a domain");
  rd(REG_PEND, data);
  check_eq("dr3_supply: IMG waits in the pending slot", data[31], 1'b1);
  rd_check(REG_STAGE0 + 16'(4 * MB_STG_IMG), 32'h0, '1, "dr3_supply: IMG not yet recorded");

  // rail 1 leaves its window while LOGIC runs
  clocks(1000);
  adc.set_rail(1, FULL_RAIL_HIGH, 0);
  fail_cycle = cycle;
  wait_post_done(4 * 16 * MB_NRAIL * (FULL_ADC_LATENCY + 2), done);
  check(done, "dr3_supply: POST did not end after the supply failure");
  figure("dr3_supply_rail_to_post_done_cycles", post_done_cycle - fail_cycle);
  clocks(8);

  tlm.post(MB_STG_LOGIC, MB_CODE_ABORT_SUPPLY, 1'b1);
  full_model.raise(tlm, 5'b10111);
  tlm.flt_event(MB_SRC_SUP, MB_CODE_SUP_HIGH, 8'd1);
  full_check("dr3_supply");
  check_eq("dr3_supply: err_n_o", err_n, 1'b0);
  check(iso_req === '0 && clamp === '0 && dom_rst_n === '1, "dr3_supply: a domain left isolated");
endtask

// DR3: CRC MISMATCH, THEN A WARM RESET WHILE LOGIC RUNS
task automatic test_post_full_dr3_warm();
  bit seen;
  bit done;
  logic [31:0] data;
  logic [31:0] recovered[MB_NUM_STAGES];

  full_prepare("reset", "bad00");
  power_on_reset();
  full_program();
  clocks(300);

  full_expect(1'b0, 1'b0, 1'b1);
  void'(full_model.apply(tlm));
  post_start_key();
  full_wait_logic(300_000, seen);
  check(seen, "dr3_warm: the logic stage never isolated a domain");
  clocks(2000);

  // the model up to the reset: IMG failed and waits, LOGIC is running
  tlm.post();
  full_model.raise(tlm, 5'b10111);
  tlm.interrupt(MB_STG_LOGIC, 1'b1);
  check_flt("dr3_warm before the reset");

  // the strap is high, so a POST follows the recovery at once
  post_en = 1'b1;
  warm_reset(6, 12);
  post_en = 1'b0;
  foreach (recovered[s]) recovered[s] = tlm.stage_rec[s];
  check_eq("dr3_warm: err_n_o kept through the warm reset", err_n, 1'b0);
  rd_check(REG_ABORT, tlm.abort, '1, "dr3_warm: ABORT after the recovery");
  rd_check(REG_FIRST, tlm.first, '1, "dr3_warm: FIRST unchanged by the recovery");
  rd_check(REG_RUN, {9'd0, 3'(MB_STG_SUP), 3'd0, 1'b1, 16'(tlm.run_number + 1)}, '1,
           "dr3_warm: strap POST running");
  rd_check(REG_PREV_RUN, tlm.run_number, 32'h0000_FFFF, "dr3_warm: PREV_RUN");
  foreach (recovered[s])
    rd_check(REG_PREV_STAGE0 + 16'(4 * s), recovered[s], '1, $sformatf(
             "dr3_warm: PREV_STAGE%0d holds the recovered record", s));
  rd_check(REG_PREV_STAGE0 + 16'(4 * MB_STG_IMG), {8'd0, 8'd0, MB_CODE_IMG_CRC, MB_UNIT_CRC, 1'b0,
                                                   MB_ST_FAIL}, '1, "dr3_warm: IMG FAIL recovered");
  rd_check(REG_PREV_STAGE0 + 16'(4 * MB_STG_LOGIC), {8'd0, 8'd0, MB_CODE_ABORT_RESET, MB_UNIT_SEQ,
                                                     1'b0, MB_ST_ABORTED}, '1,
           "dr3_warm: LOGIC ABORTED by the reset");

  // stop the strap POST in SUP and compare the whole bank
  run_key(MB_TGT_POST, KEY_STOP);
  tlm.post(MB_STG_SUP, MB_CODE_ABORT_KEY);
  wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 400, done);
  check(done, "dr3_warm: strap POST did not stop");
  clocks(8);
  tlm.print_bank("dr3_warm");
  check_bank("dr3_warm after the strap POST");
  check_flt("dr3_warm after the strap POST");
  clocks(64);
  check(iso_req === '0 && clamp === '0 && dom_rst_n === '1, "dr3_warm: a domain left isolated");
endtask

// POWER-ON BUDGET IN THE REFERENCE CONFIGURATION
task automatic test_post_budget();
  int unsigned spread;
  longint unsigned took;
  logic [31:0] data;
  bit done;

  check(BUILD == 0 && CHAIN_LEN == 200, "the budget run needs the large build on 200-flop chains");
  full_prepare("reset", "ref1m", 1);
  check(full_img.len == 32'h0010_0000, "the budget image must be 1 MiB");
  power_on_reset(1'b1);
  post_en = 1'b0;

  // reset contents for the logic program; only the image is programmed
  full_program(1'b0);
  full_expect(1'b1, 1'b0, 1'b1);
  spread = full_model.apply(tlm);
  tlm.post();
  full_model.raise(tlm, 5'b11111);
  figure("budget_model_low_cycles", tlm.post_min);
  figure("budget_model_high_cycles", tlm.post_max + spread);
  for (int s = 0; s < MB_NUM_STAGES; s++)
    figure($sformatf("budget_model_stage%0d_cycles", s), full_model.low[s]);
  full_stage_times("budget", full_release_cycle, FULL_BUDGET + 200_000);
  wait_post_done(FULL_BUDGET + 200_000, done);
  check(done, "budget: POST did not finish");
  post_done_cycle = full_done_at(full_release_cycle);
  took = post_done_cycle - full_release_cycle;
  figure("budget_release_to_post_done_cycles", took);
  check(took < FULL_BUDGET, $sformatf("budget: POST took %0d cycles, target %0d", took, FULL_BUDGET));
  clocks(8);
  full_check("budget");
  check_eq("budget: err_n_o", err_n, 1'b1);
  full_image_regs("budget");
  rd(FULL_LB_RESULT, data);
  check_eq("budget: LBIST RESULT", data, {9'd0, MB_ST_PASS, MB_UNIT_LBIST, 16'd0});
endtask
