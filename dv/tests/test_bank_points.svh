// RESULT BANK THROUGH A WARM RESET AT CHOSEN POINTS OF A POST
// MEM fails on its watchdog first, IMG on its own later and waits in the
// pending slot, and LOGIC runs longest. Each point starts from a power-on
// reset, and after the recovery a POST with every stage disabled moves the
// recovered set into PREV.
localparam int BANKP_MEM_LIMIT = 100;
localparam int BANKP_IMG_LIMIT = 3_000;
localparam int BANKP_LOGIC_LIMIT = 40_000;

logic [15:0] bankp_flt_status;
int unsigned bankp_outcomes[3];  // by mb_tlm_pkg::post_key_t
int unsigned bankp_last_dropped;  // keys whose request came in the last cycle before the freeze

task automatic bankp_start(input int unsigned logic_limit = BANKP_LOGIC_LIMIT);
  power_on_reset();
  engines_setup();
  tlm.stg_en = 5'b11100;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_CLK);
  tlm.wdog[MB_STG_MEM] = BANKP_MEM_LIMIT;
  tlm.wdog[MB_STG_LOGIC] = logic_limit;
  tlm.wdog[MB_STG_IMG] = BANKP_IMG_LIMIT;
  seq_configure();
  bankp_flt_status = tlm.flt_status;
  post_start_key();
  tlm.post();
  check(!tlm.hangs, "model predicts a hang, the case is wrong");
endtask

// bankp_recorded(mask, limit): polls seq STATUS until RECORDED holds mask
task automatic bankp_recorded(input string what, input logic [4:0] mask, input int unsigned limit);
  logic [31:0] data;
  int unsigned waited;
  waited = 0;
  do begin
    rd(SEQ_STATUS, data);
    waited += 3;
  end while ((data[20:16] & mask) != mask && waited < limit);
  check((data[20:16] & mask) == mask, $sformatf("%s: RECORDED %b after %0d cycles", what,
                                                data[20:16], waited));
endtask

