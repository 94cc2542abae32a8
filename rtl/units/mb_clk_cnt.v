// Gray-coded free-running counter clocked by one monitored clock.
module mb_clk_cnt #(
    parameter integer WIDTH = 16
) (
    input  wire             mclk,
    input  wire             rst_n,
    output wire [WIDTH-1:0] gray_o
);

  wire             cnt_rst_n;
  reg  [WIDTH-1:0] cnt_bin_q;
  wire [WIDTH-1:0] cnt_bin_d;
  reg  [WIDTH-1:0] cnt_gray_q;

  mb_rst_sync u_rst_sync (
      .clk         (mclk),
      .rst_n       (rst_n),
      .rst_sync_n_o(cnt_rst_n)
  );

  assign cnt_bin_d = cnt_bin_q + 1'b1;

  always @(posedge mclk or negedge cnt_rst_n) begin
    if (!cnt_rst_n) begin
      cnt_bin_q  <= {WIDTH{1'b0}};
      cnt_gray_q <= {WIDTH{1'b0}};
    end else begin
      cnt_bin_q  <= cnt_bin_d;
      cnt_gray_q <= cnt_bin_d ^ (cnt_bin_d >> 1);
    end
  end

  assign gray_o = cnt_gray_q;

endmodule
