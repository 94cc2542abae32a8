// ADC ownership and engine handshake of the supply digest.
module mb_sup_chk #(
    parameter int NRAIL = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       busy,
    input logic       done,
    input logic [2:0] status,
    input logic [2:0] adc_chan,
    input logic       adc_start,
    input logic       adc_done,
    input logic       timeout,
    input logic       conv_run,
    input logic [1:0] flt_evt,
    input logic [1:0] flt_cause,
    input logic       evaluate
);

  localparam logic [2:0] ST_PASS = 3'd1;
  localparam logic [2:0] ST_FAIL = 3'd2;
  localparam logic [2:0] ST_ABORTED = 3'd5;

  // The reset clears the checker's own state and also gates the properties,
  // which Verilator reports as a mixed use.
  /* verilator lint_off SYNCASYNCNET */

  // CONVERSION IN FLIGHT
  logic in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 1'b0;
    end else if (adc_start) begin
      in_flight_q <= 1'b1;
    end else if (adc_done || timeout) begin
      in_flight_q <= 1'b0;
    end
  end

  a_one_conversion :
  assert property (@(posedge clk) disable iff (!rst_n) adc_start |-> !in_flight_q);

  a_start_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) adc_start |=> !adc_start);

  a_channel_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) adc_start |-> int'(adc_chan) < NRAIL);

  a_channel_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (in_flight_q && !adc_start) |-> $stable(
      adc_chan
  ));

  a_run_owns_adc :
  assert property (@(posedge clk) disable iff (!rst_n) (adc_start && busy) |-> conv_run);

  // ENGINE HANDSHAKE
  a_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_busy_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) (busy && !done) |=> busy);

  a_quiet_adc_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (!in_flight_q && !adc_start));

  a_result_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> (status == ST_PASS || status == ST_FAIL || status == ST_ABORTED));

  // FAULT SOURCES
  // The supply cause falls only after an evaluation has brought the last
  // rail back, or after an event that had no rail out behind it.
  logic cause_q;
  logic evaluate_q;
  logic event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q    <= 1'b0;
      evaluate_q <= 1'b0;
      event_q    <= 1'b0;
    end else begin
      cause_q    <= flt_cause[0];
      evaluate_q <= evaluate;
      event_q    <= flt_evt[0];
    end
  end

  a_timeout_holds_cause :
  assert property (@(posedge clk) disable iff (!rst_n) timeout |=> flt_cause[0]);

  a_cause_falls_on_evaluation :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cause_q && !flt_cause[0]) |-> (evaluate_q || event_q));

  a_cause_with_event :
  assert property (@(posedge clk) disable iff (!rst_n) (flt_evt & ~flt_cause) == 2'b00);

  // COVERAGE
  c_start_during_monitor :
  cover property (@(posedge clk) disable iff (!rst_n) start && in_flight_q);

  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) timeout);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mb_sup mb_sup_chk #(
    .NRAIL(NRAIL)
) u_mb_sup_chk (
    .clk      (clk),
    .rst_n    (rst_clk_n),
    .start    (start_i),
    .busy     (busy_o),
    .done     (done_o),
    .status   (result_o[22:20]),
    .adc_chan (adc_chan_o),
    .adc_start(adc_start_o),
    .adc_done (adc_done_i),
    .timeout  (sup_timeout),
    .conv_run (sup_conv_run_q),
    .flt_evt  (flt_evt_o),
    .flt_cause(flt_cause_o),
    .evaluate (div_valid)
);