task automatic bankp_pend(input string what, input int unsigned limit);
  logic [31:0] data;
  int unsigned waited;
  waited = 0;
  do begin
    rd(REG_PEND, data);
    waited += 3;
  end while (data[31] !== 1'b1 && waited < limit);
  check(data[31] === 1'b1, $sformatf("%s: PEND not valid after %0d cycles", what, waited));
endtask

// bankp_after(what): the recovered bank, then a POST that moves it to PREV
task automatic bankp_after(input string what);
  bit done;
  check_bank({what, ": after the warm reset"});
  check_flt({what, ": after the warm reset"});
  check(post_done === 1'b0, $sformatf("%s: post_done_o high after the warm reset", what));
  tlm.stg_en = 5'b00000;
  seq_configure();
  post_start_key();
  tlm.post();
  wait_post_done(200, done);
  check(done, $sformatf("%s: POST after the recovery did not finish", what));
  check_bank({what, ": next POST"});
endtask

task automatic test_bank_warm_points();
  logic [31:0] data;
  bit done;

  // while MEM runs, before any failure
  bankp_start();
  clocks(40);
  rd_check(SEQ_STATUS, {11'd0, 5'b00011, 16'd0}, 32'h001F_0000, "mem running: RECORDED");
  tlm.first = '0;
  tlm.flt_status = bankp_flt_status;
  foreach (tlm.flt_count[i]) tlm.flt_count[i] = 0;
  tlm.interrupt(MB_STG_MEM, 1'b0);
  warm_reset(6, 20);
  bankp_after("mem running");

  // MEM recorded its failure, LOGIC runs and IMG has no result yet
  bankp_start();
  bankp_recorded("logic running", 5'b00111, 3_000);
  rd_check(REG_PEND, 32'h0, 32'h8000_0000, "logic running: PEND");
  tlm.interrupt(MB_STG_LOGIC, 1'b0);
  warm_reset(6, 20);
  bankp_after("logic running");

  // IMG waits in the pending slot
  bankp_start();
  bankp_pend("img pending", BANKP_IMG_LIMIT + mb_tlm_pkg::ABORT_TIMEOUT + 2_000);
  rd_check(SEQ_STATUS, {11'd0, 5'b00111, 16'd0}, 32'h001F_0000, "img pending: RECORDED");
  tlm.interrupt(MB_STG_LOGIC, 1'b1);
  warm_reset(6, 20);
  bankp_after("img pending");

  // two warm resets back to back recover once
  bankp_start();
  bankp_recorded("double reset", 5'b00111, 3_000);
  tlm.interrupt(MB_STG_LOGIC, 1'b0);
  warm_reset(6, 1);
  warm_reset(6, 20);
  bankp_after("double reset");

  // after the last record there is nothing to recover
  bankp_start(5_000);
  wait_post_done(tlm.post_max + 200, done);
  check(done, "after the end: POST did not finish");
  check_bank("after the end: before the warm reset");
  warm_reset(6, 20);
  bankp_after("after the end");

  // a keyed clear in mid-run, then the warm reset
  bankp_start();
  clocks(40);
  wr(REG_BANK_CLR, {28'd0, MB_KEY_START});
  tlm.first = '0;
  tlm.flt_status = bankp_flt_status;
  foreach (tlm.flt_count[i]) tlm.flt_count[i] = 0;
  tlm.interrupt(MB_STG_MEM, 1'b0);
  tlm.bank_clear();
  warm_reset(6, 20);
  check_eq("model: clear then reset, ABORT.STAGE", tlm.abort[26:24], 3'(MB_STG_MEM));
  bankp_after("clear then reset");

  // rst_n falls from four cycles before the key's setup to seven after it
  bankp_outcomes = '{default: 0};
  bankp_last_dropped = 0;
  for (int offset = -4; offset < 8; offset++) bankp_start_edge(offset);
  figure("start_edge_taken", bankp_outcomes[mb_tlm_pkg::POST_KEY_TAKEN]);
  figure("start_edge_dropped", bankp_outcomes[mb_tlm_pkg::POST_KEY_DROPPED]);
  figure("start_edge_refused_after_reset", bankp_outcomes[mb_tlm_pkg::POST_KEY_REFUSED]);
  foreach (bankp_outcomes[k])
    check(bankp_outcomes[k] != 0, $sformatf("start edge outcome %0d never met in the sweep", k));
  check(bankp_last_dropped != 0,
        "no key in the sweep had its request in the last cycle before the freeze");
endtask

// bankp_start_edge(offset): rst_n falls offset cycles after the setup of
// the POST key. The outcome follows from the setup's lead on the first
// frozen cycle, which is dated by fn_ready_o and checked against rst_n.
task automatic bankp_start_edge(input int offset);
  logic [31:0] data;
  logic [31:0] predicted[MB_NUM_STAGES];
  logic [15:0] number_before;
  string what;
  int lowest;
  bit done;
  longint unsigned setup_cycle;
  longint unsigned freeze_cycle;
  longint unsigned reset_cycle;
  longint lead;
  mb_tlm_pkg::post_key_t expected;
  mb_tlm_pkg::post_key_t seen;
  what = $sformatf("reset at %0d cycles from the key", offset);
  power_on_reset();
  engines_setup();

  // a first POST fills the bank, so that a start that touched it would show
  tlm.stg_en = 5'b00000;
  seq_configure();
  post_start_key();
  tlm.post();
  wait_post_done(200, done);
  check(done, {what, ": first POST did not finish"});
  tlm.stg_en = 5'b11100;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_CLK);
  tlm.wdog[MB_STG_MEM] = BANKP_MEM_LIMIT;
  tlm.wdog[MB_STG_IMG] = BANKP_IMG_LIMIT;
  seq_configure();
  number_before = 16'(tlm.run_number);

  apb.check_timing = 1'b0;
  setup_cycle = 0;
  freeze_cycle = 0;
  reset_cycle = 0;
  fork
    begin
      if (offset < 0) clocks(-offset);
      run_key(MB_TGT_POST);
    end
    begin
      do @(posedge clk); while (psel !== 1'b1);
      setup_cycle = cycle;
    end
    begin
      // fn_ready_o falls in the first cycle of the freeze. The last memory
      // is the last of its lane, so a MEM stage started meanwhile keeps it.
      do @(posedge clk); while (fn_ready[MB_NMEM-1] !== 1'b0);
      freeze_cycle = cycle;
    end
    begin
      if (offset > 0) clocks(offset);
      @(negedge clk);
      rst_n = 1'b0;
      reset_cycle = cycle;
      clocks(6);
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  clocks(20);
  apb.check_timing = 1'b1;
  lead = longint'(freeze_cycle) - longint'(setup_cycle);
  note($sformatf("%s: setup %0d cycles before the first freeze cycle", what, lead));
  check_eq({what, ": rst_n low to the first frozen cycle"}, 32'(freeze_cycle - reset_cycle),
           mb_tlm_pkg::RST_TO_FREEZE);
  expected = mb_tlm_pkg::post_key_fate(int'(lead));
  if (lead == mb_tlm_pkg::KEY_TO_REQUEST + 1) bankp_last_dropped++;

  // outcome seen in the bank and the fault collector
  rd(REG_RUN, data);
  check(data[16] === 1'b0, {what, ": a POST runs after the reset"});
  if (data[15:0] != number_before) begin
    seen = mb_tlm_pkg::POST_KEY_TAKEN;
  end else begin
    rd(FLT_STATUS, data);
    seen = data[MB_SRC_BUSY] ? mb_tlm_pkg::POST_KEY_REFUSED : mb_tlm_pkg::POST_KEY_DROPPED;
  end
  check(seen == expected, $sformatf("%s: outcome %s, expected %s", what, seen.name(),
                                    expected.name()));
  bankp_outcomes[expected]++;

  case (expected)
    mb_tlm_pkg::POST_KEY_REFUSED: begin
      tlm.warm_reset();
      check_bank({what, ": start refused"});
      rd_check(FLT_FIRST, {1'b1, 7'd0, 8'(MB_TGT_POST), MB_CODE_BUSY, 4'd0, 4'(MB_SRC_BUSY)}, '1,
               {what, ": refused start in FIRST"});
      rd_check(REG_STATUS, 32'h1 << ST_BUSY_REFUSED, 32'h0000_00FF, {what, ": BUSY_REFUSED"});
    end
    mb_tlm_pkg::POST_KEY_DROPPED: begin
      // no run number, no NOT RUN marks, no abort record and no recovery
      tlm.warm_reset();
      check_bank({what, ": start dropped"});
      rd_check(FLT_STATUS, 32'h0, '1, {what, ": fault status"});
      rd_check(REG_STATUS, 32'h0, 32'h0000_00FF, {what, ": STATUS"});
    end
    default: begin
      tlm.post();
      foreach (predicted[s]) predicted[s] = tlm.stage_rec[s];
      rd_check(REG_RUN, {16'd0, number_before + 16'd1}, 32'h0001_FFFF, {what, ": RUN"});
      lowest = MB_NUM_STAGES;
      for (int s = 0; s < MB_NUM_STAGES; s++) begin
        rd(REG_STAGE0 + 16'(4 * s), data);
        if (data == mb_tlm_pkg::record(MB_ST_ABORTED, MB_UNIT_SEQ, MB_CODE_ABORT_RESET, 8'd0)) begin
          if (lowest == MB_NUM_STAGES) lowest = s;
        end else begin
          check(lowest == MB_NUM_STAGES && data == predicted[s], $sformatf(
                "%s: STAGE%0d is %s, expected %s or ABORTED by the reset, after the recorded stages",
                what, s, mb_tlm_pkg::record_text(data), mb_tlm_pkg::record_text(predicted[s])));
        end
      end
      note($sformatf("%s: recovered with %0d stages recorded", what, lowest));
      rd_check(REG_ABORT, mb_tlm_pkg::abort_record(number_before + 1, lowest, MB_CODE_ABORT_RESET),
               '1, {what, ": ABORT"});
      rd_check(REG_PEND, 32'h0, 32'h8000_0000, {what, ": PEND"});
      rd_check(REG_FIRST, 32'h0, '1, {what, ": FIRST"});
      rd_check(REG_PREV_RUN, 32'(number_before) | mb_tlm_pkg::port_field(tlm.prev_port), '1,
               {what, ": PREV_RUN"});
    end
  endcase
  check(err_n === 1'b1, $sformatf("%s: err_n_o low", what));
endtask
