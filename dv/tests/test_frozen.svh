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
  if (frozen_reset_q === 1'b1 && dut.rst_clk_n === 1'b0) frozen_reset_at <= cycle;
  frozen_reset_q <= dut.rst_clk_n;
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

// STAGE FAILURE AROUND A WARM RESET
// The March engine's done is forced with a failure for one cycle, on every
// cycle from three before the fall of rst_n to beyond the internal reset.
// mb_lbist is held busy, so LOGIC waits for its engine and is still
// unrecorded when the reset comes.
localparam int FROZEN_REC_FIRST = -3;
localparam int FROZEN_REC_LAST = 4;
localparam logic [7:0] FROZEN_REC_ITEM = 8'd5;
localparam logic [MB_RES_W-1:0] FROZEN_REC_FAILURE = {
  MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_FAIL, FROZEN_REC_ITEM
};

// frozen_record_trial(offset): one MEM failure, one warm reset, checked against the model
task automatic frozen_record_trial(input int offset);
  string what;
  bit reported;
  int unsigned waited;
  logic [31:0] data;
  what = $sformatf("MEM failure at edge %0d of the reset", offset);
  power_on_reset();
  engines_setup();
  reported = 1'b0;

  // MEM fails, LOGIC waits for its engine, the other stages are disabled
  tlm.stg_en = 5'b01100;
  tlm.set_parent(MB_STG_LOGIC, MB_STG_CLK);
  tlm.set_engine(MB_STG_MEM, MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_FAIL, FROZEN_REC_ITEM, 100);
  tlm.set_engine(MB_STG_LOGIC, MB_ST_PASS, MB_UNIT_LBIST, MB_CODE_NONE, 8'd0, 100);
  seq_configure();
  force dut.eng_busy[MB_ENG_LBIST] = 1'b1;
  post_start_key();
  tlm.post();
  waited = 0;
  while (dut.eng_busy[MB_ENG_MBIST] !== 1'b1 && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  check(dut.eng_busy[MB_ENG_MBIST] === 1'b1, {what, ": the March engine was not started"});
  clocks(10);

  // one edge per step as in frozen_trial
  for (int step = 1; step <= FROZEN_LEAD + FROZEN_REC_LAST + FROZEN_HOLD + FROZEN_SETTLE; step++) begin
    @(posedge clk);
    #1;
    if (step == FROZEN_LEAD + offset) begin
      force dut.eng_done[MB_ENG_MBIST] = 1'b1;
      force dut.eng_result[MB_ENG_MBIST*MB_RES_W+:MB_RES_W] = FROZEN_REC_FAILURE;
    end
    if (step == FROZEN_LEAD + offset + 1) begin
      release dut.eng_done[MB_ENG_MBIST];
      release dut.eng_result[MB_ENG_MBIST*MB_RES_W+:MB_RES_W];
      // the failure is reported in the cycle after its done
      reported = dut.rst_clk_n === 1'b1;
    end
    if (step == FROZEN_LEAD - 1) begin
      @(negedge clk);
      rst_n = 1'b0;
    end
    if (step == FROZEN_LEAD + FROZEN_HOLD) begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  end
  release dut.eng_busy[MB_ENG_LBIST];
  note($sformatf("%s: reported before the internal reset %0d", what, reported));

  // the model: a failure reported before the internal reset keeps its
  // record and FIRST, and the recovery aborts the stages after it
  tlm.interrupt(reported ? MB_STG_LOGIC : MB_STG_MEM, 1'b1);
  tlm.warm_reset();
  tlm.print_bank(what);
  check_bank(what);
  check_flt(what);

  // FIRST and the stage record name the same failure, or neither does
  rd(REG_FIRST, data);
  if (data[31]) begin
    check_eq({what, ": stage named by FIRST"}, data[2:0], MB_STG_MEM);
    rd_check(REG_STAGE0 + 16'(4 * MB_STG_MEM), mb_tlm_pkg::record(MB_ST_FAIL, MB_UNIT_MBIST,
             MB_CODE_MEM_FAIL, FROZEN_REC_ITEM), '1, {what, ": MEM record beside FIRST"});
  end
endtask

task automatic test_frozen_record();
  for (int offset = FROZEN_REC_FIRST; offset <= FROZEN_REC_LAST; offset++) frozen_record_trial(offset);
endtask
