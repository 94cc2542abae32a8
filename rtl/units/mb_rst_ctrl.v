// Warm-reset controller of the clk domain with freeze ahead of reset.
module mb_rst_ctrl (
    input  wire clk,
    input  wire rst_n,
    input  wire rst_ret_n,
    output wire rst_clk_n_o,
    output wire rst_ret_clk_n_o,
    output wire frz_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STATES
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_RUN = 3'd0;
  localparam [STATE_W-1:0] ST_FREEZE_1 = 3'd1;
  localparam [STATE_W-1:0] ST_FREEZE_2 = 3'd2;
  localparam [STATE_W-1:0] ST_RESET = 3'd3;
  localparam [STATE_W-1:0] ST_RELEASE = 3'd4;

  wire               warm_n_sync;
  reg  [STATE_W-1:0] state_q;
  reg  [STATE_W-1:0] state_d;
  reg                frz_q;
  reg                rst_clk_n_q;

  // SYNCHRONIZERS
  mb_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_warm_sync (
      .clk  (clk),
      .rst_n(rst_ret_n),
      .d_i  (rst_n),
      .q_o  (warm_n_sync)
  );

  mb_rst_sync u_ret_sync (
      .clk         (clk),
      .rst_n       (rst_ret_n),
      .rst_sync_n_o(rst_ret_clk_n_o)
  );

  // NEXT STATE
  // Once the freeze has risen the reset always follows, so a glitch on
  // rst_n shorter than the synchronizer can never leave a freeze alone.
  always @(*) begin
    state_d = state_q;
    case (state_q)
      ST_RUN: begin
        if (!warm_n_sync) begin
          state_d = ST_FREEZE_1;
        end
      end
      ST_FREEZE_1: begin
        state_d = ST_FREEZE_2;
      end
      ST_FREEZE_2: begin
        state_d = ST_RESET;
      end
      ST_RESET: begin
        if (warm_n_sync) begin
          state_d = ST_RELEASE;
        end
      end
      ST_RELEASE: begin
        state_d = ST_RUN;
      end
      default: begin
        state_d = ST_RESET;
      end
    endcase
  end

  // STATE AND OUTPUT FLOPS
  always @(posedge clk or negedge rst_ret_n) begin
    if (!rst_ret_n) begin
      state_q     <= ST_RESET;
      frz_q       <= 1'b1;
      rst_clk_n_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      frz_q       <= (state_d != ST_RUN);
      rst_clk_n_q <= (state_d != ST_RESET);
    end
  end

  assign rst_clk_n_o = rst_clk_n_q;
  assign frz_o       = frz_q;

endmodule
