// ONE CROSSING ON ITS OWN CLOCKS
// A spare instance of the monitor's toggle crossing, driven here alone. Its
// clocks run only during the test. The netlist has no such module, so the
// instance is left out of a gate-level run.
`ifndef MB_TB_GATE
localparam realtime XING_SRC_HALF = 5ns;
localparam realtime XING_DST_HALF = 6.5ns;

bit         xing_run;
logic       xing_src_clk;
logic       xing_dst_clk;
logic       xing_src_rst_n = 1'b0;
logic       xing_dst_rst_n = 1'b0;
logic       xing_valid = 1'b0;
logic [7:0] xing_data = '0;
wire        xing_ready;
wire        xing_ack;
wire        xing_dst_valid;
wire  [7:0] xing_dst_data;

initial begin
  xing_src_clk = 1'b0;
  forever begin
    wait (xing_run);
    #(XING_SRC_HALF) xing_src_clk = ~xing_src_clk;
  end
end

initial begin
  xing_dst_clk = 1'b0;
  forever begin
    wait (xing_run);
    #(XING_DST_HALF) xing_dst_clk = ~xing_dst_clk;
  end
end

mb_clk_xing #(
    .WIDTH(8)
) u_tb_xing (
    .src_clk    (xing_src_clk),
    .src_rst_n  (xing_src_rst_n),
    .src_valid_i(xing_valid),
    .src_data_i (xing_data),
    .src_ready_o(xing_ready),
    .src_ack_o  (xing_ack),
    .dst_clk    (xing_dst_clk),
    .dst_rst_n  (xing_dst_rst_n),
    .dst_valid_o(xing_dst_valid),
    .dst_data_o (xing_dst_data)
);

// SOURCE-SIDE MONITOR
// The request is outstanding from a taken valid to its acknowledge. An
// acknowledge with none outstanding, or ready low with none outstanding
// after the end of the reset, is an error.
bit          xing_outstanding;
bit          xing_judged;  // cleared while the source side is in reset
int unsigned xing_lone_acks;
int unsigned xing_idle_busy;
int unsigned xing_acks;

always @(posedge xing_src_clk or negedge xing_src_rst_n) begin
  if (!xing_src_rst_n) begin
    xing_outstanding <= 1'b0;
  end else if (xing_judged) begin
    if (xing_ack === 1'b1) begin
      xing_acks <= xing_acks + 1;
      if (!xing_outstanding) xing_lone_acks <= xing_lone_acks + 1;
    end
    if (!xing_outstanding && xing_ready !== 1'b1) xing_idle_busy <= xing_idle_busy + 1;
    if (xing_valid && xing_ready === 1'b1) xing_outstanding <= 1'b1;
    else if (xing_ack === 1'b1) xing_outstanding <= 1'b0;
  end
end

// DESTINATION-SIDE MONITOR
logic [7:0] xing_received[$];

always @(posedge xing_dst_clk) begin
  if (xing_dst_rst_n === 1'b1 && xing_dst_valid === 1'b1) xing_received.push_back(xing_dst_data);
end

task automatic xing_src_clocks(input int count);
  repeat (count) @(posedge xing_src_clk);
endtask

// xing_send(data): one word, valid held until taken
task automatic xing_send(input logic [7:0] data);
  @(negedge xing_src_clk);
  xing_valid = 1'b1;
  xing_data = data;
  do @(posedge xing_src_clk); while (xing_ready !== 1'b1);
  @(negedge xing_src_clk);
  xing_valid = 1'b0;
endtask

// xing_reset(source, destination): the chosen sides in reset for eight
// source cycles, asserted at once and released at a clock's falling edge
task automatic xing_reset(input bit source, input bit destination);
  if (source) begin
    xing_judged = 1'b0;
    xing_src_rst_n = 1'b0;
  end
  if (destination) xing_dst_rst_n = 1'b0;
  xing_src_clocks(8);
  if (destination) begin
    @(negedge xing_dst_clk);
    xing_dst_rst_n = 1'b1;
  end
  if (source) begin
    @(negedge xing_src_clk);
    xing_src_rst_n = 1'b1;
    xing_judged = 1'b1;
  end
endtask

// xing_transfer(what, data): a clean transfer after the crossing has settled
task automatic xing_transfer(input string what, input logic [7:0] data);
  int unsigned acks;
  xing_received.delete();
  acks = xing_acks;
  xing_send(data);
  xing_src_clocks(24);
  check_eq({what, ": acknowledges of the transfer"}, xing_acks - acks, 1);
  check_eq({what, ": words received"}, xing_received.size(), 1);
  if (xing_received.size() != 0) check_eq({what, ": word received"}, xing_received[0], data);
  check(!xing_outstanding, {what, ": request still outstanding"});
endtask

task automatic test_clk_xing_lone_ack();
  int false_words;
  false_words = 0;
  xing_run = 1'b1;
  xing_judged = 1'b0;
  xing_src_clocks(4);
  xing_reset(1'b1, 1'b1);
  xing_src_clocks(4);
  xing_transfer("xing: first", 8'hA5);

  // Both sides reset at every source cycle of a transfer: the case the
  // monitor relies on. Nothing is delivered or acknowledged after the
  // reset except the next clean transfer.
  for (int phase = 0; phase < 12; phase++) begin
    string what;
    what = $sformatf("xing: both reset %0d cycles after the send", phase);
    xing_send(8'(16 + phase));
    xing_src_clocks(phase);
    xing_reset(1'b1, 1'b1);
    xing_received.delete();
    xing_src_clocks(24);
    check_eq({what, ": words received after the reset"}, xing_received.size(), 0);
    xing_transfer(what, 8'(64 + phase));
  end

  // The source side alone reset at every cycle of a transfer and after it.
  // The destination's acknowledge toggle is then left standing and reaches
  // the source with no request outstanding, so it must be ignored. Only the
  // source side is judged, because the destination sees a false toggle of
  // the request.
  for (int phase = 0; phase < 16; phase++) begin
    string what;
    int delivered;
    what = $sformatf("xing: source reset %0d cycles after the send", phase);
    xing_received.delete();
    xing_send(8'(128 + phase));
    xing_src_clocks(phase);
    delivered = xing_received.size();
    xing_reset(1'b1, 1'b0);
    xing_src_clocks(24);
    false_words += xing_received.size() - delivered;
    xing_transfer(what, 8'(192 + phase));
  end
  note($sformatf("xing: %0d false words after a source reset, each answered by a lone acknowledge",
                 false_words));
  check(false_words != 0, "xing: no source reset left an acknowledge standing");

  check_eq("xing: acknowledges with no request outstanding", xing_lone_acks, 0);
  check_eq("xing: source cycles not ready with no request outstanding", xing_idle_busy, 0);
  xing_run = 1'b0;
endtask

// HANDSHAKE RESET ACROSS A LOSS EVENT
// The monitor's handshake reset of clk_lone_reset, placed at each clk_ref
// cycle from the send of the event to beyond its acknowledge. The event is
// delivered once or, if it reached mb_flt before the reset but its
// acknowledge did not reach the core, twice. It is never lost.
task automatic clk_lone_case(input int delay, output int early, output int total);
  int child;
  bit forced;
  bit done;
  child = (BUILD == 1) ? 1 : 2;
  clkm_reset(1'b1);
  if (BUILD == 1) begin
    clk_model.set_cfg(1, 32'h07);
    clk_model.ready[1] = 1536;
    clk_model.lock[1]  = 1024;
  end
  clkm_program();
  clkm_plan_sources();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clkm_model_plain();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait("lone sweep: first stage");

  early = 0;
  total = 0;
  forced = 1'b0;
  done = 1'b0;
  clkm_stop(child);
  @(posedge dut.u_clk.u_core.evt_busy_q);
  fork
    begin
      ref_clocks(delay);
      #1ns;
      forced = 1'b1;
      force dut.u_clk.rst_both_n = 1'b0;
      repeat (12) @(posedge clk);
      release dut.u_clk.rst_both_n;
      ref_clocks(200);
      done = 1'b1;
    end
    while (!done) begin
      @(posedge clk);
      if (dut.u_clk.flt_evt_o[0] === 1'b1) begin
        total++;
        if (!forced) early++;
        check_eq($sformatf("lone sweep %0d: event item", delay), dut.u_clk.flt_item_o[7:0],
                 8'(child));
      end
    end
  join
endtask

task automatic test_clk_lone_sweep();
  for (int delay = 0; delay < 8; delay++) begin
    int early;
    int total;
    clk_lone_case(delay, early, total);
    note($sformatf("lone sweep %0d: %0d loss events, %0d before the reset", delay, total, early));
    check(total >= 1, $sformatf("lone sweep %0d: the loss event was lost", delay));
    check(early <= 1 && total <= early + 1, $sformatf(
          "lone sweep %0d: %0d loss events, %0d of them before the reset", delay, total, early));
  end
endtask

`else
task automatic test_clk_lone_sweep();
  $fatal(1, "clk_lone_sweep forces a reset inside the RTL and does not run on a netlist");
endtask

task automatic test_clk_xing_lone_ack();
  $fatal(1, "clk_xing_lone_ack drives a crossing of the RTL and does not run on a netlist");
endtask
`endif
