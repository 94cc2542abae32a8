// FATAL EVENTS AROUND A WARM RESET
// One fatal event is forced at the fault-collector inputs for one cycle, on
// every cycle from three before the fall of rst_n to beyond the internal reset.
localparam int FROZEN_FIRST = -3;  // event cycle, counted from the first edge after the fall
localparam int FROZEN_LAST = 8;
localparam int FROZEN_LEAD = 4;  // edges from the start of a trial to the fall of rst_n
localparam int FROZEN_HOLD = 8;  // cycles of rst_n low
localparam int FROZEN_SETTLE = 24;
localparam logic [7:0] FROZEN_ITEM = 8'd2;
localparam int FROZEN_CLEAR_LIMIT = 1100;  // above the reset value of MIN_ACT

longint unsigned frozen_reset_at;  // first edge with the internal warm reset asserted
logic            frozen_reset_q;

always @(posedge clk) begin
  if (frozen_reset_q === 1'b1 && dut.rst_clk_n === 1'b0) frozen_reset_at = cycle;
  frozen_reset_q = dut.rst_clk_n;
end

// frozen_drive(source, on): forces one fatal source's event, cause, code and item
task automatic frozen_drive(input int source, input bit on);
  case (source)
    MB_SRC_LOGIC:
    if (on) begin
      force dut.flt_evt[MB_SRC_LOGIC] = 1'b1;
      force dut.flt_cause[MB_SRC_LOGIC] = 1'b1;
      force dut.flt_code[8*MB_SRC_LOGIC+:8] = MB_CODE_LB_MISR;
      force dut.flt_item[8*MB_SRC_LOGIC+:8] = FROZEN_ITEM;
    end else begin
      release dut.flt_evt[MB_SRC_LOGIC];
      release dut.flt_cause[MB_SRC_LOGIC];
      release dut.flt_code[8*MB_SRC_LOGIC+:8];
      release dut.flt_item[8*MB_SRC_LOGIC+:8];
    end
    default:
    if (on) begin
      force dut.flt_evt[MB_SRC_MEM] = 1'b1;
      force dut.flt_cause[MB_SRC_MEM] = 1'b1;
      force dut.flt_code[8*MB_SRC_MEM+:8] = MB_CODE_MEM_FAIL;
      force dut.flt_item[8*MB_SRC_MEM+:8] = FROZEN_ITEM;
    end else begin
      release dut.flt_evt[MB_SRC_MEM];
      release dut.flt_cause[MB_SRC_MEM];
      release dut.flt_code[8*MB_SRC_MEM+:8];
      release dut.flt_item[8*MB_SRC_MEM+:8];
    end
  endcase
endtask

// frozen_wait_err_high(): the minimum-active time may have restarted at its reset value
task automatic frozen_wait_err_high();
  int unsigned waited;
  waited = 0;
  while (err_n !== 1'b1 && waited < FROZEN_CLEAR_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  clocks(2);
endtask

// frozen_trial(source, offset): one event, one warm reset, checked against the model
task automatic frozen_trial(input int source, input int offset);
  string what;
  logic [7:0] code;
  longint unsigned event_at;
  longint unsigned fall_at;
  int unsigned err_high;
  bit in_reset;
  bit recorded;
  logic [31:0] data;
  what = $sformatf("source %0d, event at edge %0d of the reset", source, offset);
  code = (source == MB_SRC_LOGIC) ? MB_CODE_LB_MISR : MB_CODE_MEM_FAIL;
  power_on_reset();
  wr(FLT_MIN_ACT, 32'd2);
  frozen_reset_at = 0;
  err_high = 0;
  in_reset = 1'b0;
  event_at = 0;
  fall_at = 0;

  // one edge per step: rst_n falls after edge FROZEN_LEAD - 1, the event
  // is presented from edge FROZEN_LEAD + offset for one cycle
  for (int step = 1; step <= FROZEN_LEAD + FROZEN_LAST + FROZEN_HOLD + FROZEN_SETTLE; step++) begin
    @(posedge clk);
    #1;
    if (step == FROZEN_LEAD + offset) begin
      in_reset = dut.rst_clk_n !== 1'b1;
      event_at = cycle;
      frozen_drive(source, 1'b1);
    end
    if (step == FROZEN_LEAD + offset + 1) frozen_drive(source, 1'b0);
    if (event_at != 0 && !in_reset && cycle > event_at + 3 && err_n !== 1'b0) err_high++;
    if (step == FROZEN_LEAD - 1) begin
      @(negedge clk);
      rst_n = 1'b0;
      fall_at = cycle;
    end
    if (step == FROZEN_LEAD + FROZEN_HOLD) begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  end
  check(frozen_reset_at != 0, {what, ": no internal warm reset seen"});
  if (offset == 0) figure($sformatf("frozen_rst_n_fall_to_internal_reset_edges_src%0d", source),
                          frozen_reset_at - fall_at);

  // the model: an event before the internal reset asserts reaches the retained status
  if (!in_reset) tlm.flt_event(source, code, FROZEN_ITEM);
  tlm.warm_reset();
  rd(FLT_STATUS, data);
  recorded = data[source];
  if (in_reset) begin
    // inside the internal reset the sources are held, so only consistency is asked
    note($sformatf("%s: inside the internal reset, status bit %0d", what, recorded));
    check(err_n === !recorded, {what, ": err_n_o disagrees with the fatal status"});
    wr(FLT_STATUS, 32'h1 << source);
    frozen_wait_err_high();
    check(err_n === 1'b1, {what, ": err_n_o low after the clear"});
    return;
  end
  check(recorded === 1'b1, {what, ": fatal event lost across the warm reset"});
  check_eq({what, ": cycles with err_n_o high after the event"}, err_high, 0);
  check_flt(what);

  // the status clears once the cause is gone
  wr(FLT_STATUS, 32'h1 << source);
  tlm.flt_clear(16'(1) << source);
  frozen_wait_err_high();
  check_flt({what, ", cleared"});
endtask

task automatic test_frozen_fatal();
  int sources[2] = '{MB_SRC_LOGIC, MB_SRC_MEM};
  foreach (sources[i]) begin
    for (int offset = FROZEN_FIRST; offset <= FROZEN_LAST; offset++) frozen_trial(sources[i], offset);
  end
endtask
