// Isolation order and domain-reset bounds at the ports of mb_top.
module tb_iso_order_chk #(
    parameter integer NDOM = 4
) (
    input logic              clk,
    input logic              rst_ret_n,
    input logic [  NDOM-1:0] iso_req,
    input logic [  NDOM-1:0] iso_ack,
    input logic [  NDOM-1:0] clamp,
    input logic [  NDOM-1:0] test_mode,
    input logic [  NDOM-1:0] dom_rst_n,
    input logic [  NDOM-1:0] scan_en,
    input logic [2*NDOM-1:0] cg_en
);

  localparam int unsigned RESET_MIN = 1;
  localparam int unsigned RESET_MAX = 32;

  // PORT HISTORY
  // The acknowledge is asynchronous and passes a two-flop synchronizer, so an
  // output may follow it only once it was seen at the two previous edges.
  logic        [  NDOM-1:0] ack_q1;
  logic        [  NDOM-1:0] ack_q2;
  logic        [  NDOM-1:0] req_q;
  logic        [  NDOM-1:0] clamp_q;
  logic        [  NDOM-1:0] test_mode_q;
  logic        [  NDOM-1:0] scan_en_q;
  logic        [2*NDOM-1:0] cg_en_q;
  logic        [  NDOM-1:0] dom_rst_n_q;
  int unsigned              reset_length   [NDOM];
  logic        [  NDOM-1:0] reset_in_clamp;  // the current reset pulse began while clamped
  logic        [  NDOM-1:0] reset_done;  // a whole pulse within bounds since the clamps rose

  always_ff @(posedge clk or negedge rst_ret_n) begin
    if (!rst_ret_n) begin
      ack_q1         <= '0;
      ack_q2         <= '0;
      req_q          <= '0;
      clamp_q        <= '0;
      test_mode_q    <= '0;
      scan_en_q      <= '0;
      cg_en_q        <= '0;
      dom_rst_n_q    <= '1;
      reset_in_clamp <= '0;
      reset_done     <= '0;
      for (int d = 0; d < NDOM; d++) reset_length[d] <= 0;
    end else begin
      ack_q1      <= iso_ack;
      ack_q2      <= ack_q1;
      req_q       <= iso_req;
      clamp_q     <= clamp;
      test_mode_q <= test_mode;
      scan_en_q   <= scan_en;
      cg_en_q     <= cg_en;
      dom_rst_n_q <= dom_rst_n;
      for (int d = 0; d < NDOM; d++) begin
        if (!dom_rst_n[d]) reset_length[d] <= dom_rst_n_q[d] ? 1 : reset_length[d] + 1;
        if (!dom_rst_n[d] && dom_rst_n_q[d]) reset_in_clamp[d] <= clamp[d];
        if (clamp[d] && !clamp_q[d]) reset_done[d] <= 1'b0;
        else if (clamp[d] && dom_rst_n[d] && !dom_rst_n_q[d] && reset_in_clamp[d] &&
                 reset_length[d] >= RESET_MIN && reset_length[d] <= RESET_MAX)
          reset_done[d] <= 1'b1;
      end
    end
  end

  genvar d;
  generate
    for (d = 0; d < NDOM; d++) begin : g_dom
      wire ack_seen = iso_req[d] && ack_q1[d] && ack_q2[d];

      // UNDER TEST ONLY AFTER THE ACKNOWLEDGE
      a_clamp_after_ack :
      assert property (@(posedge clk) disable iff (!rst_ret_n) clamp[d] && !clamp_q[d] |-> ack_seen)
      else $error("domain %0d: clamp_o rose without a seen iso_ack_i", d);
      a_test_mode_after_ack :
      assert property (@(posedge clk) disable iff (!rst_ret_n)
          test_mode[d] && !test_mode_q[d] |-> ack_seen)
      else $error("domain %0d: test_mode_o rose without a seen iso_ack_i", d);
      a_scan_en_after_ack :
      assert property (@(posedge clk) disable iff (!rst_ret_n)
          scan_en[d] && !scan_en_q[d] |-> ack_seen)
      else $error("domain %0d: scan_en_o rose without a seen iso_ack_i", d);
      a_cg_en_after_ack :
      assert property (@(posedge clk) disable iff (!rst_ret_n)
          (cg_en[2*d+:2] & ~cg_en_q[2*d+:2]) != 2'b00 |-> ack_seen)
      else $error("domain %0d: cg_en_o rose without a seen iso_ack_i", d);

      // NEW REQUEST ONLY WITH THE ACKNOWLEDGE LOW
      a_request_after_ack_low :
      assert property (@(posedge clk) disable iff (!rst_ret_n)
          iso_req[d] && !req_q[d] |-> !ack_q1[d] && !ack_q2[d])
      else $error("domain %0d: iso_req_o rose while iso_ack_i was high", d);

      // DOMAIN RESET ONLY INSIDE THE CLAMPS
      a_reset_only_clamped :
      assert property (@(posedge clk) disable iff (!rst_ret_n) !dom_rst_n[d] |-> clamp[d])
      else $error("domain %0d: dom_rst_n_o low on a domain that is not clamped", d);
      a_reset_length :
      assert property (@(posedge clk) disable iff (!rst_ret_n)
          dom_rst_n[d] && !dom_rst_n_q[d] |->
          reset_length[d] >= RESET_MIN && reset_length[d] <= RESET_MAX)
      else $error("domain %0d: domain reset of %0d cycles", d, reset_length[d]);
      a_reset_not_stuck :
      assert property (@(posedge clk) disable iff (!rst_ret_n)
          !dom_rst_n[d] && !dom_rst_n_q[d] |-> reset_length[d] < RESET_MAX)
      else $error("domain %0d: domain reset longer than %0d cycles", d, RESET_MAX);

      // CLAMPS FALL ONLY AFTER A WHOLE RESET PULSE
      a_release_after_reset :
      assert property (@(posedge clk) disable iff (!rst_ret_n)
          !clamp[d] && clamp_q[d] |-> reset_done[d] && dom_rst_n[d])
      else $error("domain %0d: clamp_o fell without a domain reset pulse inside the clamps", d);
    end
  endgenerate

endmodule

bind mb_top tb_iso_order_chk #(
    .NDOM((BUILD == 1) ? 1 : 4)
) u_tb_iso_order_chk (
    .clk      (clk),
    .rst_ret_n(rst_ret_n),
    .iso_req  (iso_req_o),
    .iso_ack  (iso_ack_i),
    .clamp    (clamp_o),
    .test_mode(test_mode_o),
    .dom_rst_n(dom_rst_n_o),
    .scan_en  (scan_en_o),
    .cg_en    (cg_en_o)
);
