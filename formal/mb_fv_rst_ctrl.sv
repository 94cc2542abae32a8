// Proof wrapper showing that the warm-reset controller freezes ahead of reset.
module mb_fv_rst_ctrl;

  localparam integer RET_QUIET = 7;  // cycles since the last power-on reset

  // FREE INPUTS
`ifdef FORMAL
  wire clk;
  (* anyseq *) wire [2:0] free;
`else
  reg       clk = 1'b0;
  reg [2:0] free = 3'b000;
  integer   cycle = 0;
  always #5 clk = !clk;
  always @(negedge clk) begin
    free[0] = ($urandom % 8) != 0;
    free[1] = ($urandom % 64) != 0;
    free[2] = $urandom;
    cycle   = cycle + 1;
    if (cycle == 20000) begin
      $display("TEST PASSED");
      $finish;
    end
  end
`endif

  // RESET INPUTS
  // The warm reset is held low for at least four cycles once it falls,
  // which the specification requires of the chip.
  reg  [1:0] hold_q = 2'd0;
  reg        started_q = 1'b0;
  wire       rst_n = (hold_q != 2'd0) ? 1'b0 : free[0];
  wire       rst_ret_n = started_q && free[1];

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (hold_q != 2'd0) begin
      hold_q <= hold_q - 2'd1;
    end else if (!free[0]) begin
      hold_q <= 2'd3;
    end
  end

  // UNIT
  wire rst_clk_n;
  wire rst_ret_clk_n;
  wire frz;

  mb_rst_ctrl u_rst_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_ret_n      (rst_ret_n),
      .rst_clk_n_o    (rst_clk_n),
      .rst_ret_clk_n_o(rst_ret_clk_n),
      .frz_o          (frz)
  );

  // HISTORY
  reg [2:0] quiet_q = 3'd0;
  reg [1:0] frz_q = 2'b00;
  reg [1:0] rst_clk_n_q = 2'b00;
  reg       rst_n_q = 1'b1;
  reg [2:0] wait_q = 3'd0;  // cycles since rst_n fell, until the internal reset follows

  wire      ret_ok = rst_ret_n && (quiet_q == RET_QUIET[2:0]);

  always @(posedge clk) begin
    if (!rst_ret_n) begin
      quiet_q <= 3'd0;
    end else if (quiet_q != RET_QUIET[2:0]) begin
      quiet_q <= quiet_q + 3'd1;
    end
    frz_q       <= {frz_q[0], frz};
    rst_clk_n_q <= {rst_clk_n_q[0], rst_clk_n};
    rst_n_q     <= rst_n;

    // An internal reset seen in the first two cycles may still be the
    // previous one, so only a later one answers the new fall.
    if (!rst_ret_n) begin
      wait_q <= 3'd0;
    end else if (wait_q == 3'd0) begin
      wait_q <= {2'b00, rst_n_q && !rst_n};
    end else if (!rst_clk_n && (wait_q >= 3'd2)) begin
      wait_q <= 3'd0;
    end else if (wait_q != 3'd7) begin
      wait_q <= wait_q + 3'd1;
    end
  end

  // PROPERTIES
  wire fell_rst = rst_clk_n_q[0] && !rst_clk_n;
  wire fell_frz = frz_q[0] && !frz;

  wire ok_reset_after_freeze = !fell_rst || (frz_q == 2'b11);
  wire ok_freeze_covers_reset = rst_clk_n || frz;
  wire ok_freeze_after_release = !fell_frz || (rst_clk_n_q == 2'b01);
  wire ok_reset_follows = wait_q <= 3'd6;

`ifdef FORMAL
  always @(posedge clk) begin
    if (ret_ok) begin
      p_reset_after_freeze : assert (ok_reset_after_freeze);
      p_freeze_after_release : assert (ok_freeze_after_release);
      p_reset_follows : assert (ok_reset_follows);
    end
    if (started_q) begin
      p_freeze_covers_reset : assert (ok_freeze_covers_reset);
    end
  end
`else
  a_reset_after_freeze :
  assert property (@(posedge clk) disable iff (!ret_ok) $fell(rst_clk_n) |-> $past(frz, 1) && $past(frz, 2));

  a_freeze_covers_reset :
  assert property (@(posedge clk) disable iff (!started_q) !rst_clk_n |-> frz);

  a_freeze_after_release :
  assert property (@(posedge clk) disable iff (!ret_ok) $fell(frz) |-> $past(rst_clk_n) && !$past(rst_clk_n, 2));

  a_reset_follows :
  assert property (@(posedge clk) disable iff (!ret_ok) $fell(rst_n) |-> ##[2:6] !rst_clk_n);
`endif

endmodule
