// LOGIC SELF-TEST REGISTERS
localparam logic [15:0] LBT_STATUS = 16'h6000;
localparam logic [15:0] LBT_SEG_MASK = 16'h6004;
localparam logic [15:0] LBT_RUN_CFG = 16'h6008;
localparam logic [15:0] LBT_TIMEOUT = 16'h600C;
localparam logic [15:0] LBT_ISO_TIMEOUT = 16'h6010;
localparam logic [15:0] LBT_DOM_RST = 16'h6014;
localparam logic [15:0] LBT_RESULT = 16'h6018;
localparam logic [15:0] LBT_CHAIN_LEN = 16'h6020;
localparam logic [15:0] LBT_SEG_DESC = 16'h6030;
localparam logic [15:0] LBT_LANE = 16'h6040;
localparam logic [15:0] LBT_RECORD = 16'h6100;
localparam logic [15:0] LBT_SEED = 16'h7000;
localparam logic [15:0] LBT_GOLDEN = 16'h7080;
localparam logic [15:0] LBT_XMASK = 16'h7100;
localparam logic [15:0] LBT_SIG = 16'h7180;

localparam logic [15:0] LBT_RTS_ITEM_EN = 16'h9004;
localparam logic [15:0] LBT_RTS_LAST = 16'h9014;
localparam logic [15:0] LBT_RTS_PREEMPTS = 16'h901C;
localparam logic [15:0] LBT_RTS_COVERED = 16'h9020;
localparam logic [15:0] LBT_RTS_DOM_STATE = 16'h9040;

// STATUS BITS, WINDOW 6 AND WINDOW 0
localparam int LBT_ST_DONE = 0;
localparam int LBT_ST_FAIL = 1;
localparam int LBT_ST_TIMEOUT = 2;
localparam int LBT_ST_BUSY = 3;
localparam int LBT_ST_CHK_DONE = 4;
localparam int LBT_ST_CHK_FAIL = 5;

// RUN TIMING AND MODES
localparam int LBT_LATE_ACK = 12;  // responder delay from a request to its late acknowledge
localparam int LBT_LATE_OFFSETS = 24;  // stop offsets from the request, past the acknowledge
localparam int LBT_LOGIC_BUDGET = 1_710_000;  // two pairs on 200-flop chains
localparam int LBT_KEY_TO_ENGINE = 2;  // mb_reg pulse, then the arbiter's registered decision
localparam logic [5:0] LBT_CONTINUE = 6'b000001;
localparam logic [5:0] LBT_PRELOAD = 6'b000010;
localparam logic [5:0] LBT_DIAG = 6'b000100;
localparam logic [5:0] LBT_FAULT = 6'b001000;

mb_tlm_pkg::mb_tlm_lbist lbt;
bit lbt_timeline;  // check the gaps between shift phases against the timeline

// SCAN PORT MONITOR
// Per domain: shift and capture cycles, the idle cycles around every capture and
// the cycles of the isolation and exit events, all since lbt_mon_clear.
int unsigned     lbt_shift      [MB_NDOM];
int unsigned     lbt_capture    [MB_NDOM];
mb_tlm_pkg::lb_pattern_t lbt_patterns[MB_NDOM][$];
longint          lbt_first_shift[MB_NDOM];
longint          lbt_last_shift [MB_NDOM];
longint          lbt_iso_rise   [MB_NDOM];
longint          lbt_iso_fall   [MB_NDOM];
longint          lbt_ack_rise   [MB_NDOM];
longint          lbt_clamp_rise [MB_NDOM];
longint          lbt_clamp_fall [MB_NDOM];
longint          lbt_se_rise    [MB_NDOM];
longint          lbt_se_first   [MB_NDOM];
longint          lbt_rst_fall   [MB_NDOM];
longint          lbt_rst_rise   [MB_NDOM];
longint          lbt_tm_fall    [MB_NDOM];
int unsigned     lbt_rst_cycles [MB_NDOM];
int unsigned     lbt_rst_pulses [MB_NDOM];
int unsigned     lbt_rst_unclamped[MB_NDOM];  // domain reset cycles with the clamps low
longint          lbt_se_fall_at [MB_NDOM];
longint          lbt_cap_first  [MB_NDOM];
longint          lbt_cap_last   [MB_NDOM];
int              lbt_cap_pulses [MB_NDOM];
logic            lbt_prev_se    [MB_NDOM];
logic            lbt_prev_iso   [MB_NDOM];
logic            lbt_prev_ack   [MB_NDOM];
logic            lbt_prev_clamp [MB_NDOM];
logic            lbt_prev_rst   [MB_NDOM];
logic            lbt_prev_tm    [MB_NDOM];
logic            lbt_prev_shifting[MB_NDOM];
bit              lbt_trace = $test$plusargs("LBT_TRACE");

task automatic lbt_mon_clear();
  for (int d = 0; d < MB_NDOM; d++) begin
    lbt_shift[d] = 0;
    lbt_capture[d] = 0;
    lbt_patterns[d].delete();
    lbt_first_shift[d] = -1;
    lbt_last_shift[d] = -1;
    lbt_iso_rise[d] = -1;
    lbt_iso_fall[d] = -1;
    lbt_ack_rise[d] = -1;
    lbt_clamp_rise[d] = -1;
    lbt_clamp_fall[d] = -1;
    lbt_se_rise[d] = -1;
    lbt_se_first[d] = -1;
    lbt_rst_fall[d] = -1;
    lbt_rst_rise[d] = -1;
    lbt_tm_fall[d] = -1;
    lbt_rst_cycles[d] = 0;
    lbt_rst_pulses[d] = 0;
    lbt_rst_unclamped[d] = 0;
    lbt_cap_first[d] = -1;
  end
endtask

