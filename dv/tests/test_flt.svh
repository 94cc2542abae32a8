// WRITE-ONE-TO-CLEAR AGAINST AN EVENT IN THE SAME CYCLE
task automatic test_flt_w1c();
  logic [31:0] data;
  longint unsigned access_cycle;
  longint unsigned clear_cycle;
  longint unsigned event_cycle;
  bit aligned;

  power_on_reset();
  engines_setup();

  // access event timing, for the record
  wr(FLT_FIRST, 32'h8000_0000);
  apb.write_err(SEQ_WDOG0, 32'h1, PROT_USER, data[0]);
  access_cycle = cycle;
  rd(FLT_FIRST_TIME, data);
  figure("access_event_after_access_cycle", flt_cycle(data) - access_cycle);
  wr(FLT_STATUS, 32'h1 << MB_SRC_ACCESS);
  wr(REG_STATUS, 32'h1 << ST_ACCESS_ERR);

  // a software LBIST that never ends makes every further LBIST key a BUSY event
  run_key(MB_TGT_LBIST);
  clocks(8);
  aligned = 1'b0;
  for (int gap = 0; gap < 4; gap++) begin
    wr(FLT_STATUS, 32'h1 << MB_SRC_BUSY);
    wr(FLT_FIRST, 32'h8000_0000);
    clocks(4);
    rd_check(FLT_STATUS, 32'h0, 32'h1 << MB_SRC_BUSY, "BUSY status before the sweep step");

    run_key(MB_TGT_LBIST);
    access_cycle = cycle;
    apb.idle(gap);
    wr(FLT_STATUS, 32'h1 << MB_SRC_BUSY);
    clear_cycle = cycle;

    rd(FLT_FIRST, data);
    check_eq("FIRST after a refused LBIST key", data, {
             1'b1, 7'd0, 8'(MB_TGT_LBIST), MB_CODE_BUSY, 4'd0, 4'(MB_SRC_BUSY)});
    rd(FLT_FIRST_TIME, data);
    event_cycle = flt_cycle(data);
    if (gap == 0) figure("busy_event_after_key_access_cycle", event_cycle - access_cycle);
    rd(FLT_STATUS, data);
    if (clear_cycle == event_cycle) aligned = 1'b1;
    note($sformatf(
         "gap %0d: clear in cycle %0d, event in cycle %0d, status %b",
         gap,
         clear_cycle,
         event_cycle,
         data[MB_SRC_BUSY]
         ));
    check(data[MB_SRC_BUSY] === (clear_cycle <= event_cycle), $sformatf(
          "BUSY status %b after a clear %0d cycles after its event",
          data[MB_SRC_BUSY],
          $signed(
              clear_cycle - event_cycle
          )
          ));
  end
  check(aligned, "no sweep step put the clear in the event cycle");

  // the same rule in the status register of window 0
  wr(REG_STATUS, 32'h1 << ST_BUSY_REFUSED);
  for (int gap = 0; gap < 3; gap++) begin
    wr(REG_STATUS, 32'h1 << ST_BUSY_REFUSED);
    wr(FLT_FIRST, 32'h8000_0000);
    run_key(MB_TGT_LBIST);
    apb.idle(gap);
    wr(REG_STATUS, 32'h1 << ST_BUSY_REFUSED);
    clear_cycle = cycle;
    rd(FLT_FIRST_TIME, data);
    event_cycle = flt_cycle(data);
    rd(REG_STATUS, data);
    note($sformatf(
         "window 0 gap %0d: clear %0d cycles after the fault event, BUSY_REFUSED %b",
         gap,
         $signed(
             clear_cycle - event_cycle
         ),
         data[ST_BUSY_REFUSED]
         ));
    if (clear_cycle > event_cycle + 1) begin
      check(data[ST_BUSY_REFUSED] === 1'b0, "BUSY_REFUSED survived a later clear");
    end
    if (clear_cycle < event_cycle) begin
      check(data[ST_BUSY_REFUSED] === 1'b1, "BUSY_REFUSED lost to an earlier clear");
    end
  end
endtask

// SAFETY ERROR OUTPUT AND INTERRUPT
// Waits for the monitor to see err_n_o change to level, so that its
// err_fall_cycle or err_rise_cycle belongs to this change.
task automatic wait_err_n(input logic level, input int unsigned limit, input string what);
  int unsigned waited;
  int unsigned count_before;
  count_before = level ? err_rises : err_falls;
  waited = 0;
  while ((level ? err_rises : err_falls) == count_before && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check((level ? err_rises : err_falls) != count_before, $sformatf(
        "%s: err_n_o not %b after %0d cycles", what, level, waited));
endtask

task automatic test_flt_err();
  localparam int unsigned MIN_ACT = 40;
  localparam int unsigned MEM_LIMIT = 50;
  logic [31:0] data;
  longint unsigned event_cycle;
  longint unsigned clear_cycle;
  int unsigned rises_before;
  bit done;

  power_on_reset();
  engines_setup();
  wr(FLT_MIN_ACT, MIN_ACT);
  tlm.stg_en = 5'b00100;
  tlm.wdog[MB_STG_MEM] = MEM_LIMIT;
  seq_configure();

  // watchdog failure of the missing memory engine is the fatal source
  post_start_key();
  tlm.post();
  wait_err_n(1'b0, MEM_LIMIT + mb_tlm_pkg::ABORT_TIMEOUT + 200, "watchdog fault");
  wait_post_done(200, done);
  check(done, "POST did not finish");
  rd(FLT_FIRST, data);
  check_eq("flt FIRST", data, tlm.flt_first);
  rd(FLT_FIRST_TIME, data);
  event_cycle = flt_cycle(data);
  figure("err_n_latency_cycles", err_fall_cycle - event_cycle);
  check(err_fall_cycle - event_cycle <= 4, $sformatf(
        "err_n_o fell %0d cycles after the fatal event", err_fall_cycle - event_cycle));
  check(err_fall_cycle - event_cycle == 2, "err_n_o latency differs from the two edges specified");
  check_flt("watchdog fault");
  figure("post_wdog_cycles", post_done_cycle - post_start_cycle);
  check(
      post_done_cycle - post_start_cycle >= tlm.post_min &&
        post_done_cycle - post_start_cycle <= tlm.post_max,
      $sformatf(
      "POST took %0d cycles, model allows %0d to %0d",
      post_done_cycle - post_start_cycle,
      tlm.post_min,
      tlm.post_max
      ));

  // an early clear holds the output for the minimum active time
  wr(FLT_STATUS, 32'h1 << MB_SRC_WDOG);
  tlm.flt_clear(16'h1 << MB_SRC_WDOG);
  wait_err_n(1'b1, MIN_ACT + 20, "minimum active time");
  figure("err_n_active_cycles", err_rise_cycle - err_fall_cycle);
  check(
      err_rise_cycle - err_fall_cycle >= MIN_ACT && err_rise_cycle - err_fall_cycle <= MIN_ACT + 1,
      $sformatf(
      "err_n_o low for %0d cycles with MIN_ACT %0d", err_rise_cycle - err_fall_cycle, MIN_ACT));
  check_flt("after the clear");

  // a warm reset keeps the fatal status and the error
  post_start_key();
  tlm.post();
  wait_err_n(1'b0, MEM_LIMIT + mb_tlm_pkg::ABORT_TIMEOUT + 200, "second watchdog fault");
  wait_post_done(200, done);
  clocks(MIN_ACT + 20);
  rises_before = err_rises;
  warm_reset();
  clocks(20);
  check(err_rises == rises_before, "err_n_o rose during or after the warm reset");
  rd_check(FLT_ERR, 32'h0, '1, "flt ERR after warm reset");
  check_flt("after warm reset");

  // interrupt enables of window 2
  check(irq === 1'b0, "irq_o high with every enable clear");
  wr(FLT_IRQ_EN, 32'h1 << MB_SRC_WDOG);
  clocks(2);
  check(irq === 1'b1, "irq_o low with an enabled fatal status bit");

  // the clear after the warm reset releases the error
  wr(FLT_STATUS, 32'h1 << MB_SRC_WDOG);
  clear_cycle = cycle;
  tlm.flt_clear(16'h1 << MB_SRC_WDOG);
  wait_err_n(1'b1, 20, "clear after warm reset");
  figure("w1c_to_err_n_rise_cycles", err_rise_cycle - clear_cycle);
  check(err_rise_cycle - clear_cycle <= 4, "err_n_o slow to rise after the clear");
  clocks(2);
  check(irq === 1'b0, "irq_o high after the enabled bit cleared");
  check_flt("after the final clear");

  // interrupt enables of window 0
  apb.write_err(SEQ_WDOG0, 32'h1, PROT_USER, data[0]);
  tlm.flt_event(MB_SRC_ACCESS, MB_CODE_ACCESS, 8'(MB_WIN_SEQ));
  clocks(2);
  check(irq === 1'b0, "irq_o high with the access bits not enabled");
  wr(REG_IRQ_EN, 32'h1 << ST_ACCESS_ERR);
  clocks(2);
  check(irq === 1'b1, "irq_o low with STATUS.ACCESS_ERR enabled");
  wr(REG_STATUS, 32'h1 << ST_ACCESS_ERR);
  clocks(2);
  check(irq === 1'b0, "irq_o high after STATUS.ACCESS_ERR cleared");
  wr(FLT_IRQ_EN, 32'h1 << MB_SRC_ACCESS);
  clocks(2);
  check(irq === 1'b1, "irq_o low with flt STATUS.ACCESS enabled");
  wr(FLT_STATUS, 32'h1 << MB_SRC_ACCESS);
  tlm.flt_clear(16'h1 << MB_SRC_ACCESS);
  clocks(2);
  check(irq === 1'b0, "irq_o high after flt STATUS.ACCESS cleared");
  check_flt("interrupts");
endtask
