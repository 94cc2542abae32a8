// Window count, band checks, timeouts and loss detection of one clock.
`include "mb_widths.vh"
module mb_clk_mon #(
    parameter integer CNT_W = 16
) (
    input  wire                  clk_ref,
    input  wire                  rst_ref_n,
    input  wire [     CNT_W-1:0] gray_i,        // from the clock's own domain
    input  wire                  lock_i,        // asynchronous
    // settings
    input  wire                  en_i,
    input  wire                  pll_i,
    input  wire                  pen_i,
    input  wire [          14:0] exp_i,
    input  wire [          11:0] fail_band_i,
    input  wire [          11:0] drift_band_i,
    input  wire [          11:0] ready_to_i,
    input  wire [          11:0] lock_to_i,
    input  wire [           5:0] loss_lim_i,
    // core control
    input  wire                  boundary_i,
    input  wire                  commit_i,      // settings change at this boundary
    input  wire                  run_start_i,
    input  wire                  run_stop_i,
    input  wire                  parent_mon_i,
    input  wire                  parent_bad_i,
    // state and events
    output wire [           2:0] state_o,
    output reg                   fail_evt_o,
    output reg  [`MB_CODE_W-1:0] code_o,
    output reg                   drift_o,
    output reg                   drift_evt_o,
    output wire [     CNT_W-1:0] count_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AGE_W = 13;
  localparam integer QUIET_W = 6;
  localparam [2:0] ST_OFF = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_CHECK = 3'd2;
  localparam [2:0] ST_MON = 3'd3;
  localparam [2:0] ST_FAIL = 3'd4;
  localparam [2:0] ST_SKIP = 3'd5;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [QUIET_W-1:0] QUIET_MAX = {QUIET_W{1'b1}};
  localparam [AGE_W-1:0] EVAL_DELAY = 13'd2;  // boundary to evaluation

  // SYNCHRONIZERS
  wire [CNT_W-1:0] mon_gray_s2;
  wire             mon_lock_s2;

  mb_sync2 #(
      .WIDTH(CNT_W),
      .RESET_VALUE({CNT_W{1'b0}})
  ) u_gray_sync (
      .clk  (clk_ref),
      .rst_n(rst_ref_n),
      .d_i  (gray_i),
      .q_o  (mon_gray_s2)
  );

  mb_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_lock_sync (
      .clk  (clk_ref),
      .rst_n(rst_ref_n),
      .d_i  (lock_i),
      .q_o  (mon_lock_s2)
  );

  // GRAY TO BINARY
  reg [CNT_W-1:0] mon_bin_d;
  integer i;

  always @(*) begin
    mon_bin_d[CNT_W-1] = mon_gray_s2[CNT_W-1];
    for (i = CNT_W - 2; i >= 0; i = i - 1) begin
      mon_bin_d[i] = mon_bin_d[i+1] ^ mon_gray_s2[i];
    end
  end

  // STATE AND PIPELINE REGISTERS
  reg  [        2:0] mon_state_q;
  reg  [        2:0] mon_state_d;
  reg  [  CNT_W-1:0] mon_gray_prev_q;
  reg  [  CNT_W-1:0] mon_bin_q;
  reg  [  CNT_W-1:0] mon_snap_q;
  reg  [  CNT_W-1:0] mon_count_q;
  reg  [  CNT_W-1:0] mon_dev_q;
  reg                mon_eval_s1_q;
  reg                mon_eval_s2_q;
  reg  [QUIET_W-1:0] mon_quiet_q;
  reg  [  AGE_W-1:0] mon_age_q;
  reg                mon_lock_seen_q;
  reg                mon_armed_q;
  reg                mon_qual_q;
  reg  [        7:0] mon_code_d;
  reg                mon_drift_d;

  wire               mon_change;
  wire [    CNT_W:0] mon_diff;
  wire [  CNT_W-1:0] mon_dev_d;
  wire               mon_in_band;
  wire               mon_out_drift;
  wire               mon_loss;
  wire               mon_lock_fail;
  wire               mon_ready_pass;
  wire               mon_ready_fail;
  wire [  AGE_W-1:0] mon_ready_last;

  assign mon_change = (mon_gray_s2 != mon_gray_prev_q);

  // count minus expectation, then its magnitude
  assign mon_diff = {1'b0, mon_count_q} - {2'b00, exp_i};
  assign mon_dev_d = mon_diff[CNT_W] ? (~mon_diff[CNT_W-1:0] + 1'b1) : mon_diff[CNT_W-1:0];

  assign mon_in_band = (mon_dev_q <= {{(CNT_W - 12) {1'b0}}, fail_band_i});
  assign mon_out_drift = (mon_dev_q > {{(CNT_W - 12) {1'b0}}, drift_band_i});
  assign mon_loss = (mon_quiet_q >= loss_lim_i);

  // timeouts
  assign mon_ready_last = {1'b0, ready_to_i} + EVAL_DELAY;
  assign mon_lock_fail = pll_i && !mon_lock_seen_q && !mon_lock_s2 &&
      (mon_age_q == {1'b0, lock_to_i});
  assign mon_ready_pass = mon_eval_s2_q && mon_qual_q && mon_in_band &&
      (mon_age_q <= mon_ready_last);
  assign mon_ready_fail = (mon_age_q == mon_ready_last);

  // NEXT STATE
  always @(*) begin
    mon_state_d = mon_state_q;
    mon_code_d  = code_o;
    if (!en_i) begin
      mon_state_d = ST_OFF;
    end else begin
      case (mon_state_q)
        ST_WAIT: begin
          if (run_stop_i) begin
            mon_state_d = ST_OFF;
          end else if (parent_mon_i) begin
            mon_state_d = ST_CHECK;
          end else if (parent_bad_i) begin
            mon_state_d = ST_SKIP;
          end
        end
        ST_CHECK: begin
          if (run_stop_i) begin
            mon_state_d = ST_OFF;
          end else if (mon_lock_fail) begin
            mon_state_d = ST_FAIL;
            mon_code_d  = MB_CODE_CLK_LOCK_TO;
          end else if (mon_ready_pass) begin
            mon_state_d = ST_MON;
          end else if (mon_ready_fail) begin
            mon_state_d = ST_FAIL;
            mon_code_d  = MB_CODE_CLK_READY_TO;
          end
        end
        ST_MON: begin
          if (mon_loss) begin
            mon_state_d = ST_FAIL;
            mon_code_d  = MB_CODE_CLK_LOSS;
          end else if (mon_eval_s2_q && !mon_in_band) begin
            mon_state_d = ST_FAIL;
            mon_code_d  = MB_CODE_CLK_BAND;
          end
        end
        default: begin
          // OFF, FAIL and SKIP are checked again by the next stage run
          if (run_start_i) begin
            mon_state_d = pen_i ? ST_WAIT : ST_CHECK;
          end else if (mon_state_q > ST_SKIP) begin
            mon_state_d = ST_OFF;
          end
        end
      endcase
    end
  end

  // drift level follows every evaluation in band while monitored
  always @(*) begin
    mon_drift_d = drift_o;
    if (mon_state_d != ST_MON) begin
      mon_drift_d = 1'b0;
    end else if (mon_eval_s2_q && mon_in_band) begin
      mon_drift_d = mon_out_drift;
    end
  end

  // COUNTING PIPELINE
  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      mon_gray_prev_q <= {CNT_W{1'b0}};
      mon_bin_q       <= {CNT_W{1'b0}};
      mon_snap_q      <= {CNT_W{1'b0}};
      mon_count_q     <= {CNT_W{1'b0}};
      mon_dev_q       <= {CNT_W{1'b0}};
      mon_eval_s1_q   <= 1'b0;
      mon_eval_s2_q   <= 1'b0;
      mon_quiet_q     <= {QUIET_W{1'b0}};
    end else begin
      mon_gray_prev_q <= mon_gray_s2;
      mon_bin_q       <= mon_bin_d;
      // a window measured under the old settings is never judged by the new ones
      mon_eval_s1_q   <= boundary_i && !commit_i;
      mon_eval_s2_q   <= mon_eval_s1_q;
      if (boundary_i) begin
        mon_snap_q  <= mon_bin_q;
        mon_count_q <= mon_bin_q - mon_snap_q;
      end
      if (mon_eval_s1_q) begin
        mon_dev_q <= mon_dev_d;
      end
      if (mon_change) begin
        mon_quiet_q <= {QUIET_W{1'b0}};
      end else if (mon_quiet_q != QUIET_MAX) begin
        mon_quiet_q <= mon_quiet_q + 1'b1;
      end
    end
  end

  // CHECK STATE
  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      mon_state_q     <= ST_OFF;
      mon_age_q       <= {AGE_W{1'b0}};
      mon_lock_seen_q <= 1'b0;
      mon_armed_q     <= 1'b0;
      mon_qual_q      <= 1'b0;
      fail_evt_o      <= 1'b0;
      code_o          <= MB_CODE_NONE;
      drift_o         <= 1'b0;
      drift_evt_o     <= 1'b0;
    end else begin
      mon_state_q <= mon_state_d;
      code_o      <= mon_code_d;
      fail_evt_o  <= (mon_state_d == ST_FAIL) && (mon_state_q != ST_FAIL);
      drift_o     <= mon_drift_d;
      drift_evt_o <= mon_drift_d && !drift_o;

      if (mon_state_q != ST_CHECK) begin
        mon_age_q       <= {AGE_W{1'b0}};
        mon_lock_seen_q <= 1'b0;
        mon_armed_q     <= 1'b0;
        mon_qual_q      <= 1'b0;
      end else begin
        if (mon_age_q != AGE_MAX) begin
          mon_age_q <= mon_age_q + 1'b1;
        end
        mon_lock_seen_q <= mon_lock_seen_q || mon_lock_s2;
        if (boundary_i) begin
          mon_qual_q  <= mon_armed_q;
          mon_armed_q <= !pll_i || mon_lock_seen_q;
        end
      end
    end
  end

  assign state_o = mon_state_q;
  assign count_o = mon_count_q;

endmodule
