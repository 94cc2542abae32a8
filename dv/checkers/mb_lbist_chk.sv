// Handshake, isolation and reset invariants of mb_lbist.
module mb_lbist_chk #(
    parameter integer NDOM   = 4,
    parameter integer NCHAIN = 64
) (
    input logic              clk,
    input logic              rst_clk_n,
    input logic              rst_ret_clk_n,
    input logic              frz,
    input logic              start_i,
    input logic              abort_i,
    input logic              busy_o,
    input logic              done_o,
    input logic [       2:0] flt_evt_o,
    input logic [  NDOM-1:0] scan_en_o,
    input logic [2*NDOM-1:0] cg_en_o,
    input logic [  NDOM-1:0] test_mode_o,
    input logic [  NDOM-1:0] iso_req_o,
    input logic [  NDOM-1:0] iso_ack_i,
    input logic [  NDOM-1:0] clamp_o,
    input logic [  NDOM-1:0] dom_rst_n_o,
    input logic [       4:0] rst_len_m1,
    input logic              pm_req,
    input logic              pm_ack
);

  localparam integer ABORT_LIMIT = 64;

  // ENGINE HANDSHAKE
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_clk_n) start_i |-> !busy_o);
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_clk_n) done_o |-> busy_o);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_clk_n) done_o |=> !done_o);
  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_clk_n) start_i |=> busy_o);
  a_busy_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_clk_n) busy_o && !done_o |=> busy_o);
  a_evt_pulse :
  assert property (@(posedge clk) disable iff (!rst_clk_n) |flt_evt_o |-> busy_o);

  // PM REQUESTS
  a_pm_one_request :
  assert property (@(posedge clk) disable iff (!rst_clk_n) pm_req |=> !pm_req);

  // ABORT BOUND
  // Every cycle counts, including those in which a withdrawn request's
  // acknowledge is still high.
  int abort_cycles;
  always_ff @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) abort_cycles <= 0;
    else if (abort_i && busy_o) abort_cycles <= abort_cycles + 1;
    else abort_cycles <= 0;
  end
  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_clk_n) abort_cycles <= ABORT_LIMIT);

  // ISOLATION PER DOMAIN
  logic [NDOM-1:0] reset_seen_q;
  logic [NDOM-1:0] clamp_prev_q;
  logic [NDOM-1:0] ack_meta_q;
  logic [NDOM-1:0] ack_sync_q;
  int              reset_low_q  [NDOM];  // cycles of the reset pulse under way
  int              reset_last_q [NDOM];  // length of the last pulse since the clamp rose
  always_ff @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      reset_seen_q <= '0;
      clamp_prev_q <= '0;
      for (int d = 0; d < NDOM; d++) begin
        reset_low_q[d]  <= 0;
        reset_last_q[d] <= 0;
      end
    end else begin
      clamp_prev_q <= clamp_o;
      for (int d = 0; d < NDOM; d++) begin
        if (!dom_rst_n_o[d]) reset_seen_q[d] <= 1'b1;
        else if (clamp_o[d] && !clamp_prev_q[d]) reset_seen_q[d] <= 1'b0;
        if (!dom_rst_n_o[d]) begin
          reset_low_q[d] <= reset_low_q[d] + 1;
        end else begin
          reset_low_q[d] <= 0;
          if (reset_low_q[d] != 0) reset_last_q[d] <= reset_low_q[d];
          else if (clamp_o[d] && !clamp_prev_q[d]) reset_last_q[d] <= 0;
        end
      end
    end
  end
  always_ff @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      ack_meta_q <= '0;
      ack_sync_q <= '0;
    end else begin
      ack_meta_q <= iso_ack_i;
      ack_sync_q <= ack_meta_q;
    end
  end

  genvar d;
  generate
    for (d = 0; d < NDOM; d++) begin : g_dom
      a_clock_needs_isolation :
      assert property (@(posedge clk) disable iff (!rst_clk_n)
          (cg_en_o[2*d+:2] != 2'b00) |-> test_mode_o[d] && clamp_o[d] && iso_req_o[d]);
      a_scan_needs_test_mode :
      assert property (@(posedge clk) disable iff (!rst_clk_n)
          scan_en_o[d] |-> test_mode_o[d] && clamp_o[d]);
      a_clamp_needs_request :
      assert property (@(posedge clk) disable iff (!rst_ret_clk_n) clamp_o[d] |-> iso_req_o[d]);
      a_reset_inside_isolation :
      assert property (@(posedge clk) disable iff (!rst_clk_n)
          !dom_rst_n_o[d] |-> iso_req_o[d] || !clamp_o[d]);
      a_no_release_without_reset :
      assert property (@(posedge clk) disable iff (!rst_ret_clk_n) $fell(
          clamp_o[d]
      ) |-> reset_seen_q[d]);
      // A domain is under test from the rise of its clamps, which needs the
      // synchronized acknowledge of a request still standing.
      a_clamp_after_ack :
      assert property (@(posedge clk) disable iff (!rst_clk_n) $rose(
          clamp_o[d]
      ) |-> $past(
          ack_sync_q[d]
      ) && $past(
          iso_req_o[d]
      ));
      a_test_mode_needs_clamp :
      assert property (@(posedge clk) disable iff (!rst_clk_n) test_mode_o[d] |-> clamp_o[d]);
      // An exit before the clamps owes no reset, so a reset outside them is a
      // reset of a domain that may be back in service.
      a_reset_needs_clamp :
      assert property (@(posedge clk) disable iff (!rst_clk_n)
          !dom_rst_n_o[d] |-> clamp_o[d] && test_mode_o[d]);
      a_release_after_full_reset :
      assert property (@(posedge clk) disable iff (!rst_ret_clk_n) $fell(
          clamp_o[d]
      ) |-> $past(
          dom_rst_n_o[d]
      ) && (reset_last_q[d] == int'(rst_len_m1) + 1));
      a_no_request_while_ack :
      assert property (@(posedge clk) disable iff (!rst_clk_n) $rose(
          iso_req_o[d]
      ) |-> !ack_sync_q[d]);
      a_retained_frozen :
      assert property (@(posedge clk) disable iff (!rst_ret_clk_n) $past(
          frz
      ) && $past(
          rst_ret_clk_n
      ) |-> $stable(
          iso_req_o[d]
      ) && $stable(
          clamp_o[d]
      ));
    end
  endgenerate

endmodule

bind mb_lbist mb_lbist_chk #(
    .NDOM  (NDOM),
    .NCHAIN(NCHAIN)
) u_mb_lbist_chk (
    .clk          (clk),
    .rst_clk_n    (rst_clk_n),
    .rst_ret_clk_n(rst_ret_clk_n),
    .frz          (frz),
    .start_i      (start_i),
    .abort_i      (abort_i),
    .busy_o       (busy_o),
    .done_o       (done_o),
    .flt_evt_o    (flt_evt_o),
    .scan_en_o    (scan_en_o),
    .cg_en_o      (cg_en_o),
    .test_mode_o  (test_mode_o),
    .iso_req_o    (iso_req_o),
    .iso_ack_i    (iso_ack_i),
    .clamp_o      (clamp_o),
    .dom_rst_n_o  (dom_rst_n_o),
    .rst_len_m1   (lb_dom_rst_q),
    .pm_req       (pm_req),
    .pm_ack       (pm_ack)
);
