// Reference-clock core of the clock monitor: stage run, fallback and fatal flop.
`include "mb_widths.vh"
module mb_clk_core #(
    parameter integer NCLK = 4,
    parameter integer CNT_W = 16,
    parameter integer NREG = 1 + 4 * NCLK,
    parameter [NREG*32-1:0] DEF_WORDS = {(NREG * 32) {1'b0}}
) (
    input  wire                  clk_ref,
    input  wire                  rst_ref_n,
    input  wire                  rst_ret_ref_n,
    input  wire                  rst_chan_ref_n,  // handshake reset, either side
    input  wire [NCLK*CNT_W-1:0] gray_i,
    input  wire [      NCLK-1:0] lock_i,
    // command from the clk side
    input  wire                  cmd_valid_i,
    input  wire [          24:0] cmd_data_i,
    // result to the clk side
    output wire                  res_valid_o,
    output wire [ `MB_RES_W-1:0] res_data_o,
    input  wire                  res_ready_i,
    // fault events to the clk side
    output wire                  evt_valid_o,
    output wire [          17:0] evt_data_o,
    input  wire                  evt_ready_i,
    input  wire                  evt_ack_i,
    // status read-back
    output wire                  sts_valid_o,
    output wire [          31:0] sts_data_o,
    input  wire                  sts_ready_i,
    // register load
    input  wire                  load_valid_i,
    input  wire [          37:0] load_data_i,
    // fatal clear
    input  wire                  clr_valid_i,
    // levels and outputs
    output reg                   any_fail_o,
    output reg                   any_drift_o,
    output reg                   fallback_req_o,
    output reg                   clk_fatal_ref_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = 2;  // clock number
  localparam integer REG_IDX_W = 5;
  localparam integer WDOG_W = 24;
  localparam integer WIN_W = 12;
  localparam [IDX_W:0] NCLK_N = NCLK[IDX_W:0];
  localparam [IDX_W:0] NCLK_LAST = NCLK_N - 1'b1;
  localparam [2:0] ST_OFF = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_CHECK = 3'd2;
  localparam [2:0] ST_MON = 3'd3;
  localparam [2:0] ST_FAIL = 3'd4;
  localparam [2:0] ST_SKIP = 3'd5;
  localparam [2:0] RUN_IDLE = 3'd0;
  localparam [2:0] RUN_HOLD = 3'd1;
  localparam [2:0] RUN_VALID = 3'd2;
  localparam [2:0] RUN_ACTIVE = 3'd3;
  localparam [2:0] RUN_RESULT = 3'd4;
  localparam [1:0] EVT_FAIL = 2'd0;
  localparam [1:0] EVT_DRIFT = 2'd1;
  localparam [1:0] EVT_CFG = 2'd2;
  localparam [7:0] ITEM_GLOBAL = 8'hFF;
  localparam [WIN_W-1:0] WIN_MIN = 12'd16;
  localparam [5:0] LOSS_MIN = 6'd4;
  localparam [5:0] LOSS_MAX = 6'd56;

  // HANDSHAKE STATE
  wire core_chan_up;

  mb_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_chan_sync (
      .clk  (clk_ref),
      .rst_n(rst_ref_n),
      .d_i  (rst_chan_ref_n),
      .q_o  (core_chan_up)
  );

  // REGISTER STAGING AND COMMIT
  reg     [  NREG*32-1:0] core_stage_q;
  reg     [  NREG*32-1:0] core_stage_d;
  reg     [  NREG*32-1:0] core_act_q;
  reg                     core_commit_pend_q;
  reg     [          2:0] core_run_q;
  wire                    core_boundary;
  wire                    core_commit;
  wire                    core_load_last;
  wire    [REG_IDX_W-1:0] core_load_idx;
  integer                 r;

  assign core_load_last = load_data_i[37];
  assign core_load_idx  = load_data_i[36:32];

  always @(*) begin
    core_stage_d = core_stage_q;
    for (r = 0; r < NREG; r = r + 1) begin
      if (load_valid_i && (core_load_idx == r[REG_IDX_W-1:0])) begin
        core_stage_d[r*32+:32] = load_data_i[31:0];
      end
    end
  end

  // a commit never lands while a run checks or uses its settings
  assign core_commit = core_boundary && (core_commit_pend_q || (load_valid_i && core_load_last)) &&
      (core_run_q != RUN_VALID) && (core_run_q != RUN_ACTIVE);

  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      core_stage_q       <= DEF_WORDS;
      core_act_q         <= DEF_WORDS;
      core_commit_pend_q <= 1'b0;
    end else begin
      core_stage_q <= core_stage_d;
      if (core_commit) begin
        core_act_q         <= core_stage_d;
        core_commit_pend_q <= 1'b0;
      end else if (load_valid_i && core_load_last) begin
        core_commit_pend_q <= 1'b1;
      end
    end
  end

  // GLOBAL FIELDS
  wire [WIN_W-1:0] cfg_window;
  wire [      5:0] cfg_loss;
  wire [IDX_W-1:0] cfg_source;

  assign cfg_window = core_act_q[11:0];
  assign cfg_loss   = core_act_q[21:16];
  assign cfg_source = core_act_q[25:24];

  // PER-CLOCK FIELDS
  reg     [      NCLK-1:0] cfg_en;
  reg     [      NCLK-1:0] cfg_pll;
  reg     [      NCLK-1:0] cfg_pen;
  reg     [NCLK*IDX_W-1:0] cfg_parent;
  reg     [   NCLK*15-1:0] cfg_exp;
  reg     [   NCLK*12-1:0] cfg_fail_band;
  reg     [   NCLK*12-1:0] cfg_drift_band;
  reg     [   NCLK*12-1:0] cfg_ready_to;
  reg     [   NCLK*12-1:0] cfg_lock_to;
  reg     [ NCLK*NCLK-1:0] cfg_par_hot;  // row k: one-hot parent of clock k
  integer                  k;
  integer                  j;

  always @(*) begin
    for (k = 0; k < NCLK; k = k + 1) begin
      cfg_en[k]                  = core_act_q[(1+4*k)*32+0];
      cfg_pll[k]                 = core_act_q[(1+4*k)*32+1];
      cfg_pen[k]                 = core_act_q[(1+4*k)*32+2];
      cfg_parent[k*IDX_W+:IDX_W] = core_act_q[(1+4*k)*32+4+:IDX_W];
      cfg_exp[k*15+:15]          = core_act_q[(2+4*k)*32+:15];
      cfg_fail_band[k*12+:12]    = core_act_q[(3+4*k)*32+:12];
      cfg_drift_band[k*12+:12]   = core_act_q[(3+4*k)*32+16+:12];
      cfg_ready_to[k*12+:12]     = core_act_q[(4+4*k)*32+:12];
      cfg_lock_to[k*12+:12]      = core_act_q[(4+4*k)*32+16+:12];
      for (j = 0; j < NCLK; j = j + 1) begin
        cfg_par_hot[k*NCLK+j] = cfg_pen[k] && (cfg_parent[k*IDX_W+:IDX_W] == j[IDX_W-1:0]);
      end
    end
  end

  // WINDOW TIMER
  reg [WIN_W-1:0] core_win_q;

  assign core_boundary = (core_win_q >= (cfg_window - 1'b1));

  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      core_win_q <= {WIN_W{1'b0}};
    end else if (core_boundary) begin
      core_win_q <= {WIN_W{1'b0}};
    end else begin
      core_win_q <= core_win_q + 1'b1;
    end
  end

  // CLOCK MONITORS
  wire [    NCLK*3-1:0] mon_state;
  wire [      NCLK-1:0] mon_fail_evt;
  wire [    NCLK*8-1:0] mon_code;
  wire [      NCLK-1:0] mon_drift;
  wire [      NCLK-1:0] mon_drift_evt;
  wire [NCLK*CNT_W-1:0] mon_count;
  reg  [      NCLK-1:0] mon_parent_mon;
  reg  [      NCLK-1:0] mon_parent_bad;
  reg  [      NCLK-1:0] mon_is_fail;
  reg  [      NCLK-1:0] mon_is_busy;  // WAIT or CHECK
  reg  [      NCLK-1:0] mon_is_mon;
  reg  [      NCLK-1:0] mon_is_bad;  // FAIL or SKIP
  wire                  core_run_start;
  wire                  core_run_stop;

  always @(*) begin
    for (k = 0; k < NCLK; k = k + 1) begin
      mon_is_fail[k] = (mon_state[k*3+:3] == ST_FAIL);
      mon_is_busy[k] = (mon_state[k*3+:3] == ST_WAIT) || (mon_state[k*3+:3] == ST_CHECK);
      mon_is_mon[k]  = (mon_state[k*3+:3] == ST_MON);
      mon_is_bad[k]  = mon_is_fail[k] || (mon_state[k*3+:3] == ST_SKIP);
    end
    for (k = 0; k < NCLK; k = k + 1) begin
      mon_parent_mon[k] = ((cfg_par_hot[k*NCLK+:NCLK] & mon_is_mon) != {NCLK{1'b0}});
      mon_parent_bad[k] = ((cfg_par_hot[k*NCLK+:NCLK] & mon_is_bad) != {NCLK{1'b0}});
    end
  end

  genvar g;
  generate
    for (g = 0; g < NCLK; g = g + 1) begin : g_mon
      mb_clk_mon #(
          .CNT_W(CNT_W)
      ) u_mon (
          .clk_ref     (clk_ref),
          .rst_ref_n   (rst_ref_n),
          .gray_i      (gray_i[g*CNT_W+:CNT_W]),
          .lock_i      (lock_i[g]),
          .en_i        (cfg_en[g]),
          .pll_i       (cfg_pll[g]),
          .pen_i       (cfg_pen[g]),
          .exp_i       (cfg_exp[g*15+:15]),
          .fail_band_i (cfg_fail_band[g*12+:12]),
          .drift_band_i(cfg_drift_band[g*12+:12]),
          .ready_to_i  (cfg_ready_to[g*12+:12]),
          .lock_to_i   (cfg_lock_to[g*12+:12]),
          .loss_lim_i  (cfg_loss),
          .boundary_i  (core_boundary),
          .commit_i    (core_commit),
          .run_start_i (core_run_start),
          .run_stop_i  (core_run_stop),
          .parent_mon_i(mon_parent_mon[g]),
          .parent_bad_i(mon_parent_bad[g]),
          .state_o     (mon_state[g*3+:3]),
          .fail_evt_o  (mon_fail_evt[g]),
          .code_o      (mon_code[g*8+:8]),
          .drift_o     (mon_drift[g]),
          .drift_evt_o (mon_drift_evt[g]),
          .count_o     (mon_count[g*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // CONFIGURATION CHECK
  reg     [NCLK-1:0] chk_rooted;
  reg     [NCLK-1:0] chk_rooted_next;
  reg     [NCLK-1:0] chk_bad;
  reg                chk_glob_bad;
  reg                chk_err_d;
  reg     [     7:0] chk_item_d;
  reg                chk_err_q;
  reg     [     7:0] chk_item_q;
  integer            step;

  always @(*) begin
    chk_glob_bad = (cfg_window < WIN_MIN) || (cfg_loss < LOSS_MIN) || (cfg_loss > LOSS_MAX) ||
        ({1'b0, cfg_source} >= NCLK_N);
    for (k = 0; k < NCLK; k = k + 1) begin
      if (cfg_source == k[IDX_W-1:0]) begin
        chk_glob_bad = chk_glob_bad || !cfg_en[k];
      end
    end

    // parents that exist, differ and are enabled
    for (k = 0; k < NCLK; k = k + 1) begin
      chk_bad[k] = 1'b0;
      if (cfg_en[k] && cfg_pen[k]) begin
        if (({1'b0, cfg_parent[k*IDX_W+:IDX_W]} >= NCLK_N) ||
            (cfg_parent[k*IDX_W+:IDX_W] == k[IDX_W-1:0])) begin
          chk_bad[k] = 1'b1;
        end else if ((cfg_par_hot[k*NCLK+:NCLK] & cfg_en) == {NCLK{1'b0}}) begin
          chk_bad[k] = 1'b1;
        end
      end
    end

    // a chain that reaches no root within NCLK steps is a loop
    chk_rooted = ~cfg_pen;
    for (step = 0; step < NCLK; step = step + 1) begin
      chk_rooted_next = chk_rooted;
      for (k = 0; k < NCLK; k = k + 1) begin
        chk_rooted_next[k] = chk_rooted[k] ||
            ((cfg_par_hot[k*NCLK+:NCLK] & chk_rooted) != {NCLK{1'b0}});
      end
      chk_rooted = chk_rooted_next;
    end
    for (k = 0; k < NCLK; k = k + 1) begin
      if (cfg_en[k] && !chk_rooted[k]) begin
        chk_bad[k] = 1'b1;
      end
    end

    chk_err_d  = chk_glob_bad || (chk_bad != {NCLK{1'b0}});
    chk_item_d = ITEM_GLOBAL;
    if (!chk_glob_bad) begin
      for (k = NCLK - 1; k >= 0; k = k - 1) begin
        if (chk_bad[k]) begin
          chk_item_d = k[7:0];
        end
      end
    end
  end

  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      chk_err_q  <= 1'b0;
      chk_item_q <= 8'd0;
    end else begin
      chk_err_q  <= chk_err_d;
      chk_item_q <= chk_item_d;
    end
  end

  // RUN CONTROL
  reg  [         2:0] core_run_d;
  reg  [  WDOG_W-1:0] core_wdog_q;
  reg  [  WDOG_W-1:0] core_limit_q;
  reg                 core_first_q;
  reg  [         7:0] core_first_code_q;
  reg  [         7:0] core_first_item_q;
  reg  [MB_RES_W-1:0] core_res_q;
  reg  [MB_RES_W-1:0] core_res_d;
  reg                 core_cfg_evt;
  reg                 core_stop_d;
  reg                 core_start_d;
  reg  [         7:0] core_new_code;
  reg  [         7:0] core_new_item;
  reg  [         7:0] core_busy_item;
  wire                cmd_start;
  wire                cmd_abort;
  wire                core_settled;
  wire                core_new_fail;

  assign cmd_start     = cmd_valid_i && !cmd_data_i[24];
  assign cmd_abort     = cmd_valid_i && cmd_data_i[24];
  assign core_settled  = (mon_is_busy == {NCLK{1'b0}});
  assign core_new_fail = (mon_fail_evt != {NCLK{1'b0}});

  // lowest clock that fails in this cycle, lowest clock still checking
  always @(*) begin
    core_new_code  = MB_CODE_NONE;
    core_new_item  = 8'd0;
    core_busy_item = ITEM_GLOBAL;
    for (k = NCLK - 1; k >= 0; k = k - 1) begin
      if (mon_fail_evt[k]) begin
        core_new_code = mon_code[k*8+:8];
        core_new_item = k[7:0];
      end
      if (mon_is_busy[k]) begin
        core_busy_item = k[7:0];
      end
    end
  end

  always @(*) begin
    core_run_d   = core_run_q;
    core_res_d   = core_res_q;
    core_cfg_evt = 1'b0;
    core_stop_d  = 1'b0;
    core_start_d = 1'b0;
    case (core_run_q)
      RUN_IDLE: begin
        if (cmd_start) begin
          core_run_d = core_commit_pend_q ? RUN_HOLD : RUN_VALID;
        end
      end
      RUN_HOLD: begin
        if (cmd_abort) begin
          core_res_d = {MB_ST_ABORTED, MB_UNIT_CLK, MB_CODE_NONE, 8'd0};
          core_run_d = RUN_RESULT;
        end else if (!core_commit_pend_q) begin
          core_run_d = RUN_VALID;
        end
      end
      RUN_VALID: begin
        if (cmd_abort) begin
          core_res_d = {MB_ST_ABORTED, MB_UNIT_CLK, MB_CODE_NONE, 8'd0};
          core_run_d = RUN_RESULT;
        end else if (chk_err_q) begin
          core_res_d   = {MB_ST_FAIL, MB_UNIT_CLK, MB_CODE_CLK_CFG, chk_item_q};
          core_cfg_evt = 1'b1;
          core_run_d   = RUN_RESULT;
        end else begin
          core_start_d = 1'b1;
          core_run_d   = RUN_ACTIVE;
        end
      end
      RUN_ACTIVE: begin
        if (core_settled) begin
          if (core_first_q) begin
            core_res_d = {MB_ST_DEGRADED, MB_UNIT_CLK, core_first_code_q, core_first_item_q};
          end else if (core_new_fail) begin
            core_res_d = {MB_ST_DEGRADED, MB_UNIT_CLK, core_new_code, core_new_item};
          end else begin
            core_res_d = {MB_ST_PASS, MB_UNIT_CLK, MB_CODE_NONE, 8'd0};
          end
          core_run_d = RUN_RESULT;
        end else if (cmd_abort) begin
          core_res_d  = {MB_ST_ABORTED, MB_UNIT_CLK, MB_CODE_NONE, 8'd0};
          core_stop_d = 1'b1;
          core_run_d  = RUN_RESULT;
        end else if (core_wdog_q == core_limit_q) begin
          core_res_d  = {MB_ST_FAIL, MB_UNIT_CLK, MB_CODE_WDOG, core_busy_item};
          core_stop_d = 1'b1;
          core_run_d  = RUN_RESULT;
        end
      end
      RUN_RESULT: begin
        if (res_ready_i && core_chan_up) begin
          core_run_d = RUN_IDLE;
        end
      end
      default: begin
        core_run_d = RUN_IDLE;
      end
    endcase

    // the clk side went into reset: drop the run without a result
    if (!core_chan_up) begin
      core_start_d = 1'b0;
      core_cfg_evt = 1'b0;
      core_stop_d  = (core_run_q == RUN_ACTIVE);
      core_run_d   = RUN_IDLE;
    end
  end

  assign core_run_start = core_start_d;
  assign core_run_stop  = core_stop_d;
  assign res_valid_o    = (core_run_q == RUN_RESULT) && core_chan_up;
  assign res_data_o     = core_res_q;

  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      core_run_q        <= RUN_IDLE;
      core_res_q        <= {MB_RES_W{1'b0}};
      core_wdog_q       <= {WDOG_W{1'b0}};
      core_limit_q      <= {WDOG_W{1'b0}};
      core_first_q      <= 1'b0;
      core_first_code_q <= MB_CODE_NONE;
      core_first_item_q <= 8'd0;
    end else begin
      core_run_q <= core_run_d;
      core_res_q <= core_res_d;
      if ((core_run_q == RUN_IDLE) && cmd_start) begin
        core_limit_q <= cmd_data_i[WDOG_W-1:0];
      end
      if (core_run_q != RUN_ACTIVE) begin
        core_wdog_q <= {WDOG_W{1'b0}};
      end else if (core_wdog_q != {WDOG_W{1'b1}}) begin
        core_wdog_q <= core_wdog_q + 1'b1;
      end
      if (core_run_q != RUN_ACTIVE) begin
        core_first_q <= 1'b0;
      end else if (!core_first_q && core_new_fail) begin
        core_first_q      <= 1'b1;
        core_first_code_q <= core_new_code;
        core_first_item_q <= core_new_item;
      end
    end
  end

  // FAULT EVENTS
  reg [ NCLK-1:0] evt_fail_pend_q;
  reg [ NCLK-1:0] evt_drift_pend_q;
  reg             evt_cfg_pend_q;
  reg [      7:0] evt_cfg_item_q;
  reg             evt_busy_q;
  reg [      1:0] evt_kind_q;
  reg [IDX_W-1:0] evt_idx_q;
  reg             evt_pick;
  reg [      1:0] evt_pick_kind;
  reg [IDX_W-1:0] evt_pick_idx;
  reg [     17:0] evt_pick_data;
  reg [ NCLK-1:0] evt_fail_clr;
  reg [ NCLK-1:0] evt_drift_clr;
  reg             evt_cfg_clr;

  always @(*) begin
    evt_pick      = 1'b0;
    evt_pick_kind = EVT_FAIL;
    evt_pick_idx  = {IDX_W{1'b0}};
    evt_pick_data = 18'd0;
    for (k = NCLK - 1; k >= 0; k = k - 1) begin
      if (evt_drift_pend_q[k]) begin
        evt_pick      = 1'b1;
        evt_pick_kind = EVT_DRIFT;
        evt_pick_idx  = k[IDX_W-1:0];
        evt_pick_data = {EVT_DRIFT, MB_CODE_CLK_DRIFT, k[7:0]};
      end
    end
    if (evt_cfg_pend_q) begin
      evt_pick      = 1'b1;
      evt_pick_kind = EVT_CFG;
      evt_pick_idx  = {IDX_W{1'b0}};
      evt_pick_data = {EVT_CFG, MB_CODE_CLK_CFG, evt_cfg_item_q};
    end
    for (k = NCLK - 1; k >= 0; k = k - 1) begin
      if (evt_fail_pend_q[k]) begin
        evt_pick      = 1'b1;
        evt_pick_kind = EVT_FAIL;
        evt_pick_idx  = k[IDX_W-1:0];
        evt_pick_data = {EVT_FAIL, mon_code[k*8+:8], k[7:0]};
      end
    end
  end

  // a pending flag clears only on the acknowledge of its own transfer
  always @(*) begin
    evt_fail_clr  = {NCLK{1'b0}};
    evt_drift_clr = {NCLK{1'b0}};
    evt_cfg_clr   = 1'b0;
    if (evt_busy_q && evt_ack_i) begin
      for (k = 0; k < NCLK; k = k + 1) begin
        if (evt_idx_q == k[IDX_W-1:0]) begin
          evt_fail_clr[k]  = (evt_kind_q == EVT_FAIL);
          evt_drift_clr[k] = (evt_kind_q == EVT_DRIFT);
        end
      end
      evt_cfg_clr = (evt_kind_q == EVT_CFG);
    end
  end

  assign evt_valid_o = evt_pick && !evt_busy_q && core_chan_up;
  assign evt_data_o  = evt_pick_data;

  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      evt_fail_pend_q  <= {NCLK{1'b0}};
      evt_drift_pend_q <= {NCLK{1'b0}};
      evt_cfg_pend_q   <= 1'b0;
      evt_cfg_item_q   <= 8'd0;
      evt_busy_q       <= 1'b0;
      evt_kind_q       <= EVT_FAIL;
      evt_idx_q        <= {IDX_W{1'b0}};
    end else begin
      evt_fail_pend_q  <= (evt_fail_pend_q & ~evt_fail_clr) | mon_fail_evt;
      evt_drift_pend_q <= (evt_drift_pend_q & ~evt_drift_clr) | mon_drift_evt;
      if (core_cfg_evt) begin
        evt_cfg_pend_q <= 1'b1;
        evt_cfg_item_q <= chk_item_q;
      end else if (evt_cfg_clr) begin
        evt_cfg_pend_q <= 1'b0;
      end
      if (!core_chan_up || (evt_busy_q && evt_ack_i)) begin
        evt_busy_q <= 1'b0;
      end else if (evt_valid_o && evt_ready_i) begin
        evt_busy_q <= 1'b1;
        evt_kind_q <= evt_pick_kind;
        evt_idx_q  <= evt_pick_idx;
      end
    end
  end

  // STATUS READ-BACK
  reg [IDX_W-1:0] sts_idx_q;
  reg [      2:0] sts_state;
  reg             sts_drift;
  reg [      7:0] sts_code;
  reg [CNT_W-1:0] sts_count;

  always @(*) begin
    sts_state = ST_OFF;
    sts_drift = 1'b0;
    sts_code  = MB_CODE_NONE;
    sts_count = {CNT_W{1'b0}};
    for (k = 0; k < NCLK; k = k + 1) begin
      if (sts_idx_q == k[IDX_W-1:0]) begin
        sts_state = mon_state[k*3+:3];
        sts_drift = mon_drift[k];
        sts_code  = mon_code[k*8+:8];
        sts_count = mon_count[k*CNT_W+:CNT_W];
      end
    end
  end

  assign sts_valid_o = core_chan_up;
  assign sts_data_o = {
    fallback_req_o, clk_fatal_ref_o, sts_idx_q, sts_state, sts_drift, sts_code, sts_count
  };

  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      sts_idx_q <= {IDX_W{1'b0}};
    end else if (sts_valid_o && sts_ready_i) begin
      if ({1'b0, sts_idx_q} == NCLK_LAST) begin
        sts_idx_q <= {IDX_W{1'b0}};
      end else begin
        sts_idx_q <= sts_idx_q + 1'b1;
      end
    end
  end

  // FALLBACK REQUEST
  reg core_sticky_q;
  reg core_src_mon;
  reg core_src_fail;

  always @(*) begin
    core_src_mon  = 1'b0;
    core_src_fail = 1'b0;
    for (k = 0; k < NCLK; k = k + 1) begin
      if (cfg_source == k[IDX_W-1:0]) begin
        core_src_mon  = (mon_state[k*3+:3] == ST_MON);
        core_src_fail = mon_is_fail[k];
      end
    end
  end

  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      core_sticky_q  <= 1'b0;
      fallback_req_o <= 1'b1;
      any_fail_o     <= 1'b0;
      any_drift_o    <= 1'b0;
    end else begin
      core_sticky_q  <= core_sticky_q || core_src_fail;
      fallback_req_o <= core_sticky_q || !core_src_mon;
      any_fail_o     <= (mon_is_fail != {NCLK{1'b0}});
      any_drift_o    <= (mon_drift != {NCLK{1'b0}});
    end
  end

  // FATAL FLOP
  // Kept through a warm reset. A set and a clear in one cycle leave it set.
  always @(posedge clk_ref or negedge rst_ret_ref_n) begin
    if (!rst_ret_ref_n) begin
      clk_fatal_ref_o <= 1'b0;
    end else if (mon_is_fail != {NCLK{1'b0}}) begin
      clk_fatal_ref_o <= 1'b1;
    end else if (clr_valid_i) begin
      clk_fatal_ref_o <= 1'b0;
    end
  end

endmodule
