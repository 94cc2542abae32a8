// Scan-enable and clock-gate timeline of the logic domains under test.
module mb_lbist_scan #(
    parameter integer NDOM = 4
) (
    input  wire              clk,
    input  wire              rst_clk_n,
    input  wire [  NDOM-1:0] dom_run_i,
    input  wire [8*NDOM-1:0] chain_len_i,  // L[d] - 1
    input  wire              in_scan_i,
    input  wire              in_shift_i,
    input  wire              in_cap_i,
    input  wire [       7:0] count_i,
    input  wire [       7:0] lmax_m1_i,
    input  wire              pass_i,
    input  wire              lp_i,
    input  wire              loc_i,
    input  wire [       2:0] pre_i,
    input  wire [       2:0] post_i,
    input  wire [       4:0] cap_count_i,
    output wire [       7:0] lmax_m1_o,
    output wire              shift_end_o,
    output wire              cap_end_o,
    output wire [2*NDOM-1:0] shift_o,
    output wire [  NDOM-1:0] scan_en_o,
    output wire [2*NDOM-1:0] cg_en_o
);

  reg     [  NDOM-1:0] lb_scan_en_q;
  reg     [2*NDOM-1:0] lb_cg_en_q;
  reg     [2*NDOM-1:0] lb_shift_d;
  reg     [  NDOM-1:0] lb_scan_en_d;
  reg     [2*NDOM-1:0] lb_cg_en_d;
  integer              k;

  // LONGEST CHAIN OF THE RUN
  reg     [       7:0] lb_lmax_m1_d;
  always @(*) begin
    lb_lmax_m1_d = 8'd0;
    for (k = 0; k < NDOM; k = k + 1) begin
      if (dom_run_i[k] && (chain_len_i[8*k+:8] > lb_lmax_m1_d)) begin
        lb_lmax_m1_d = chain_len_i[8*k+:8];
      end
    end
  end

  // PATTERN PHASES
  wire [4:0] lb_cap_first = 5'd1 + {2'b00, pre_i};
  wire [4:0] lb_cap_end = lb_cap_first + (loc_i ? 5'd2 : 5'd1);
  wire [4:0] lb_cap_last = lb_cap_end + {2'b00, post_i};
  wire lb_cap_pulse = (cap_count_i >= lb_cap_first) && (cap_count_i < lb_cap_end);
  wire lb_cap_done = (cap_count_i == lb_cap_last);

  // ENABLES
  always @(*) begin
    lb_shift_d   = {2 * NDOM{1'b0}};
    lb_scan_en_d = {NDOM{1'b0}};
    lb_cg_en_d   = {2 * NDOM{1'b0}};
    for (k = 0; k < NDOM; k = k + 1) begin
      if (dom_run_i[k] && in_scan_i) begin
        lb_scan_en_d[k] = !in_cap_i || lb_cap_done;
        if (in_shift_i && (count_i <= chain_len_i[8*k+:8])) begin
          lb_shift_d[2*k+:2] = !lp_i ? 2'b11 : (pass_i ? 2'b10 : 2'b01);
        end
        if (in_cap_i && lb_cap_pulse) begin
          lb_cg_en_d[2*k+:2] = 2'b11;
        end else begin
          lb_cg_en_d[2*k+:2] = lb_shift_d[2*k+:2];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      lb_scan_en_q <= {NDOM{1'b0}};
      lb_cg_en_q   <= {2 * NDOM{1'b0}};
    end else begin
      lb_scan_en_q <= lb_scan_en_d;
      lb_cg_en_q   <= lb_cg_en_d;
    end
  end

  assign lmax_m1_o = lb_lmax_m1_d;
  assign shift_end_o = (count_i == lmax_m1_i) && (!lp_i || pass_i);
  assign cap_end_o = lb_cap_done;
  assign shift_o = lb_shift_d;
  assign scan_en_o = lb_scan_en_q;
  assign cg_en_o = lb_cg_en_q;

endmodule
