// RUN TARGETS FROM JTAG
localparam logic [31:0] JT_IMG_TRAILER = 32'h2144_DF1C;  // CRC-32 of four zero bytes
localparam int JT_ST_SW_PORT = 20;

function automatic logic [31:0] jt_result_word(input logic [2:0] status, input logic [3:0] unit,
                                               input logic [7:0] code = MB_CODE_NONE);
  return {9'd0, status, unit, code, 8'd0};
endfunction

// RUN over JTAG without CUR_STAGE, which the bank keeps through a clear
task automatic jt_run_check(input string what);
  logic [31:0] data;
  jt_rd(REG_RUN, data, what);
  check_eq({what, ": RUN"}, data & 32'h030F_FFFF, 32'(tlm.run_number) |
           (32'(tlm.run_active) << 16) | mb_tlm_pkg::port_field(tlm.run_port));
endtask

// jt_status_check(what, expected, mask): STATUS over JTAG, SW_PORT from the model
task automatic jt_status_check(input string what, input logic [31:0] expected,
                               input logic [31:0] mask);
  logic [31:0] data;
  jt_rd(REG_STATUS, data, what);
  check_eq({what, ": STATUS"}, data & mask, expected & mask);
  check_eq({what, ": STATUS.SW_PORT"}, data[JT_ST_SW_PORT], tlm.sw_port);
endtask

// jt_sw_key(what, target): a keyed start from JTAG that the arbiter model grants
task automatic jt_sw_key(input string what, input logic [3:0] target);
  check(arb.key(target, 1'b1) == mb_tlm_pkg::ARB_GRANTED, {what, ": model refuses"});
  tlm.sw_port = 1'b1;
  jt_key(target);
endtask

task automatic jt_wait_sw_done(input string what, input int unsigned limit);
  bit seen;
  jt_wait_status(ST_SW_DONE, limit, seen);
  check(seen, {what, ": SW_DONE not set"});
endtask

task automatic test_jtag_targets();
  bit done;
  int m;

  jt_begin(50.0);
  engines_setup();
  arb = new(BUILD);

  // POST with every stage disabled, its bank read over JTAG
  tlm.stg_en = 5'b00000;
  seq_configure();
  check(arb.key(MB_TGT_POST, 1'b1) == mb_tlm_pkg::ARB_GRANTED, "POST: model refuses");
  jt_key(MB_TGT_POST);
  tlm.post();
  arb.post_end();
  wait_post_done(400, done);
  check(done, "POST from JTAG did not finish");
  jt_run_check("POST");
  for (int s = 0; s < MB_NUM_STAGES; s++)
    jt_rd_check(REG_STAGE0 + 16'(4 * s), tlm.stage_rec[s], "POST");
  jt_status_check("POST", 32'h1, 32'h0003_00FF);
  check_bank("POST from JTAG");

  // self-check
  wr(REG_STATUS, 32'h0000_00FF);
  check(arb.selfcheck(1'b1) == mb_tlm_pkg::ARB_GRANTED, "self-check: model refuses");
  tlm.sw_port = 1'b1;
  jt_wr(REG_SELFCHK, {28'd0, MB_KEY_START}, "self-check");
  clocks(mb_tlm_pkg::LB_SELFCHK_CYCLES + 8);
  arb.done(MB_ENG_LBIST);
  jt_status_check("self-check", 32'h1 << ST_CHK_DONE, 32'h0003_0030);

  // logic: a run with no domain ends at its configuration check
  wr(REG_STATUS, 32'h0000_00FF);
  wr(LBT_RUN_CFG, 32'h0);
  jt_sw_key("logic", MB_TGT_LBIST);
  jt_wait_sw_done("logic", 2_000);
  arb.done(MB_ENG_LBIST);
  jt_rd_check(LBT_RESULT, jt_result_word(MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_CFG_DOM), "logic");
  jt_status_check("logic", ST_SW_EVENTS, 32'h0003_000C);

  // March: two elements on one memory
  wr(REG_STATUS, 32'h0000_00FF);
  m = (BUILD == 1) ? 1 : 3;
  if (mem_model == null) mem_model = new(BUILD);
  mem_model.config_defaults();
  mem_model.rep_power_on();
  mem_model.en = 1'b0;
  owner_mem_program(m);
  mem_model.run_destructive();
  jt_sw_key("March", MB_TGT_MBIST);
  jt_wait_sw_done("March", mem_model.run_ops() + 20_000);
  arb.done(MB_ENG_MBIST);
  jt_rd_check(MBI_RESULT, mem_model.result_word(), "March");
  jt_status_check("March", 32'h4, 32'h0003_000C);

  // repair load of the empty solution file
  wr(REG_STATUS, 32'h0000_00FF);
  jt_sw_key("repair load", MB_TGT_REPLOAD);
  jt_wait_sw_done("repair load", 2 * 42 * MB_NMEM + 2_000);
  arb.done(MB_ENG_MBIST);
  jt_rd_check(MBI_RESULT, jt_result_word(MB_ST_PASS, MB_UNIT_MBIST), "repair load");
  jt_status_check("repair load", 32'h4, 32'h0003_000C);

  // image of two words
  wr(REG_STATUS, 32'h0000_00FF);
  ahb.poke(32'h100, 32'h0);
  ahb.poke(32'h104, JT_IMG_TRAILER);
  jt_wr(IMG_BASE_REG, 32'h100, "image");
  jt_wr(IMG_LEN_REG, 32'h8, "image");
  jt_sw_key("image", MB_TGT_IMG);
  jt_wait_sw_done("image", 4_000);
  arb.done(MB_ENG_CRC);
  jt_rd_check(IMG_STATUS_REG, mb_tlm_pkg::img_status_word(
              mb_tlm_pkg::img_result(JT_IMG_TRAILER, JT_IMG_TRAILER), 0), "image");
  jt_rd_check(IMG_CRC_REG, JT_IMG_TRAILER, "image");
  jt_status_check("image", 32'h4, 32'h0003_000C);

  // scheduler enable, ignored in the small build
  if (BUILD == 0) check(arb.key(MB_TGT_SCHED, 1'b1) == mb_tlm_pkg::ARB_GRANTED, "scheduler: model");
  jt_key(MB_TGT_SCHED);
  clocks(4);
  jt_status_check("scheduler on", (BUILD == 0) ? (32'h1 << ST_SCHED_ON) : 32'h0, 32'h0007_0000);
  jt_key(MB_TGT_SCHED, KEY_STOP);
  arb.stop();
  clocks(4);
  jt_status_check("scheduler off", 32'h0, 32'h0007_0000);

  // bank clear
  jt_wr(REG_BANK_CLR, {28'd0, MB_KEY_START}, "bank clear");
  jt_run_check("bank clear");
  check_bank("bank clear from JTAG");
  owner_check("run targets");
endtask

// JT4: ONE OWNER PORT FOR SOFTWARE RUNS
// refusals(what, jtag): every keyed start from that port is refused
task automatic jt_refusals(input string what, input bit jtag_port);
  logic [3:0] targets[$];
  targets = '{MB_TGT_LBIST, MB_TGT_MBIST, MB_TGT_IMG, MB_TGT_POST};
  if (BUILD == 0) targets.push_back(MB_TGT_SCHED);
  foreach (targets[i]) begin
    check(arb.key(targets[i], jtag_port) == mb_tlm_pkg::ARB_REFUSED, $sformatf(
          "%s: model grants target %0d", what, targets[i]));
    tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, 8'(targets[i]));
    if (jtag_port) jt_key(targets[i]);
    else run_key(targets[i]);
  end
  check(arb.selfcheck(jtag_port) == mb_tlm_pkg::ARB_REFUSED, {what, ": model grants the self-check"});
  tlm.flt_event(MB_SRC_BUSY, MB_CODE_BUSY, mb_tlm_pkg::ARB_SELFCHK_ITEM);
  if (jtag_port) jt_wr(REG_SELFCHK, {28'd0, MB_KEY_START}, what);
  else wr(REG_SELFCHK, {28'd0, MB_KEY_START});
  clocks(4);
  owner_check(what);
  rd_check(REG_STATUS, (32'h1 << ST_BUSY_REFUSED) | (32'h1 << ST_SW_BUSY) |
           (32'(tlm.sw_port) << JT_ST_SW_PORT), 32'h0013_0040 | (32'h1 << JT_ST_SW_PORT),
           {what, ": STATUS"});
  jt_status_check(what, (32'h1 << ST_BUSY_REFUSED) | (32'h1 << ST_SW_BUSY), 32'h0003_0040);
  rd_check(FLT_STATUS, 32'h1 << MB_SRC_BUSY, 32'h1 << MB_SRC_BUSY, {what, ": BUSY event"});

  // the refusing port clears the event and the status bit, W1C as from APB
  if (jtag_port) begin
    jt_wr(FLT_STATUS, 32'h1 << MB_SRC_BUSY, what);
    jt_wr(REG_STATUS, 32'h1 << ST_BUSY_REFUSED, what);
  end else begin
    wr(FLT_STATUS, 32'h1 << MB_SRC_BUSY);
    wr(REG_STATUS, 32'h1 << ST_BUSY_REFUSED);
  end
  tlm.flt_clear(16'h1 << MB_SRC_BUSY);
  rd_check(FLT_STATUS, 32'h0, 32'h1 << MB_SRC_BUSY, {what, ": BUSY event cleared"});
  rd_check(REG_STATUS, 32'h0, 32'h1 << ST_BUSY_REFUSED, {what, ": BUSY_REFUSED cleared"});
endtask

// jt_stopped(what): the image run ends on a stop key from the other port
task automatic jt_stopped(input string what);
  bit done;
  logic [31:0] data;
  lbt_wait_status(ST_SW_DONE, 2_000, done);
  check(done, {what, ": image run not stopped"});
  arb.done(MB_ENG_CRC);
  rd_check(REG_STATUS, ST_SW_EVENTS, 32'h0003_000C, {what, ": SW_DONE and SW_FAIL"});
  rd(IMG_STATUS_REG, data);
  check_eq({what, ": IMG_STATUS result"}, data[4:2], MB_ST_ABORTED);
  wr(REG_STATUS, 32'h0000_00FF);
  owner_check(what);
endtask

task automatic test_jtag_owner();
  bit done;

  jt_begin(50.0);
  engines_setup();
  arb = new(BUILD);
  wr(IMG_BASE_REG, 32'h0);
  wr(IMG_LEN_REG, IMG_LONG);
  wr(REG_STATUS, 32'h0000_00FF);

  // APB owns: JTAG starts refused, a JTAG stop ends the run
  check(arb.key(MB_TGT_IMG, 1'b0) == mb_tlm_pkg::ARB_GRANTED, "APB image: model refuses");
  tlm.sw_port = 1'b0;
  run_key(MB_TGT_IMG);
  jt_refusals("APB run, JTAG starts", 1'b1);
  jt_key(MB_TGT_LBIST, KEY_STOP);
  arb.stop();
  jt_stopped("stop from JTAG");

  // JTAG owns: APB starts refused, an APB stop ends the run
  jt_sw_key("JTAG image", MB_TGT_IMG);
  clocks(4);
  rd_check(REG_STATUS, (32'h1 << ST_SW_BUSY) | (32'h1 << JT_ST_SW_PORT), 32'h0013_0000,
           "JTAG image: SW_BUSY and SW_PORT");
  jt_refusals("JTAG run, APB starts", 1'b0);
  run_key(MB_TGT_MBIST, KEY_STOP);
  arb.stop();
  jt_stopped("stop from APB");

  // the same port may start a second engine
  jt_sw_key("JTAG image again", MB_TGT_IMG);
  check(arb.selfcheck(1'b1) == mb_tlm_pkg::ARB_GRANTED, "JTAG self-check: model refuses");
  jt_wr(REG_SELFCHK, {28'd0, MB_KEY_START}, "self-check beside the image");
  clocks(mb_tlm_pkg::LB_SELFCHK_CYCLES + 8);
  arb.done(MB_ENG_LBIST);
  jt_status_check("self-check beside the image", (32'h1 << ST_CHK_DONE) | (32'h1 << ST_SW_BUSY),
                  32'h0003_0030);
  jt_key(MB_TGT_IMG, KEY_STOP);
  arb.stop();
  jt_stopped("stop of the same port");

  // RUN.PORT of a POST from APB, from JTAG and from the strap
  tlm.stg_en = 5'b00000;
  seq_configure();
  post_start_key();
  tlm.post();
  wait_post_done(400, done);
  check(done, "APB POST did not finish");
  check_bank("POST from APB");
  jt_key(MB_TGT_POST);
  tlm.post();
  wait_post_done(400, done);
  check(done, "JTAG POST did not finish");
  check_bank("POST from JTAG");
  post_en = 1'b1;
  warm_reset(6, 12);
  post_en = 1'b0;
  rd_check(REG_RUN, {9'd0, 3'(MB_STG_SUP), 3'd0, 1'b1, 16'(tlm.run_number + 1)}, '1,
           "strap POST: RUN");
  rd_check(REG_PREV_RUN, 32'(tlm.run_number) | mb_tlm_pkg::port_field(tlm.run_port), '1,
           "strap POST: PREV_RUN");
  jt_key(MB_TGT_POST, KEY_STOP);
  engines_setup();
  tlm.post(MB_STG_SUP, MB_CODE_ABORT_KEY);
  wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 400, done);
  check(done, "strap POST did not stop");
  check_bank("strap POST stopped from JTAG");

  // the bank clear takes both ports back to zero
  jt_wr(REG_BANK_CLR, {28'd0, MB_KEY_START}, "bank clear");
  check_bank("bank clear");
endtask
