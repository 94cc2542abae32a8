// Handshake and invariant assertions of the clock monitor.
module mb_clk_chk #(
    parameter int NCLK = 4,
    parameter int NREG = 1 + 4 * NCLK
) (
    input logic               clk,
    input logic               rst_clk_n,
    input logic               clk_ref,
    input logic               rst_ref_n,
    input logic               rst_ret_ref_n,
    input logic               start_i,
    input logic               abort_i,
    input logic               busy_o,
    input logic               done_o,
    input logic [       22:0] result_o,
    input logic [        2:0] flt_evt_o,
    input logic [        2:0] flt_cause_o,
    input logic               clk_fatal_ref_o,
    input logic               fallback_req_o,
    input logic [   NCLK-1:0] mon_is_fail,
    input logic [   NCLK-1:0] mon_is_busy,
    input logic [        2:0] core_run_q,
    input logic               core_commit,
    input logic               src_fail,
    input logic               src_mon,
    input logic               sticky,
    input logic               load_send,
    input logic [       37:0] load_data,
    input logic               start_sent,
    input logic [NREG*32-1:0] reg_word_q,
    input logic               load_arrive
);

  localparam logic [2:0] RUN_IDLE = 3'd0;
  localparam logic [2:0] RUN_VALID = 3'd2;
  localparam logic [2:0] RUN_ACTIVE = 3'd3;
  localparam logic [2:0] ST_PASS = 3'd1;
  localparam logic [2:0] ST_ABORTED = 3'd5;

  // ENGINE HANDSHAKE
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_clk_n) done_o |=> !done_o);

  a_done_in_busy :
  assert property (@(posedge clk) disable iff (!rst_clk_n) done_o |-> busy_o);

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_clk_n) start_i && !busy_o |=> busy_o);

  a_busy_holds :
  assert property (@(posedge clk) disable iff (!rst_clk_n) busy_o && !done_o |=> busy_o);

  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_clk_n) done_o |=> !busy_o);

  a_result_status :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      done_o |-> (result_o[22:20] >= ST_PASS) && (result_o[22:20] <= ST_ABORTED));

  // REGISTER LOAD
  // A run loads the words as they were in its first busy cycle, so a write
  // in a busy cycle reaches the core only after done.
  logic               busy_q;
  logic [NREG*32-1:0] run_words_q;
  logic [NREG*32-1:0] run_words;
  logic [       31:0] load_word;
  logic [        4:0] load_idx;

  always_ff @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_o;
      if (busy_o && !busy_q) run_words_q <= reg_word_q;
    end
  end

  assign run_words = (busy_o && !busy_q) ? reg_word_q : run_words_q;
  assign load_word = load_data[31:0];
  assign load_idx  = load_data[36:32];

  a_load_word_idle :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      load_send && !busy_o |-> load_word == reg_word_q[load_idx*32+:32]);

  a_load_word_run :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      load_send && busy_o |-> load_word == run_words[load_idx*32+:32]);

  a_no_word_after_start :
  assert property (@(posedge clk) disable iff (!rst_clk_n) load_send |-> !start_sent);

  // FAULT EVENTS
  a_cause_with_fail_evt :
  assert property (@(posedge clk) disable iff (!rst_clk_n) flt_evt_o[0] |-> flt_cause_o[0]);

  a_cause_with_drift_evt :
  assert property (@(posedge clk) disable iff (!rst_clk_n) flt_evt_o[1] |-> flt_cause_o[1]);

  a_cause_with_cfg_evt :
  assert property (@(posedge clk) disable iff (!rst_clk_n) flt_evt_o[2] |-> flt_cause_o[2]);

  // RESET ORDER
  // In mb_top the reference reset is synchronized from rst_clk_n. It must
  // never assert while rst_clk_n is high, or it clears the handshake under
  // the running clk-side registers.
  always @(negedge rst_ref_n) begin
    a_ref_reset_with_clk :
    assert (rst_clk_n !== 1'b1)
    else $error("clk_ref reset asserted while rst_clk_n is high");
  end

  // CORE INVARIANTS
  // The reference reset is synchronized from rst_clk_n. In a two-state
  // simulator that reset can start low with no falling edge, and
  // then the synchronizer and the core flops keep their random values until
  // the first clk_ref edge. The core checks start once the synchronized
  // reset has been seen low. The flag has a declared initial value because
  // a random start must not set it.
  bit   ref_reset_seen = 1'b0;
  logic ref_in_reset;

  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) ref_reset_seen <= 1'b1;
  end

  assign ref_in_reset = !rst_ref_n || !ref_reset_seen;

  a_fatal_follows_fail :
  assert property (@(posedge clk_ref) disable iff (ref_in_reset)
      (mon_is_fail != '0) |=> clk_fatal_ref_o);

  a_fatal_only_after_fail :
  assert property (@(posedge clk_ref) disable iff (!rst_ret_ref_n)
      !clk_fatal_ref_o ##1 clk_fatal_ref_o |-> $past(
      mon_is_fail != '0
  ));

  a_fallback_on_fail :
  assert property (@(posedge clk_ref) disable iff (ref_in_reset) src_fail |=> fallback_req_o);

  a_fallback_sticky :
  assert property (@(posedge clk_ref) disable iff (ref_in_reset) sticky |=> fallback_req_o);

  a_fallback_low_only_mon :
  assert property (@(posedge clk_ref) disable iff (ref_in_reset) !fallback_req_o |-> $past(
      src_mon && !sticky
  ));

  a_no_check_outside_run :
  assert property (@(posedge clk_ref) disable iff (ref_in_reset)
      (core_run_q != RUN_ACTIVE) |-> (mon_is_busy == '0));

  a_no_commit_in_run :
  assert property (@(posedge clk_ref) disable iff (ref_in_reset)
      core_commit |-> (core_run_q != RUN_VALID) && (core_run_q != RUN_ACTIVE));

  a_no_word_in_run :
  assert property (@(posedge clk_ref) disable iff (ref_in_reset)
      load_arrive |-> (core_run_q == RUN_IDLE));

  // COVERAGE
  c_abort_while_busy :
  cover property (@(posedge clk) disable iff (!rst_clk_n) busy_o && abort_i && done_o);

  c_fatal_set :
  cover property (@(posedge clk_ref) disable iff (!rst_ret_ref_n) !clk_fatal_ref_o ##1 clk_fatal_ref_o);

endmodule

// Toggle crossing: the held word is stable while a transfer is in flight.
module mb_clk_xing_chk #(
    parameter int WIDTH = 8
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_ready_o,
    input logic             src_valid_i,
    input logic             src_ack_o,
    input logic [WIDTH-1:0] xs_data_q,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_valid_o
);

  // OUTSTANDING REQUEST
  logic outstanding_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) outstanding_q <= 1'b0;
    else if (src_valid_i && src_ready_o) outstanding_q <= 1'b1;
    else if (src_ack_o) outstanding_q <= 1'b0;
  end

  a_data_held :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !src_ready_o |=> $stable(xs_data_q));

  // From a random start state the crossing is unknown until its first
  // reset, so these two wait for a clock edge that has seen the reset.
  logic rst_seen_q = 1'b0;
  always_ff @(posedge src_clk) if (!src_rst_n) rst_seen_q <= 1'b1;

  a_ack_outstanding :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !rst_seen_q) src_ack_o |-> outstanding_q);

  a_ready_idle :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !rst_seen_q) !outstanding_q |-> src_ready_o);

  a_dst_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid_o |=> !dst_valid_o);

  c_transfer :
  cover property (@(posedge src_clk) disable iff (!src_rst_n) src_valid_i && src_ready_o);