always @(posedge clk) begin
  if (rst_ret_n === 1'b1) begin
    for (int d = 0; d < MB_NDOM; d++) begin
      logic shifting;
      logic capturing;
      shifting  = scan_en[d] === 1'b1 && cg_en[2*d+:2] !== 2'b00;
      capturing = scan_en[d] === 1'b0 && cg_en[2*d+:2] === 2'b11;
      if (lbt_trace && shifting != lbt_prev_shifting[d])
        $display("lbt: [%0d] domain %0d shift %s", cycle, d, shifting ? "starts" : "ends");
      lbt_prev_shifting[d] = shifting;
      if (shifting) begin
        lbt_shift[d]++;
        if (lbt_first_shift[d] < 0) lbt_first_shift[d] = cycle;
        lbt_last_shift[d] = cycle;
      end
      if (lbt_prev_se[d] === 1'b1 && scan_en[d] === 1'b0) begin
        lbt_se_fall_at[d] = cycle;
        lbt_cap_first[d]  = -1;
        lbt_cap_pulses[d] = 0;
      end
      if (capturing) begin
        lbt_capture[d]++;
        if (lbt_cap_first[d] < 0) lbt_cap_first[d] = cycle;
        lbt_cap_last[d] = cycle;
        lbt_cap_pulses[d]++;
      end
      if (lbt_prev_se[d] === 1'b0 && scan_en[d] === 1'b1) begin
        if (lbt_cap_first[d] >= 0) begin
          lbt_patterns[d].push_back('{int'(lbt_cap_first[d] - lbt_se_fall_at[d] - 1),
                                      int'(cycle - lbt_cap_last[d] - 1), lbt_cap_pulses[d]});
        end
        lbt_cap_first[d] = -1;
        lbt_se_rise[d] = cycle;
        if (lbt_se_first[d] < 0) lbt_se_first[d] = cycle;
      end
      if (lbt_prev_iso[d] !== 1'b1 && iso_req[d] === 1'b1) lbt_iso_rise[d] = cycle;
      if (lbt_prev_iso[d] === 1'b1 && iso_req[d] === 1'b0) lbt_iso_fall[d] = cycle;
      if (lbt_prev_ack[d] !== 1'b1 && iso_ack[d] === 1'b1) lbt_ack_rise[d] = cycle;
      if (lbt_prev_clamp[d] !== 1'b1 && clamp[d] === 1'b1) lbt_clamp_rise[d] = cycle;
      if (lbt_prev_clamp[d] === 1'b1 && clamp[d] === 1'b0) lbt_clamp_fall[d] = cycle;
      if (lbt_prev_rst[d] === 1'b1 && dom_rst_n[d] === 1'b0) begin
        lbt_rst_fall[d] = cycle;
        lbt_rst_cycles[d] = 0;
        lbt_rst_pulses[d]++;
      end
      if (dom_rst_n[d] === 1'b0) lbt_rst_cycles[d]++;
      if (dom_rst_n[d] === 1'b0 && clamp[d] !== 1'b1) lbt_rst_unclamped[d]++;
      if (lbt_prev_rst[d] === 1'b0 && dom_rst_n[d] === 1'b1) lbt_rst_rise[d] = cycle;
      if (lbt_prev_tm[d] === 1'b1 && test_mode[d] === 1'b0) lbt_tm_fall[d] = cycle;
      if (lbt_trace && (iso_req[d] !== lbt_prev_iso[d] || iso_ack[d] !== lbt_prev_ack[d] ||
                        clamp[d] !== lbt_prev_clamp[d] || dom_rst_n[d] !== lbt_prev_rst[d] ||
                        test_mode[d] !== lbt_prev_tm[d]))
        $display("lbt: [%0d] domain %0d iso_req %b iso_ack %b clamp %b dom_rst_n %b test_mode %b",
                 cycle, d, iso_req[d], iso_ack[d], clamp[d], dom_rst_n[d], test_mode[d]);
      lbt_prev_se[d]    = scan_en[d];
      lbt_prev_iso[d]   = iso_req[d];
      lbt_prev_ack[d]   = iso_ack[d];
      lbt_prev_clamp[d] = clamp[d];
      lbt_prev_rst[d]   = dom_rst_n[d];
      lbt_prev_tm[d]    = test_mode[d];
    end
  end
end

// DOMAIN HOOKS
// Generate scopes cannot take a variable index, so the tests drive these
// arrays and each domain acts on its own entries.
bit lbt_stuck_on    [MB_NDOM];
bit lbt_ack_never   [MB_NDOM];
bit lbt_ack_force   [MB_NDOM];
bit lbt_reset_excuse[MB_NDOM];

for (genvar d = 0; d < MB_NDOM; d++) begin : g_lbt_dom
  // prod_lo_d[3] stuck at 1, the fault of the model's case file
  always @(lbt_stuck_on[d]) begin
    if (lbt_stuck_on[d]) g_dom[d].cut.inject_stuck(0, 3, 1'b1);
    else g_dom[d].cut.release_stuck();
  end
  always @(lbt_ack_never[d]) g_dom[d].iso.set_never_ack(lbt_ack_never[d]);

  always @(lbt_ack_force[d]) g_dom[d].iso.set_forced(lbt_ack_force[d]);

  // The responder counts every release without a domain reset as a violation,
  // but a request withdrawn before its acknowledge owes no reset.
  always @(lbt_reset_excuse[d]) g_dom[d].iso.set_reset_excused(lbt_reset_excuse[d]);
end

// CASES AND PROGRAMMING
function automatic string lbt_case_path(input string name);
  string dir;
  if (!$value$plusargs("LBIST_CASES=%s", dir)) dir = "dv/tests/cases/lbist";
  return {dir, "/", name, ".txt"};
endfunction

// lbt_case_name(kind): the case of this build and chain length
function automatic string lbt_case_name(input string kind);
  return (BUILD == 1) ? $sformatf("%s_small_l%0d", kind, CHAIN_LEN) :
      $sformatf("%s_l%0d", kind, CHAIN_LEN);
endfunction

task automatic lbt_load(input string name, input mb_tlm_pkg::mb_tlm_lbist model = null,
                        input bit plain = 1'b0);
  string error;
  bit loaded;
  if (model == null) model = lbt;
  loaded = model.load_case(lbt_case_path(name), error);
  check(loaded, $sformatf("case %s: %s", name, error));
  if (!plain)
    check(model.chain_len[0] == CHAIN_LEN, $sformatf(
          "case %s is for %0d-flop chains, the testbench has %0d", name, model.chain_len[0], CHAIN_LEN));
endtask

task automatic lbt_wr64(input logic [15:0] addr, input logic [63:0] value);
  wr(addr, value[31:0]);
  wr(addr + 16'd4, value[63:32]);
endtask

task automatic lbt_program_run();
  wr(LBT_SEG_MASK, {20'd0, lbt.mask_sw, lbt.mask_service, lbt.mask_post});
  wr(LBT_RUN_CFG, {18'd0, 2'(lbt.preload), 8'(lbt.intervals), lbt.domains});
  wr(LBT_TIMEOUT, lbt.timeout);
  wr(LBT_ISO_TIMEOUT, lbt.iso_timeout);
  wr(LBT_DOM_RST, lbt.dom_rst - 1);
  for (int d = 0; d < MB_NDOM; d++) wr(LBT_CHAIN_LEN + 16'(4 * d), lbt.chain_len[d] - 1);
endtask

task automatic lbt_program_golden();
  for (int e = 0; e < 16; e++) lbt_wr64(LBT_GOLDEN + 16'(8 * e), lbt.golden[e]);
endtask

task automatic lbt_program();
  lbt_program_run();
  for (int s = 0; s < 4; s++)
    wr(LBT_SEG_DESC + 16'(4 * s), {17'd0, 7'(lbt.seg_count[s]), 2'd0, 6'(lbt.seg_start[s])});
  for (int r = 0; r < mb_tlm_pkg::LB_NREC; r++) wr(LBT_RECORD + 16'(4 * r), {6'd0, lbt.rec[r]});
  for (int e = 0; e < 16; e++) wr(LBT_SEED + 16'(4 * e), lbt.seed[e]);
  lbt_program_golden();
  for (int i = 0; i < 4 * MB_NDOM; i++) lbt_wr64(LBT_XMASK + 16'(8 * i), lbt.xmask[i]);
endtask

// A fresh power-on reset with the case programmed
task automatic lbt_setup(input string name, input bit plain = 1'b0);
  power_on_reset();
  if (lbt == null) lbt = new(BUILD);
  lbt.power_on_reset();
  lbt_load(name, lbt, plain);
  lbt_program();
endtask

// SOFTWARE RUNS
task automatic lbt_wait_status(input int bit_index, input int unsigned limit, output bit seen);
  logic [31:0] data;
  longint unsigned start;
  start = cycle;
  seen  = 1'b0;
  while (cycle - start < limit) begin
    rd(REG_STATUS, data);
    if (data[bit_index] === 1'b1) begin
      seen = 1'b1;
      return;
    end
  end
endtask

longint unsigned lbt_key_cycle;

task automatic lbt_sw_start(input logic [5:0] mode);
  lbt_mon_clear();
  lbt.run(MB_OWN_SW, mode);
  run_key(MB_TGT_LBIST, MB_KEY_START, mode);
  lbt_key_cycle = cycle;
endtask

task automatic lbt_check_result(input string what);
  logic [31:0] data;
  logic [ 2:0] status;
  status = lbt.result[22:20];
  rd(LBT_RESULT, data);
  tb_checks++;
  if (data !== {9'd0, lbt.result})
    fail($sformatf("%s: RESULT is %s, expected %s", what, mb_tlm_pkg::record_text(
         {8'h00, data[7:0], data[15:8], data[19:16], 1'b0, data[22:20]}),
         mb_tlm_pkg::record_text({8'h00, lbt.result[7:0], lbt.result[15:8], lbt.result[19:16], 1'b0,
                                  status})));
  rd(LBT_STATUS, data);
  check_eq({what, ": STATUS.DONE"}, data[LBT_ST_DONE], 1'b1);
  check_eq({what, ": STATUS.FAIL"}, data[LBT_ST_FAIL], status == MB_ST_FAIL);
  check_eq({what, ": STATUS.TIMEOUT"}, data[LBT_ST_TIMEOUT], lbt.result[15:8] == MB_CODE_LB_TIMEOUT);
  check_eq({what, ": STATUS.BUSY"}, data[LBT_ST_BUSY], 1'b0);
  check_eq({what, ": STATUS.CODE"}, data[15:8], lbt.result[15:8]);
  check_eq({what, ": STATUS.ITEM"}, data[23:16], lbt.result[7:0]);
  if (lbt.result[15:8] == MB_CODE_LB_MISR && lbt.result[7:4] == 0)
    check_eq({what, ": STATUS.FAIL_DOM"}, data[7:6], lbt.result[1:0]);
endtask

task automatic lbt_check_signatures(input string what, input int doms[$]);
  logic [31:0] low;
  logic [31:0] high;
  foreach (doms[i]) begin
    rd(LBT_SIG + 16'(8 * doms[i]), low);
    rd(LBT_SIG + 16'(8 * doms[i] + 4), high);
    tb_checks++;
    if ({high, low} !== lbt.lane_misr[doms[i]])
      fail($sformatf("%s: SIG[%0d] is %h, model %h", what, doms[i], {high, low},
                     lbt.lane_misr[doms[i]]));
  end
endtask

task automatic lbt_check_lanes(input string what, input int doms[$],
                               input logic [31:0] mask = 32'h3FF);
  foreach (doms[i]) rd_check(LBT_LANE + 16'(4 * doms[i]), lbt.lane_word(doms[i]), mask,
                             $sformatf("%s: LANE%0d", what, doms[i]));
endtask

// Port activity of the run against the model, and the exit path
task automatic lbt_check_ports(input string what, input int doms[$]);
  longint first;
  longint last;
  first = -1;
  last  = -1;
  foreach (doms[i]) begin
    int d;
    d = doms[i];
    check_eq($sformatf("%s: domain %0d shift cycles", what, d), lbt_shift[d], lbt.shift_cycles[d]);
    check_eq($sformatf("%s: domain %0d capture cycles", what, d), lbt_capture[d],
             lbt.capture_cycles[d]);
    check_eq($sformatf("%s: domain %0d patterns", what, d), lbt_patterns[d].size(),
             lbt.patterns[d].size());
    for (int p = 0; p < lbt_patterns[d].size() && p < lbt.patterns[d].size(); p++) begin
      if (lbt_patterns[d][p].pre != lbt.patterns[d][p].pre ||
          lbt_patterns[d][p].post != lbt.patterns[d][p].post ||
          lbt_patterns[d][p].pulses != lbt.patterns[d][p].pulses) begin
        fail($sformatf("%s: domain %0d pattern %0d has pre %0d post %0d pulses %0d, expected %0d %0d %0d",
                       what, d, p, lbt_patterns[d][p].pre, lbt_patterns[d][p].post,
                       lbt_patterns[d][p].pulses, lbt.patterns[d][p].pre, lbt.patterns[d][p].post,
                       lbt.patterns[d][p].pulses));
        break;
      end
    end
    if (first < 0 || lbt_first_shift[d] < first) first = lbt_first_shift[d];
    if (lbt_last_shift[d] > last) last = lbt_last_shift[d];
    check(lbt_clamp_rise[d] - lbt_ack_rise[d] == mb_tlm_pkg::LB_ACK_TO_CLAMP, $sformatf(
          "%s: domain %0d clamp %0d cycles after the acknowledge", what, d,
          lbt_clamp_rise[d] - lbt_ack_rise[d]));
    lbt_check_exit(what, d);
  end
  if (lbt_timeline && doms.size() != 0) begin
    longint clamped;
    int d0;
    d0 = doms[0];
    clamped = -1;
    foreach (doms[i]) if (lbt_clamp_rise[doms[i]] > clamped) clamped = lbt_clamp_rise[doms[i]];
    check_eq({what, ": last clamp to scan_en_o rise"}, 32'(lbt_se_first[d0] - clamped),
             mb_tlm_pkg::LB_CLAMP_TO_SCAN_EN);
    check_eq({what, ": scan_en_o rise to the first load shift"}, 32'(first - lbt_se_first[d0]),
             mb_tlm_pkg::lb_first_shift(BUILD));
  end
  if (lbt_timeline && lbt.span_known && first >= 0) begin
    figure({what, "_shift_span_cycles"}, last - first + 1);
    check_eq({what, ": first to last shift cycle"}, 32'(last - first + 1), lbt.span);
  end
endtask

// lbt_check_exit(what, d): scan off before the domain reset, then release in order
task automatic lbt_check_exit(input string what, input int d);
  check(lbt_rst_fall[d] >= 0 && lbt_rst_rise[d] > lbt_rst_fall[d], $sformatf(
        "%s: domain %0d had no domain reset at exit", what, d));
  check_eq($sformatf("%s: domain %0d reset cycles", what, d), lbt_rst_cycles[d], lbt.dom_rst);
  check(lbt_last_shift[d] < lbt_rst_fall[d], $sformatf(
        "%s: domain %0d shifted into its exit reset", what, d));
  check(scan_en[d] === 1'b0 && cg_en[2*d+:2] === 2'b00 && clamp[d] === 1'b0 &&
        iso_req[d] === 1'b0 && test_mode[d] === 1'b0, $sformatf(
        "%s: domain %0d not released after the run", what, d));
  check_eq($sformatf("%s: domain %0d test_mode falls with the reset", what, d),
           32'(lbt_tm_fall[d] - lbt_rst_rise[d]), 0);
  check_eq($sformatf("%s: domain %0d clamp after the reset", what, d),
           32'(lbt_clamp_fall[d] - lbt_rst_rise[d]), mb_tlm_pkg::LB_EXIT_CLAMP);
  check_eq($sformatf("%s: domain %0d iso_req after the reset", what, d),
           32'(lbt_iso_fall[d] - lbt_rst_rise[d]), mb_tlm_pkg::LB_EXIT_ISO_REQ);
endtask

// Faults, status bits and W1C after a software run
task automatic lbt_check_events(input string what);
  logic [31:0] data;
  if (lbt.source >= 0) tlm.flt_event(lbt.source, lbt.result[15:8], lbt.result[7:0]);
  check_flt(what);
  rd(REG_STATUS, data);
  check_eq({what, ": SW_DONE"}, data[ST_SW_DONE], 1'b1);
  check_eq({what, ": SW_FAIL"}, data[ST_SW_FAIL], lbt.result[22:20] != MB_ST_PASS);
  wr(REG_STATUS, 32'h0000_000C);
  wr(LBT_STATUS, 32'h0000_00F6);
endtask

// lbt_sw_run(what, mode, limit): one keyed run, checked whole
task automatic lbt_sw_run(input string what, input logic [5:0] mode = '0,
                          input int unsigned limit = 200_000, input bit ports = 1'b1);
  lbt_sw_start(mode);
  lbt_sw_finish(what, limit, ports);
endtask

task automatic lbt_sw_finish(input string what, input int unsigned limit = 200_000,
                             input bit ports = 1'b1);
  bit done;
  int doms[$];
  doms = lbt.run_doms;
  lbt_wait_status(ST_SW_DONE, limit, done);
  check(done, {what, ": software run did not finish"});
  figure({what, "_cycles"}, cycle - lbt_key_cycle);
  lbt_check_result(what);
  if (lbt.isolates) begin
    lbt_check_signatures(what, doms);
    if (lbt.result[22:20] == MB_ST_PASS) lbt_check_lanes(what, doms);
    if (ports) lbt_check_ports(what, doms);
    foreach (doms[i])
      check_eq($sformatf("%s: key to iso_req_o of domain %0d", what, doms[i]),
               32'(lbt_iso_rise[doms[i]] - longint'(lbt_key_cycle)),
               LBT_KEY_TO_ENGINE + mb_tlm_pkg::LB_START_TO_ISO_REQ);
  end else begin
    for (int d = 0; d < MB_NDOM; d++)
      check(lbt_iso_rise[d] < 0, $sformatf("%s: domain %0d isolated for a run refused at start",
                                           what, d));
  end
  lbt_check_events(what);
endtask

task automatic lbt_set_domains(input logic [3:0] domains, input int intervals = 0,
                               input int preload = 0);
  lbt.domains   = domains;
  lbt.intervals = intervals;
  lbt.preload   = preload;
  wr(LBT_RUN_CFG, {18'd0, 2'(preload), 8'(intervals), domains});
endtask

// lbt_stop(): stop key and the aborted result
task automatic lbt_stop(input string what, input logic [3:0] key = KEY_STOP);
  bit done;
  longint unsigned stop_cycle;
  run_key(MB_TGT_LBIST, key);
  stop_cycle = cycle;
  lbt_wait_status(ST_SW_DONE, 400, done);
  check(done, {what, ": no end after the stop key"});
  figure({what, "_stop_to_done_cycles"}, cycle - stop_cycle);
  for (int d = 0; d < MB_NDOM; d++) begin
    if (lbt_iso_rise[d] < 0) continue;
    figure($sformatf("%s_stop_to_iso_low_d%0d", what, d), lbt_iso_fall[d] - longint'(stop_cycle));
    if (lbt_clamp_rise[d] < 0) continue;
    check_eq($sformatf("%s: stop key to iso_req_o low, domain %0d", what, d),
             32'(lbt_iso_fall[d] - longint'(stop_cycle)),
             LBT_KEY_TO_ENGINE + mb_tlm_pkg::LB_EXIT_SCAN_OFF + lbt.dom_rst +
                 mb_tlm_pkg::LB_EXIT_ISO_REQ);
  end
  // SW_DONE is polled with reads of three cycles
  check(cycle - stop_cycle <= LBT_KEY_TO_ENGINE + lbt.abort_limit() + 4, $sformatf(
        "%s: done %0d cycles after the stop key", what, cycle - stop_cycle));
  lbt.result = {MB_ST_ABORTED, MB_UNIT_LBIST, MB_CODE_NONE, 8'h00};
  lbt.source = -1;
  lbt_check_result(what);
endtask

// lbt_take_lanes(what, doms, owner): reads the lanes after an abort into the model
task automatic lbt_take_lanes(input string what, input int doms[$], input logic [1:0] owner);
  logic [31:0] data;
  foreach (doms[i]) begin
    rd(LBT_LANE + 16'(4 * doms[i]), data);
    check_eq($sformatf("%s: LANE%0d owner", what, doms[i]), data[9:8], owner);
    lbt.abort_after('{doms[i]}, int'(data[1:0]), int'(data[7:2]), owner);
  end
endtask

// TESTS

// Keyed run of one domain and of a pair, signatures and port activity
task automatic test_lbist_sw();
  lbt_setup(lbt_case_name("short"));
  lbt.mask_sw = 4'hF;
  lbt_program_run();
  lbt_set_domains(BUILD == 1 ? 4'b0001 : 4'b0100);
  lbt_sw_run("single");
  if (BUILD == 0) begin
    lbt_set_domains(4'b1001);
    lbt_sw_run("pair");
  end
  check(err_n === 1'b1, "err_n_o asserted after passing runs");
endtask

// Gaps between shift phases for several domain sets and for a resume from the shadow
task automatic test_lbist_timeline();
  lbt_setup(lbt_case_name("short"));
  lbt_timeline = 1'b1;
  lbt.mask_sw = 4'hF;
  lbt_program_run();
  lbt_set_domains(4'b0001);
  lbt_sw_run("single_d0");
  lbt_set_domains(4'b0001, 4);
  lbt_sw_run("first_4");
  lbt_set_domains(4'b0001, 0);
  lbt_sw_run("continue", LBT_CONTINUE);
  if (BUILD == 0) begin
    for (int d = 1; d < 4; d++) begin
      lbt_set_domains(4'(1 << d));
      lbt_sw_run($sformatf("single_d%0d", d));
    end
    lbt_set_domains(4'b0011);
    lbt_sw_run("pair_d0_d1");
    lbt_set_domains(4'b1001);
    lbt_sw_run("pair_d0_d3");
    lbt_set_domains(4'b1100);
    lbt_sw_run("pair_d2_d3");
  end
endtask

// POST with the LOGIC stage alone on the reset program
task automatic test_lbist_post();
  bit done;

  power_on_reset();
  if (lbt == null) lbt = new(BUILD);
  lbt.power_on_reset();
  lbt_load(lbt_case_name("reset"));

  // the reset tables are the model's reset program
  for (int r = 0; r < mb_tlm_pkg::LB_NREC; r++)
    rd_check(LBT_RECORD + 16'(4 * r), {6'd0, lbt.rec[r]}, '1, $sformatf("reset RECORD%0d", r));
  for (int s = 0; s < 4; s++)
    rd_check(LBT_SEG_DESC + 16'(4 * s), {17'd0, 7'(lbt.seg_count[s]), 2'd0, 6'(lbt.seg_start[s])},
             '1, $sformatf("reset SEG_DESC%0d", s));
  for (int e = 0; e < 16; e++) rd_check(LBT_SEED + 16'(4 * e), lbt.seed[e], '1, $sformatf(
                                        "reset SEED%0d", e));
  rd_check(LBT_SEG_MASK, 32'h0000_03C3, '1, "reset SEG_MASK");
  rd_check(LBT_CHAIN_LEN, 32'd199, '1, "reset CHAIN_LEN0");
  rd_check(LBT_DOM_RST, 32'd15, '1, "reset DOM_RST");

  // The reset goldens hold for 200-flop chains; other lengths take the case's goldens.
  if (CHAIN_LEN == 200) begin
    for (int e = 0; e < 16; e++) begin
      rd_check(LBT_GOLDEN + 16'(8 * e), lbt.golden[e][31:0], '1, $sformatf("reset GOLDEN%0d low", e));
      rd_check(LBT_GOLDEN + 16'(8 * e + 4), lbt.golden[e][63:32], '1, $sformatf(
               "reset GOLDEN%0d high", e));
    end
  end else begin
    lbt_program_golden();
  end
  lbt_program_run();

  tlm.stg_en = 5'b01000;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_NONE);
  tlm.set_engine(MB_STG_LOGIC, MB_ST_PASS, MB_UNIT_LBIST, MB_CODE_NONE, 8'd0, 1000);
  seq_configure();
  lbt_mon_clear();
  lbt.run(MB_OWN_POST);
  post_start_key();
  tlm.post();
  wait_post_done(2_500_000, done);
  check(done, "POST did not finish");
  figure("post_logic_cycles", post_done_cycle - post_start_cycle);
  if (BUILD == 0 && CHAIN_LEN == 200)
    check(post_done_cycle - post_start_cycle <= LBT_LOGIC_BUDGET, $sformatf(
          "LOGIC stage took %0d cycles, budget %0d", post_done_cycle - post_start_cycle,
          LBT_LOGIC_BUDGET));
  check(post_pass === 1'b1, "post_pass_o low after a passing LOGIC stage");
  check_bank("POST with LOGIC");
  lbt_check_result("POST LOGIC");
  lbt_check_signatures("POST LOGIC", lbt.run_doms);
  for (int d = 0; d < MB_NDOM; d++) begin
    check_eq($sformatf("POST domain %0d shift cycles", d), lbt_shift[d], lbt.shift_cycles[d]);
    check_eq($sformatf("POST domain %0d capture cycles", d), lbt_capture[d], lbt.capture_cycles[d]);
    lbt_check_exit("POST", d);
  end
  for (int d = 2; d < MB_NDOM; d++)
    check(lbt_iso_rise[d] > lbt_iso_fall[d-2], $sformatf(
          "POST isolated domain %0d before domain %0d was released", d, d - 2));
  check_flt("POST with LOGIC");
endtask

// A stuck-at in the circuit fails software runs and the LOGIC stage
task automatic test_lbist_stuck();
  mb_tlm_pkg::mb_tlm_lbist faulty;
  bit done;
  int dom;

  lbt_setup(lbt_case_name("short"));
  faulty = new(BUILD);
  lbt_load({lbt_case_name("short"), "_prod_lo3_sa1"}, faulty);
  dom = (BUILD == 1) ? 0 : 1;
  lbt.take_trace(faulty, dom);
  lbt_stuck_on[dom] = 1'b1;

  // software run of the faulty domain alone and beside a good one
  lbt_set_domains(4'(1 << dom));
  lbt_sw_run("stuck_single");
  check(lbt.result[15:8] == MB_CODE_LB_MISR, "model: the stuck-at escapes the case");
  check(err_n === 1'b0, "err_n_o not asserted after a signature mismatch");
  if (BUILD == 0) begin
    lbt_set_domains(4'b0011);
    lbt_sw_run("stuck_pair");
    lbt_set_domains(4'b0001);
    lbt_sw_run("good_after_stuck");
  end

  // LOGIC stage of a POST
  tlm.stg_en = 5'b01000;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_NONE);
  lbt_mon_clear();
  lbt.run(MB_OWN_POST);
  tlm.set_engine(MB_STG_LOGIC, lbt.result[22:20], MB_UNIT_LBIST, lbt.result[15:8],
                 lbt.result[7:0], 1000);
  seq_configure();
  post_start_key();
  tlm.post();
  tlm.flt_event(MB_SRC_LOGIC, lbt.result[15:8], lbt.result[7:0]);
  wait_post_done(400_000, done);
  check(done, "POST with a stuck-at did not finish");
  check(post_pass === 1'b0, "post_pass_o high with a stuck-at");
  check_bank("POST with a stuck-at");
  check_flt("POST with a stuck-at");
  lbt_stuck_on[dom] = 1'b0;
endtask

// Continue, preload, interval count and a timeout through the exit path
task automatic test_lbist_modes();
  int dom;
  bit done;

  lbt_setup(lbt_case_name("short"));
  dom = (BUILD == 1) ? 0 : 3;
  lbt.mask_sw = 4'hF;
  lbt_program_run();

  // four intervals end inside segment 2, the continue finishes the mask
  lbt_set_domains(4'(1 << dom), 4);
  lbt_sw_run("intervals_4");
  lbt_set_domains(4'(1 << dom), 1);
  lbt_sw_run("continue_1", LBT_CONTINUE);
  lbt_set_domains(4'(1 << dom), 0);
  lbt_sw_run("continue_rest", LBT_CONTINUE);

  // preload from segment 1, then segments 2 and 3
  lbt_set_domains(4'(1 << dom), 0, 1);
  lbt_sw_run("preload_1", LBT_PRELOAD);
  lbt_set_domains(4'(1 << dom), 2, 3);
  lbt_sw_run("preload_3_two", LBT_PRELOAD);

  // pair continue from the same point
  if (BUILD == 0) begin
    lbt_set_domains(4'b0101, 3);
    lbt_sw_run("pair_intervals_3");
    lbt_set_domains(4'b0101, 0);
    lbt_sw_run("pair_continue", LBT_CONTINUE);
  end

  // timeout preload: fatal timeout through the exit path with an 8-cycle reset
  lbt.dom_rst = 8;
  lbt.timeout = 300;
  lbt_program_run();
  lbt_set_domains(4'(1 << dom));
  lbt_sw_start('0);
  lbt.result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_TIMEOUT, 8'h00};
  lbt.source = MB_SRC_LOGIC;
  lbt_wait_status(ST_SW_DONE, 5000, done);
  check(done, "timeout run did not finish");
  lbt_check_result("timeout");
  lbt_check_exit("timeout", dom);
  figure("timeout_iso_to_reset_cycles", lbt_rst_fall[dom] - lbt_iso_rise[dom]);
  // The count starts inside the engine, up to two flops before iso_req_o.
  check(lbt_rst_fall[dom] - lbt_iso_rise[dom] >= 300 + mb_tlm_pkg::LB_EXIT_SCAN_OFF - 3 &&
          lbt_rst_fall[dom] - lbt_iso_rise[dom] <= 300 + mb_tlm_pkg::LB_EXIT_SCAN_OFF + 2,
        $sformatf("timeout: domain reset %0d cycles after iso_req, preload 300",
                  lbt_rst_fall[dom] - lbt_iso_rise[dom]));
  lbt_check_events("timeout");
  check(err_n === 1'b0, "err_n_o not asserted after the timeout");
endtask

// A wrong key in mid-shift, then a continue that still meets the golden
task automatic test_lbist_wrong_key();
  int dom;
  int doms[$];
  lbt_setup(lbt_case_name("short"));
  dom = (BUILD == 1) ? 0 : 1;
  lbt.mask_sw = 4'hF;
  lbt_program_run();
  lbt_set_domains(4'(1 << dom));
  for (int round = 0; round < 3; round++) begin
    int captures;
    captures = 3 + 4 * round;
    lbt_sw_start('0);
    doms = lbt.run_doms;
    while (lbt_capture[dom] < captures) @(posedge clk);
    while (!(scan_en[dom] === 1'b1 && cg_en[2*dom+:2] !== 2'b00)) @(posedge clk);
    clocks(CHAIN_LEN / 2);
    lbt_stop($sformatf("wrong_key_%0d", round), 4'(3 + round));
    lbt_check_exit($sformatf("wrong_key_%0d", round), dom);
    lbt_take_lanes("wrong_key", doms, MB_OWN_SW);
    lbt_check_events($sformatf("wrong_key_%0d", round));
    lbt_sw_run($sformatf("continue_after_key_%0d", round), LBT_CONTINUE);
  end
endtask

// Idle cycles 0 and 7 on each side of one and two capture pulses
task automatic test_lbist_idle();
  lbt_setup(lbt_case_name("idle"));
  lbt_set_domains(BUILD == 1 ? 4'b0001 : 4'b0010);
  lbt_sw_run("idle");
  if (BUILD == 0) begin
    lbt.mask_sw = 4'hC;
    lbt_program_run();
    lbt_set_domains(4'b1100);
    lbt_sw_run("idle_pair");
  end
endtask

// Chain lengths 1, 37 and 256 on plain 256-flop chains, alone and paired
task automatic test_lbist_chain_len();
  mb_tlm_pkg::mb_tlm_lbist other;
  check(CHAIN_LEN == 256, "lbist_chain_len needs 256-flop plain chains");
  lbt_setup("plain_p256_l256", 1'b1);
  lbt.mask_sw = 4'hF;
  lbt_program_run();
  lbt_set_domains(4'b0001);
  lbt_sw_run("l256_d0");
  lbt_set_domains(4'b0010);
  lbt_sw_run("l256_d1");

  other = new(BUILD);
  lbt_load("plain_p256_l256", other, 1'b1);
  lbt_load("plain_p256_l1", lbt, 1'b1);
  lbt_program_run();
  lbt_program_golden();
  lbt_set_domains(4'b0001);
  lbt_sw_run("l1_d0");

  // domain 1 keeps 256, domain 0 shifts 1 flop
  lbt.take_trace(other, 1);
  for (int s = 0; s < 4; s++) lbt.golden[4*s+1] = other.golden[4*s+1];
  lbt.chain_len[1] = 256;
  lbt_program_run();
  lbt_program_golden();
  lbt_set_domains(4'b0011);
  lbt_sw_run("pair_l1_l256");

  // 37 against 256, the longer chain on the lower domain
  lbt_load("plain_p256_l37", lbt, 1'b1);
  lbt.take_trace(other, 0);
  for (int s = 0; s < 4; s++) lbt.golden[4*s] = other.golden[4*s];
  lbt.chain_len[0] = 256;
  lbt_program_run();
  lbt_program_golden();
  lbt_set_domains(4'b0011);
  lbt_sw_run("pair_l256_l37");

  // preempted slices on 1-flop and 256-flop chains; only the full length has a
  // segment signature that does not depend on the chains' earlier contents
  lbt.chain_len[0] = 1;
  lbt_program_run();
  lbt_sched_on(4'b0001);
  lbt_preempt("preempt_l1", 0, 0, 3);
  lbt_sched_off();
  lbt_load("plain_p256_l256", lbt, 1'b1);
  lbt_program_run();
  lbt_program_golden();
  lbt_sched_on(4'b0001);
  lbt_preempt("preempt_l256", 0, 0, 3);
  lbt_slice("resume_l256", 0);
  check(lbt.result[22:20] == MB_ST_PASS, "model: resumed 256-flop slice does not pass");
  lbt_sched_off();
endtask

// Diagnostic runs: the failing interval, and the refused configurations
task automatic test_lbist_diag();
  mb_tlm_pkg::mb_tlm_lbist clean;
  int expected_interval;
  int k;

  lbt_setup(lbt_case_name("short"));
  lbt.mask_sw = 4'hF;
  lbt_program_run();

  // refused at start with the config code, nothing isolated
  if (BUILD == 0) begin
    lbt_set_domains(4'b0011, 4);
    lbt_sw_run("diag_pair", LBT_DIAG);
  end
  lbt_set_domains(4'b0001, 17);
  lbt_sw_run("diag_17", LBT_DIAG);
  lbt_set_domains(4'b0001, 0);
  lbt_sw_run("diag_0", LBT_DIAG);

  // golden k is the clean MISR after interval k of the run
  clean = new(BUILD);
  lbt_load(lbt_case_name("short"), clean);
  k = 0;
  for (int s = 0; s < 4; s++)
    for (int i = 0; i < clean.seg_count[s]; i++) lbt.golden[k++] = clean.trace[4*s][i];
  lbt_program_golden();
  lbt_set_domains(4'b0001, k);
  lbt_sw_run("diag_clean", LBT_DIAG);

  // The stuck-at is switched on after the last capture of interval 'first', so the
  // first interval from there whose own response changes is the one named.
  for (int first = 0; first < 4; first++) begin
    mb_tlm_pkg::mb_tlm_lbist faulty;
    int captures;
    int seg_of[$];
    int int_of[$];
    faulty = new(BUILD);
    lbt_load({lbt_case_name("short"), "_prod_lo3_sa1"}, faulty);
    for (int s = 0; s < 4; s++)
      for (int i = 0; i < clean.seg_count[s]; i++) begin
        seg_of.push_back(s);
        int_of.push_back(i);
      end
    captures = 0;
    for (int j = 0; j < first; j++) begin
      int r;
      r = clean.seg_start[seg_of[j]] + int_of[j];
      captures += clean.rec_patterns(r) * clean.rec_pulses(r);
    end
    expected_interval = -1;
    for (int j = first; j < seg_of.size() && expected_interval < 0; j++)
      if (clean.response_differs(faulty, seg_of[j], 0, int_of[j])) expected_interval = j;
    figure($sformatf("diag_stuck_from_%0d_failing_interval", first), expected_interval);
    check(expected_interval >= 0, "model: the stuck-at changes no interval");
    lbt_set_domains(4'b0001, k);
    lbt_sw_start(LBT_DIAG);
    lbt.result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_MISR, 4'(expected_interval), 4'd0};
    lbt.source = MB_SRC_LOGIC;
    begin
      int s;
      int i;
      int steps;
      s = seg_of[expected_interval];
      i = int_of[expected_interval];
      steps = clean.rec_patterns(clean.seg_start[s] + i) * clean.chain_len[0] *
          (clean.rec_lp(clean.seg_start[s] + i) ? 2 : 1);
      lbt.lane_misr[0] = faulty.misr_after(s, 0, i) ^ clean.misr_idle(
          clean.misr_after(s, 0, i - 1) ^ faulty.misr_after(s, 0, i - 1), steps);
    end
    while (lbt_capture[0] < captures) @(posedge clk);
    lbt_stuck_on[0] = 1'b1;
    lbt_sw_finish($sformatf("diag_stuck_from_%0d", first), 200_000, 1'b0);
    lbt_stuck_on[0] = 1'b0;
  end
endtask

// Compare self-check, with and without fault insertion, and software fault insertion
task automatic test_lbist_selfcheck();
  bit done;
  logic [31:0] data;
  longint unsigned start;
  lbt_setup(lbt_case_name("short"));
  for (int fault = 0; fault < 2; fault++) begin
    lbt_set_domains(BUILD == 1 ? 4'b0001 : 4'b0110);
    lbt.run(MB_OWN_SW, {1'b0, 1'b1, 1'(fault), 3'b000});
    lbt_mon_clear();
    wr(REG_SELFCHK, {27'd0, 1'(fault), MB_KEY_START});
    start = cycle;
    lbt_wait_status(LBT_ST_CHK_DONE, 200, done);
    check(done, "self-check did not finish");
    figure($sformatf("selfcheck_fault%0d_cycles", fault), cycle - start);
    check(cycle - start <= mb_tlm_pkg::LB_SELFCHK_CYCLES + 12, $sformatf(
          "self-check took %0d cycles", cycle - start));
    rd(REG_STATUS, data);
    check_eq("CHK_FAIL", data[LBT_ST_CHK_FAIL], fault);
    lbt_check_result($sformatf("selfcheck_fault%0d", fault));
    for (int d = 0; d < MB_NDOM; d++)
      check(lbt_iso_rise[d] < 0, "self-check isolated a domain");
    if (lbt.source >= 0) tlm.flt_event(lbt.source, lbt.result[15:8], lbt.result[7:0]);
    check_flt($sformatf("selfcheck_fault%0d", fault));
    wr(REG_STATUS, 32'h0000_0030);
  end

  // fault insertion on a software run fails the first compare only
  lbt.mask_sw = 4'h3;
  lbt_program_run();
  lbt_set_domains(BUILD == 1 ? 4'b0001 : 4'b1010);
  lbt_sw_run("sw_fault", LBT_FAULT);
  lbt_sw_run("sw_after_fault");
endtask

// Signatures only when done, W1C status, and tables held while busy
task automatic test_lbist_sig_access();
  logic [31:0] data;
  logic err;
  bit done;
  int dom;

  lbt_setup(lbt_case_name("short"));
  dom = 0;
  for (int d = 0; d < MB_NDOM; d++) begin
    apb.read(LBT_SIG + 16'(8 * d), data, err);
    check(err === 1'b1 && data === '0, $sformatf("SIG%0d before any run: %h err %b", d, data, err));
    apb.read(LBT_SIG + 16'(8 * d + 4), data, err);
    check(err === 1'b1 && data === '0, $sformatf("SIG%0d high before any run", d));
  end

  // while busy: error, and ignored table writes
  lbt_set_domains(4'b0001);
  lbt_sw_start('0);
  while (clamp[dom] !== 1'b1) @(posedge clk);
  apb.read(LBT_SIG, data, err);
  check(err === 1'b1 && data === '0, "SIG0 while busy");
  rd(LBT_STATUS, data);
  check_eq("STATUS.BUSY while running", data[LBT_ST_BUSY], 1'b1);
  check_eq("STATUS.DONE while running", data[LBT_ST_DONE], 1'b0);
  wr(LBT_GOLDEN, ~lbt.golden[0][31:0]);
  wr(LBT_RECORD, 32'h0000_0001);
  wr(LBT_CHAIN_LEN, 32'd3);
  rd_check(LBT_GOLDEN, lbt.golden[0][31:0], '1, "GOLDEN0 written while busy");
  rd_check(LBT_RECORD, {6'd0, lbt.rec[0]}, '1, "RECORD0 written while busy");
  rd_check(LBT_CHAIN_LEN, lbt.chain_len[0] - 1, '1, "CHAIN_LEN0 written while busy");
  lbt_wait_status(ST_SW_DONE, 100_000, done);
  check(done, "run did not finish");
  lbt_check_result("sig_access");
  lbt_check_signatures("sig_access", '{0});
  lbt_check_events("sig_access");

  // W1C: zeros leave the bits, ones clear them, the signature hides again
  wr(LBT_STATUS, 32'h0000_0000);
  rd(LBT_STATUS, data);
  check_eq("STATUS.DONE after writing zero", data[LBT_ST_DONE], 1'b1);
  wr(LBT_STATUS, 32'h0000_0008);
  rd(LBT_STATUS, data);
  check_eq("STATUS.DONE after writing BUSY", data[LBT_ST_DONE], 1'b1);
  wr(LBT_STATUS, 32'h0000_0001);
  rd(LBT_STATUS, data);
  check_eq("STATUS.DONE after W1C", data[LBT_ST_DONE], 1'b0);
  check_eq("STATUS.CODE kept after W1C", data[15:8], lbt.result[15:8]);
  apb.read(LBT_SIG, data, err);
  check(err === 1'b1 && data === '0, "SIG0 after DONE was cleared");
  rd_check(LBT_RESULT, {9'd0, lbt.result}, '1, "RESULT after W1C");

  // failing run: FAIL, FAIL_SEG and FAIL_DOM clear by W1C
  lbt.golden[0] = ~lbt.golden[0];
  lbt_program_golden();
  lbt_sw_run("sig_fail");
  rd(LBT_STATUS, data);
  check_eq("FAIL_SEG", data[5:4], 0);
  wr(LBT_STATUS, 32'h0000_00F7);
  rd_check(LBT_STATUS, 32'h0, 32'h0000_00F7, "STATUS after clearing every W1C bit");
  check_flt("after sig_fail");
endtask

// SCHEDULER SLICES
// The scheduler takes the domain items given; memories stay off.
task automatic lbt_sched_on(input logic [3:0] dom_items);
  wr(LBT_RTS_ITEM_EN, {28'd0, dom_items});
  run_key(MB_TGT_SCHED);
  clocks(4);
endtask

task automatic lbt_sched_off();
  run_key(MB_TGT_SCHED, KEY_STOP);
  clocks(4);
endtask

// lbt_slice(what, dom): one window, one slice run through to its end
task automatic lbt_slice(input string what, input int dom, input bit check_all = 1'b1);
  logic [31:0] data;
  int seg;
  longint unsigned start;
  rd(LBT_RTS_DOM_STATE + 16'(4 * dom), data);
  seg = int'(data[1:0]);
  while (!lbt.mask_service[seg]) seg = (seg + 1) % 4;
  lbt_mon_clear();
  lbt.run(MB_OWN_SLICE, LBT_CONTINUE, dom, seg);
  rts_win = 1'b1;
  start = cycle;
  while (rts_busy !== 1'b1 && cycle - start < 200) @(posedge clk);
  check(rts_busy === 1'b1, {what, ": slice did not start"});
  while (rts_busy === 1'b1 && cycle - start < 200_000) @(posedge clk);
  rts_win = 1'b0;
  figure({what, "_slice_cycles"}, cycle - start);
  clocks(8);
  rd(LBT_RTS_LAST, data);
  check_eq({what, ": rts LAST"}, data, {1'b1, 2'b00, 5'(dom), 1'b0, lbt.result});
  lbt_check_result(what);
  lbt_check_signatures(what, '{dom});
  if (check_all) begin
    // which segment a finished slice leaves in the lane is not specified
    lbt_check_lanes(what, '{dom}, 32'h3FC);
    lbt_check_ports(what, '{dom});
  end
endtask

// lbt_preempt(what, dom, offset, captures): the window falls once the slice has
// made the given capture pulses, or, with captures 0, offset cycles after the
// scan-enable switch of a pattern with seven idle cycles before capture. The
// slice must let go within 64 cycles.
int lbt_cut_pulses[$];

task automatic lbt_preempt(input string what, input int dom, input int offset,
                           input int captures = 0);
  longint unsigned fall;
  longint unsigned start;
  logic [31:0] data;
  lbt_mon_clear();
  rts_win = 1'b1;
  start = cycle;
  if (captures > 0) begin
    while (lbt_capture[dom] < captures && cycle - start < 100_000) @(posedge clk);
  end else begin
    forever begin
      logic previous;
      bit captured;
      previous = 1'b0;
      while (!(previous === 1'b1 && scan_en[dom] === 1'b0) && cycle - start < 100_000) begin
        previous = scan_en[dom];
        @(posedge clk);
      end
      captured = 1'b0;
      repeat (3) begin
        @(posedge clk);
        if (cg_en[2*dom+:2] === 2'b11) captured = 1'b1;
      end
      if (!captured || cycle - start >= 100_000) break;
    end
    repeat (offset - 3) @(posedge clk);
  end
  @(negedge clk);
  rts_win = 1'b0;
  @(posedge clk);
  fall = cycle;
  while (rts_busy === 1'b1 && cycle - fall < 200) @(posedge clk);
  figure({what, "_window_to_busy_low"}, cycle - fall);
  figure({what, "_pulses_of_cut_pattern"}, lbt_cap_pulses[dom]);
  lbt_cut_pulses.push_back(lbt_cap_pulses[dom]);
  check(cycle - fall <= mb_tlm_pkg::LB_SLICE_RELEASE, $sformatf(
        "%s: rts_busy_o low %0d cycles after the window", what, cycle - fall));
  check(lbt_iso_fall[dom] >= 0 && lbt_iso_fall[dom] <= fall + mb_tlm_pkg::LB_SLICE_RELEASE,
        {what, ": isolation not released within 64 cycles"});
  lbt_check_exit(what, dom);
  clocks(8);
  lbt.result = {MB_ST_ABORTED, MB_UNIT_LBIST, MB_CODE_NONE, 8'h00};
  lbt.source = -1;
  rd(LBT_RTS_LAST, data);
  check_eq({what, ": rts LAST"}, data, {1'b1, 2'b00, 5'(dom), 1'b0, lbt.result});
  lbt_check_result(what);
  lbt_take_lanes(what, '{dom}, MB_OWN_SLICE);
endtask

// Preemption on either launch-on-capture pulse, resumed to a passing segment
task automatic test_lbist_preempt();
  int dom;
  logic [31:0] data;
  bit seen[3];
  check(BUILD == 0, "lbist_preempt needs the scheduler of the large build");
  lbt_setup(lbt_case_name("idle"));
  dom = 2;
  lbt_sched_on(4'(1 << dom));

  // segment 2 holds the launch-on-capture records, two of them with pre 7
  lbt_cut_pulses.delete();
  for (int offset = 3; offset <= 12; offset++)
    lbt_preempt($sformatf("preempt_offset_%0d", offset), dom, offset);
  foreach (lbt_cut_pulses[i]) if (lbt_cut_pulses[i] <= 2) seen[lbt_cut_pulses[i]] = 1'b1;
  check(seen[0] && seen[1] && seen[2], "the sweep did not cut a pattern before, between and after its pulses");
  rd(LBT_RTS_PREEMPTS, data);
  check_eq("rts PREEMPTS", data, 10);
  lbt_slice("resume", dom, 1'b0);
  check(lbt.result[22:20] == MB_ST_PASS, "model: resumed slice does not pass");
  rd(LBT_RTS_DOM_STATE + 16'(4 * dom), data);
  check_eq("DOM_STATE.DONE after segment 2", data[7:4], 4'b0100);
  lbt_slice("next_segment", dom);
  lbt_sched_off();
  check(err_n === 1'b1, "err_n_o asserted by preempted slices");
endtask

// DR6: service slices with low-power records pass against their goldens
task automatic test_lbist_dr6();
  check(BUILD == 0, "lbist_dr6 needs the scheduler of the large build");
  lbt_setup(lbt_case_name("reset"));
  lbt_sched_on(4'b0001);
  lbt_slice("dr6_segment2", 0);
  lbt_slice("dr6_segment3", 0);
  rd_check(LBT_RTS_COVERED, 32'h1, 32'h1, "dr6: COVERED after both service segments");
  lbt_sched_off();
  check_flt("dr6");
endtask

// DR4: armed fault insertion never reaches a slice
task automatic test_lbist_dr4();
  check(BUILD == 0, "lbist_dr4 needs the scheduler of the large build");
  lbt_setup(lbt_case_name("short"));
  wr(REG_SELFCHK, {27'd0, 1'b1, 4'h0});
  wr(LBT_RTS_ITEM_EN, 32'h0000_0002);
  run_key(MB_TGT_SCHED, MB_KEY_START, LBT_FAULT);
  clocks(4);
  lbt_slice("dr4_slice", 1);
  check(lbt.result[22:20] == MB_ST_PASS, "dr4: slice failed");
  lbt_sched_off();
  lbt_set_domains(4'b0010);
  lbt_sw_run("dr4_software", LBT_FAULT);
  check(lbt.result[15:8] == MB_CODE_LB_MISR, "model: inserted fault does not fail");
endtask

// DR2: software use of a preempted lane restarts the slice's segment, and a
// software continue after a slice is refused
task automatic test_lbist_dr2();
  logic [31:0] data;
  check(BUILD == 0, "lbist_dr2 needs the scheduler of the large build");
  lbt_setup(lbt_case_name("reset"));
  lbt_sched_on(4'b1000);
  lbt_preempt("dr2_preempt", 3, 0, 40);

  // refused while the scheduler is on, then run after it is stopped
  lbt_set_domains(4'b1000);
  run_key(MB_TGT_LBIST);
  clocks(6);
  rd(REG_STATUS, data);
  check_eq("dr2: software start refused while scheduled", data[ST_BUSY_REFUSED], 1'b1);
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(MB_TGT_LBIST));
  wr(REG_STATUS, 32'h0000_0040);
  lbt_sched_off();
  lbt.mask_sw = 4'h1;
  lbt.seg_count[0] = 2;
  lbt.golden[3] = lbt.trace[3][1];
  wr(LBT_SEG_DESC, {17'd0, 7'd2, 2'd0, 6'(lbt.seg_start[0])});
  lbt_program_run();
  lbt_program_golden();
  lbt_sw_run("dr2_software");

  // the slice restarts segment 2 from its first interval and passes
  lbt_sched_on(4'b1000);
  lbt_slice("dr2_slice", 3);
  check(lbt.result[22:20] == MB_ST_PASS, "dr2: slice after software did not pass");
  lbt_sched_off();

  // software continue on a lane a slice used last
  lbt_sw_run("dr2_continue", LBT_CONTINUE);
  check(lbt.result[15:8] == MB_CODE_LB_CFG_OWNER, "model: continue after a slice accepted");
  check_flt("dr2");
endtask

// Second review: warm reset in a slice, and an exit before the acknowledge
task automatic test_lbist_warm_slice();
  int dom;
  longint unsigned release_cycle;
  check(BUILD == 0, "lbist_warm_slice needs the scheduler of the large build");
  lbt_setup(lbt_case_name("short"));
  dom = 1;
  lbt_sched_on(4'(1 << dom));
  lbt_mon_clear();
  rts_win = 1'b1;
  while (lbt_capture[dom] < 2) @(posedge clk);
  clocks(3);
  check(clamp[dom] === 1'b1 && iso_req[dom] === 1'b1, "slice domain not isolated");

  // warm reset: clamps and request held, then the exit path with its reset
  lbt_mon_clear();
  @(negedge clk);
  rst_n = 1'b0;
  clocks(6);
  check(clamp[dom] === 1'b1 && iso_req[dom] === 1'b1, "isolation dropped in the warm reset");
  check(scan_en[dom] === 1'b0 && cg_en[2*dom+:2] === 2'b00, "scan running in the warm reset");
  @(negedge clk);
  rst_n = 1'b1;
  release_cycle = cycle;
  tlm.warm_reset();
  lbt.warm_reset();
  rts_win = 1'b0;

  // a run requested once the bank is ready waits for the release
  clocks(8);
  lbt_set_domains(4'b0001);
  run_key(MB_TGT_LBIST);
  while (iso_req[dom] === 1'b1 && cycle - release_cycle < 200) @(posedge clk);
  clocks(4);
  check(lbt_rst_pulses[dom] == 1 && lbt_rst_cycles[dom] == 16, $sformatf(
        "warm reset: %0d domain resets of %0d cycles, expected one of 16",
        lbt_rst_pulses[dom], lbt_rst_cycles[dom]));
  check(lbt_tm_fall[dom] == lbt_rst_rise[dom], "test_mode_o not high through the reset");
  check(lbt_clamp_fall[dom] > lbt_rst_rise[dom], "clamp released before the domain reset ended");
  figure("warm_release_to_iso_low", lbt_iso_fall[dom] - release_cycle);
  while (clamp[0] !== 1'b1 && cycle - release_cycle < 400) @(posedge clk);
  @(posedge clk);
  check(lbt_iso_rise[0] > lbt_iso_fall[dom], "new run isolated before the old domain was released");
  lbt_stop("warm_then_stop");
  check_flt("warm_slice");
endtask

task automatic test_lbist_late_ack();
  int dom;
  int doms[$];
  bit done;
  longint unsigned start;
  lbt_setup(lbt_case_name("short"));
  dom = (BUILD == 1) ? 0 : 2;
  doms.push_back(dom);
  lbt_set_domains(4'(1 << dom));
  lbt_ack_never[dom] = 1'b1;
  lbt_reset_excuse[dom] = 1'b1;
  lbt_sw_start('0);
  while (iso_req[dom] !== 1'b1) @(posedge clk);
  clocks(10);

  // exit before the acknowledge: only the request is withdrawn
  lbt_stop("withdraw");
  check(lbt_rst_pulses[dom] == 0, "domain reset without an acknowledge");
  check(lbt_clamp_rise[dom] < 0 && lbt_iso_fall[dom] >= 0, "withdrawal clamped or kept the request");
  lbt_reset_excuse[dom] = 1'b0;
  lbt_check_events("withdraw");

  // an acknowledge after the withdrawal owes no reset and holds off the next request
  lbt_mon_clear();
  lbt_ack_force[dom] = 1'b1;
  clocks(60);
  check(lbt_rst_pulses[dom] == 0 && lbt_rst_unclamped[dom] == 0,
        "late acknowledge: domain reset on a domain that was never clamped");
  check(iso_req[dom] === 1'b0 && clamp[dom] === 1'b0 && test_mode[dom] === 1'b0,
        "late acknowledge raised the isolation");
  lbt_ack_never[dom] = 1'b0;
  lbt.mask_sw = 4'h1;
  lbt_program_run();
  lbt_sw_start('0);
  clocks(60);
  check(lbt_iso_rise[dom] < 0, "new request while the late acknowledge is still high");
  start = cycle;
  lbt_ack_force[dom] = 1'b0;
  while (iso_req[dom] !== 1'b1 && cycle - start < 100) @(posedge clk);
  check(iso_req[dom] === 1'b1, "no request once the late acknowledge fell");
  lbt_wait_status(ST_SW_DONE, 200_000, done);
  check(done, "run after the late acknowledge did not finish");
  lbt_check_result("after_forced_ack");
  lbt_check_signatures("after_forced_ack", doms);
  check_eq("after_forced_ack: unclamped domain reset cycles", lbt_rst_unclamped[dom], 0);
  lbt_check_events("after_forced_ack");

  // late acknowledges from the responder, with the stop swept across the handshake
  iso_ack_late[dom] = LBT_LATE_ACK;
  for (int offset = 0; offset < LBT_LATE_OFFSETS; offset++) begin
    string what;
    what = $sformatf("late_ack_offset_%0d", offset);
    lbt_sw_start('0);
    while (iso_req[dom] !== 1'b1) @(posedge clk);
    clocks(offset);
    lbt_stop(what);
    start = cycle;
    while ((iso_ack[dom] !== 1'b0 || iso_req[dom] !== 1'b0) && cycle - start < 200) @(posedge clk);
    clocks(8);
    check(iso_ack[dom] === 1'b0 && iso_req[dom] === 1'b0, {what, ": isolation still held"});
    check_eq({what, ": unclamped domain reset cycles"}, lbt_rst_unclamped[dom], 0);
    if (lbt_clamp_rise[dom] < 0) begin
      check_eq({what, ": domain resets without clamps"}, lbt_rst_pulses[dom], 0);
      check(lbt_ack_rise[dom] >= 0, {what, ": the responder gave no late acknowledge"});
    end
    wr(REG_STATUS, 32'h0000_000C);
    wr(LBT_STATUS, 32'h0000_00F6);
  end
  iso_ack_late[dom] = 0;
  check_flt("late acknowledges");

  // a normal run afterwards passes
  clocks(10);
  lbt_sw_run("after_late_ack");
endtask

// ISOLATION TIMEOUT
task automatic test_lbist_iso_timeout();
  int dom;
  bit done;
  lbt_setup(lbt_case_name("short"));
  dom = 0;
  lbt.iso_timeout = 40;
  lbt_program_run();
  lbt_set_domains(4'(1 << dom));
  lbt_ack_never[dom] = 1'b1;
  lbt_reset_excuse[dom] = 1'b1;
  lbt_sw_start('0);
  lbt.result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_ISO_TO, 8'(dom)};
  lbt.source = MB_SRC_LOGIC;
  lbt_wait_status(ST_SW_DONE, 400, done);
  check(done, "isolation timeout run did not end");
  lbt_check_result("iso_timeout");
  lbt_check_events("iso_timeout");
  lbt_reset_excuse[dom] = 1'b0;
  lbt_ack_never[dom] = 1'b0;
endtask
