// Register traffic for the reset tests. It writes and reads back the
// watchdog limits, which every reset returns to their defaults.
logic [31:0] traffic_value[MB_NUM_STAGES];
longint unsigned traffic_done_cycle[MB_NUM_STAGES];
bit traffic_stop;

localparam logic [31:0] WDOG_DEFAULT[MB_NUM_STAGES] = '{
    32'd32_768,
    32'd8_192,
    32'd786_432,
    32'd2_097_152,
    32'd1_048_576
};

task automatic register_traffic();
  logic [31:0] data;
  logic err;
  int s;
  int unsigned count;
  count = 0;
  while (!traffic_stop) begin
    s = count % MB_NUM_STAGES;
    traffic_value[s] = 32'(24'h00_1000 + count);
    apb.write_err(SEQ_WDOG0 + 16'(4 * s), traffic_value[s], PROT_PRIV, err);
    traffic_done_cycle[s] = cycle;
    apb.read(SEQ_WDOG0 + 16'(4 * s), data, err);
    count++;
  end
endtask

// After a reset in mid-traffic, a limit holds its default unless a write to
// it completed after the reset input had risen again.
task automatic check_traffic_after(input longint unsigned release_cycle, input string when);
  for (int s = 0; s < MB_NUM_STAGES; s++) begin
    logic [31:0] expected;
    expected = (traffic_done_cycle[s] > release_cycle) ? traffic_value[s] : WDOG_DEFAULT[s];
    rd_check(SEQ_WDOG0 + 16'(4 * s), expected, '1, $sformatf("%s: WDOG%0d", when, s));
  end
endtask

// The first transfer after the reset input rises may wait but must be served.
task automatic first_cycle_access(input string when);
  logic [31:0] data;
  logic err;
  apb.check_timing = 1'b0;
  apb.read(REG_ID, data, err);
  figure({when, "_first_access_cycles"}, apb.last_cycles);
  check(err === 1'b0, {when, ": first access after reset got PSLVERR"});
  check_eq({when, ": first access after reset"}, data, {ID_VALUE_HIGH[31:8], 8'(BUILD)});
  wr(SEQ_WDOG0, 32'h55);
  apb.check_timing = 1'b1;
  rd_check(SEQ_WDOG0, 32'h55, '1, {when, ": write right after reset"});
  wr(SEQ_WDOG0, WDOG_DEFAULT[0]);
endtask

// Which APB phase each reset hit, for the cover points.
int unsigned reset_hit_idle;
int unsigned reset_hit_write;
int unsigned reset_hit_read;

task automatic note_reset_hit();
  if (psel !== 1'b1) reset_hit_idle++;
  else if (pwrite === 1'b1) reset_hit_write++;
  else reset_hit_read++;
endtask

task automatic report_reset_hits(input string prefix);
  figure({prefix, "_reset_in_idle"}, reset_hit_idle);
  figure({prefix, "_reset_in_write"}, reset_hit_write);
  figure({prefix, "_reset_in_read"}, reset_hit_read);
  check(reset_hit_write != 0 && reset_hit_read != 0, {
        prefix, ": resets did not hit both a write and a read"});
endtask

// WARM RESET ALONE IN MID-TRAFFIC
task automatic test_reset_warm_traffic();
  longint unsigned release_cycle;
  bit done;

  power_on_reset();
  engines_setup();

  // a finished POST leaves records that the warm reset must keep
  tlm.stg_en = 5'b00000;
  seq_configure();
  post_start_key();
  tlm.post();
  wait_post_done(200, done);

  for (int round = 0; round < 4; round++) begin
    traffic_stop = 1'b0;
    foreach (traffic_done_cycle[s]) traffic_done_cycle[s] = 0;
    apb.check_timing = 1'b0;
    fork
      register_traffic();
      begin
        clocks(17 + 7 * round + seed % 7);
        @(negedge clk);
        note_reset_hit();
        rst_n = 1'b0;
        clocks(4 + round);
        @(negedge clk);
        rst_n = 1'b1;
        release_cycle = cycle;
        tlm.warm_reset();
        clocks(20);
        traffic_stop = 1'b1;
      end
    join
    apb.check_timing = 1'b1;
    check_traffic_after(release_cycle, $sformatf("warm reset %0d", round));
  end
  check_bank("after warm resets in traffic");
  report_reset_hits("warm");

  // an access set up in the first cycle after the reset input rises
  @(negedge clk);
  rst_n = 1'b0;
  clocks(5);
  @(negedge clk);
  rst_n = 1'b1;
  tlm.warm_reset();
  @(posedge clk);
  first_cycle_access("warm");
  check_bank("after the first-cycle access");
  check_flt("end of reset_warm_traffic");
endtask

// POWER-ON RESET ALONE IN MID-TRAFFIC
task automatic test_reset_por_traffic();
  bit done;

  power_on_reset();
  engines_setup();
  tlm.stg_en = 5'b00000;
  seq_configure();
  post_start_key();
  tlm.post();
  wait_post_done(200, done);

  for (int round = 0; round < 3; round++) begin
    traffic_stop = 1'b0;
    foreach (traffic_done_cycle[s]) traffic_done_cycle[s] = 0;
    apb.check_timing = 1'b0;
    fork
      register_traffic();
      begin
        clocks(23 + 3 * round + seed % 5);
        @(negedge clk);
        note_reset_hit();
        rst_ret_n = 1'b0;
        clocks(3 + round);
        @(negedge clk);
        rst_ret_n = 1'b1;
        tlm.power_on_reset();
        clocks(20);
        traffic_stop = 1'b1;
      end
    join
    apb.check_timing = 1'b1;
    // A transfer held across a power-on reset has no defined outcome, so
    // only the bank is checked here.
    check_bank($sformatf("power-on reset %0d", round));
    wr(SEQ_WDOG0, 32'h77);
    rd_check(SEQ_WDOG0, 32'h77, '1, "write after power-on reset");
  end

  report_reset_hits("por");

  // an access set up in the first cycle after the power-on reset rises
  @(negedge clk);
  rst_ret_n = 1'b0;
  clocks(5);
  @(negedge clk);
  rst_ret_n = 1'b1;
  tlm.power_on_reset();
  @(posedge clk);
  first_cycle_access("por");
  check_bank("after the first-cycle access");
  check_flt("end of reset_por_traffic", 1'b0);
endtask

// EVERY CONTROL OUTPUT KNOWN AFTER RESET, FROM AN UNKNOWN OR RANDOM START
task automatic check_outputs_known(input string when);
  check(!$isunknown(pready), {when, ": pready_o unknown"});
  check(!$isunknown(pslverr), {when, ": pslverr_o unknown"});
  check(!$isunknown(prdata), {when, ": prdata_o unknown"});
  check(!$isunknown({haddr, htrans, hburst, hsize, hwrite, hmastlock, hprot, hwdata}), {
        when, ": AHB outputs unknown"});
  check(!$isunknown({adc_chan, adc_start}), {when, ": ADC outputs unknown"});
  check(!$isunknown(fallback_req), {when, ": fallback_req_o unknown"});
  check(!$isunknown({scan_in, scan_en, cg_en, test_mode}), {when, ": scan outputs unknown"});
  check(!$isunknown({iso_req, clamp, dom_rst_n}), {when, ": isolation outputs unknown"});
  check(!$isunknown({fn_ready, fn_rvalid}), {when, ": functional port controls unknown"});
  check(!$isunknown({ram_cs, ram_we}), {when, ": macro controls unknown"});
  check(!$isunknown(rts_busy), {when, ": rts_busy_o unknown"});
  check(!$isunknown({post_done, post_pass, clk_degraded, err_n, irq}), {
        when, ": status outputs unknown"});
endtask

task automatic test_xstart();
  logic [31:0] data;

  // outputs before any reset are whatever the start state gives
  clocks(3);
  note($sformatf("before reset: err_n_o %b post_done_o %b pready_o %b", err_n, post_done, pready));
  rst_ret_n = 1'b0;
  rst_n = 1'b0;
  #1;
  check(err_n === 1'b0, "err_n_o not low during the power-on reset");
  clocks(2);
  check_outputs_known("in power-on reset");
  @(negedge clk);
  rst_ret_n = 1'b1;
  rst_n = 1'b1;
  tlm.power_on_reset();
  clocks(20);
  check_outputs_known("after power-on reset");
  for (int m = 0; m < MB_NMEM; m++) check(ram_cs[m] === 1'b0, "a macro selected after reset");
  rd_check(REG_ID, {ID_VALUE_HIGH[31:8], 8'(BUILD)}, '1, "ID from the random start");
  check_bank("random start");
  check_flt("random start");

  // a warm reset from that state
  warm_reset();
  check_outputs_known("after warm reset");
  rd(REG_RUN, data);
  check_eq("RUN after warm reset", data, 32'h0);
endtask

// BANK CLEAR KEY AGAINST A WARM RESET AT EACH OFFSET
// Offset is the cycle in which rst_n falls, counted from the clear's setup
// cycle. The freeze rises two edges after rst_n falls, so at one offset the
// access cycle lands in the freeze and the clear must be dropped, while a
// clear held off before its setup is served after the reset.
task automatic test_reset_warm_key();
  logic [31:0] run_word;
  bit done;
  bit cleared;
  int unsigned clears;
  int unsigned keeps;

  power_on_reset();
  engines_setup();
  tlm.stg_en = 5'b00000;
  clears = 0;
  keeps = 0;
  for (int offset = -4; offset < 4; offset++) begin
    seq_configure();
    post_start_key();
    tlm.post();
    wait_post_done(200, done);
    check(done, "POST before the clear did not finish");

    // the clear is either taken whole or not at all
    apb.check_timing = 1'b0;
    fork
      begin
        if (offset < 0) clocks(-offset);
        wr(REG_BANK_CLR, 32'hA);
      end
      begin
        if (offset > 0) clocks(offset);
        @(negedge clk);
        rst_n = 1'b0;
        clocks(5);
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    clocks(12);
    apb.check_timing = 1'b1;
    tlm.warm_reset();
    tlm.stg_en = 5'b00000;
    rd(REG_RUN, run_word);
    cleared = (run_word[15:0] == 0);
    if (cleared) begin
      clears++;
      tlm.bank_clear();
    end else begin
      keeps++;
    end
    note($sformatf(
         "rst_n falls at offset %0d from the clear's setup: bank %s",
         offset,
         cleared ? "cleared" : "kept"
         ));
    check_bank($sformatf("clear with reset at offset %0d", offset));
  end
  figure("bank_clear_taken", clears);
  figure("bank_clear_dropped", keeps);
  check(clears != 0, "no clear was taken in the sweep");
  check(keeps != 0, "no clear had its access cycle inside the freeze");
endtask