endmodule

// Gray counter: one bit changes per monitored clock edge.
module mb_clk_cnt_chk #(
    parameter int WIDTH = 16
) (
    input logic             mclk,
    input logic             cnt_rst_n,
    input logic [WIDTH-1:0] cnt_bin_q,
    input logic [WIDTH-1:0] gray_o
);

  logic coherent;
  bit   reset_seen = 1'b0;
  bit   armed = 1'b0;

  assign coherent = (gray_o == (cnt_bin_q ^ (cnt_bin_q >> 1)));

  // The counter's flops start from any value until its synchronized reset
  // has been low once, so the checks start one edge after that reset ends.
  // Both flags have declared initial values because a random start must not
  // arm them.
  always @(posedge mclk or negedge cnt_rst_n) begin
    if (!cnt_rst_n) begin
      reset_seen <= 1'b1;
      armed      <= 1'b0;
    end else begin
      armed <= reset_seen;
    end
  end

  a_gray_step :
  assert property (@(posedge mclk) disable iff (!cnt_rst_n || !armed)
      $countones(gray_o ^ $past(gray_o)) <= 1);

  a_gray_coherent :
  assert property (@(posedge mclk) disable iff (!cnt_rst_n || !armed) coherent);

endmodule

bind mb_clk mb_clk_chk #(
    .NCLK(NCLK),
    .NREG(NREG)
) u_mb_clk_chk (
    .clk            (clk),
    .rst_clk_n      (rst_clk_n),
    .clk_ref        (clk_ref),
    .rst_ref_n      (rst_ref_n),
    .rst_ret_ref_n  (rst_ret_ref_n),
    .start_i        (start_i),
    .abort_i        (abort_i),
    .busy_o         (busy_o),
    .done_o         (done_o),
    .result_o       (result_o),
    .flt_evt_o      (flt_evt_o),
    .flt_cause_o    (flt_cause_o),
    .clk_fatal_ref_o(clk_fatal_ref_o),
    .fallback_req_o (fallback_req_o),
    .mon_is_fail    (u_core.mon_is_fail),
    .mon_is_busy    (u_core.mon_is_busy),
    .core_run_q     (u_core.core_run_q),
    .core_commit    (u_core.core_commit),
    .src_fail       (u_core.core_src_fail),
    .src_mon        (u_core.core_src_mon),
    .sticky         (u_core.core_sticky_q),
    .load_send      (u_regs.load_valid_o),
    .load_data      (u_regs.load_data_o),
    .start_sent     (u_regs.eng_sent_q),
    .reg_word_q     (u_regs.reg_word_q),
    .load_arrive    (u_core.load_valid_i)
);

bind mb_clk_xing mb_clk_xing_chk #(
    .WIDTH(WIDTH)
) u_mb_clk_xing_chk (
    .src_clk    (src_clk),
    .src_rst_n  (src_rst_n),
    .src_ready_o(src_ready_o),
    .src_valid_i(src_valid_i),
    .src_ack_o  (src_ack_o),
    .xs_data_q  (xs_data_q),
    .dst_clk    (dst_clk),
    .dst_rst_n  (dst_rst_n),
    .dst_valid_o(dst_valid_o)
);

bind mb_clk_cnt mb_clk_cnt_chk #(
    .WIDTH(WIDTH)
) u_mb_clk_cnt_chk (
    .mclk     (mclk),
    .cnt_rst_n(cnt_rst_n),
    .cnt_bin_q(cnt_bin_q),
    .gray_o   (gray_o)
);
