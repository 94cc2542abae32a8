// Isolation invariants of the logic self-test at the ports of mb_top.
module tb_lbist_inv_chk #(
    parameter integer NDOM = 4
) (
    input logic              clk,
    input logic              rst_ret_n,
    input logic [  NDOM-1:0] iso_req,
    input logic [  NDOM-1:0] clamp,
    input logic [  NDOM-1:0] test_mode,
    input logic [  NDOM-1:0] dom_rst_n,
    input logic [  NDOM-1:0] scan_en,
    input logic [2*NDOM-1:0] cg_en
);

  // RESET SINCE ISOLATION
  logic [NDOM-1:0] clamp_q;
  logic [NDOM-1:0] test_mode_q;
  logic [NDOM-1:0] reset_in_clamp_q;
  logic [NDOM-1:0] reset_in_test_q;

  always_ff @(posedge clk or negedge rst_ret_n) begin
    if (!rst_ret_n) begin
      clamp_q          <= '0;
      test_mode_q      <= '0;
      reset_in_clamp_q <= '0;
      reset_in_test_q  <= '0;
    end else begin
      clamp_q     <= clamp;
      test_mode_q <= test_mode;
      for (int d = 0; d < NDOM; d++) begin
        if (clamp[d] && !clamp_q[d]) reset_in_clamp_q[d] <= !dom_rst_n[d];
        else if (clamp[d] && !dom_rst_n[d]) reset_in_clamp_q[d] <= 1'b1;
        if (test_mode[d] && !test_mode_q[d]) reset_in_test_q[d] <= !dom_rst_n[d];
        else if (test_mode[d] && !dom_rst_n[d]) reset_in_test_q[d] <= 1'b1;
      end
    end
  end

  // Counted on both flops and requests, so that a domain left isolated by a warm
  // reset still counts while its exit path runs.
  function automatic int unsigned ones(input logic [NDOM-1:0] value);
    int unsigned count;
    count = 0;
    for (int d = 0; d < NDOM; d++) count += value[d];
    return count;
  endfunction

  // AT MOST TWO DOMAINS UNDER TEST
  a_two_requests :
  assert property (@(posedge clk) disable iff (!rst_ret_n) ones(iso_req) <= 2);
  a_two_clamped :
  assert property (@(posedge clk) disable iff (!rst_ret_n) ones(clamp) <= 2);
  a_two_in_test :
  assert property (@(posedge clk) disable iff (!rst_ret_n) ones(test_mode) <= 2);

  // NO DOMAIN LEAVES ISOLATION WITHOUT A RESET
  genvar d;
  generate
    for (d = 0; d < NDOM; d++) begin : g_dom
      a_clamp_release_after_reset :
      assert property (@(posedge clk) disable iff (!rst_ret_n)
          clamp_q[d] && !clamp[d] |-> reset_in_clamp_q[d]);
      // A warm reset may drop test_mode_o while the clamps hold the domain.
      a_test_mode_release_after_reset :
      assert property (@(posedge clk) disable iff (!rst_ret_n)
          test_mode_q[d] && !test_mode[d] |-> reset_in_test_q[d] || !dom_rst_n[d] || clamp[d]);
      a_request_kept_while_clamped :
      assert property (@(posedge clk) disable iff (!rst_ret_n) clamp[d] |-> iso_req[d]);
      a_scan_only_in_test :
      assert property (@(posedge clk) disable iff (!rst_ret_n)
          scan_en[d] || cg_en[2*d+:2] != 2'b00 |-> test_mode[d] && clamp[d]);
    end
  endgenerate

endmodule

bind mb_top tb_lbist_inv_chk #(
    .NDOM((BUILD == 1) ? 1 : 4)
) u_tb_lbist_inv_chk (
    .clk      (clk),
    .rst_ret_n(rst_ret_n),
    .iso_req  (iso_req_o),
    .clamp    (clamp_o),
    .test_mode(test_mode_o),
    .dom_rst_n(dom_rst_n_o),
    .scan_en  (scan_en_o),
    .cg_en    (cg_en_o)
);
