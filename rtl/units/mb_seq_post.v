// Power-on test stage walker with watchdogs and in-order records.
`include "mb_widths.vh"
module mb_seq_post (
    input  wire                                clk,
    input  wire                                rst_clk_n,
    input  wire                                frz,
    input  wire [                         4:0] stg_en_i,
    input  wire [`MB_NUM_STAGES*`MB_STG_W-1:0] stg_parent_i,
    input  wire [                       119:0] wdog_limit_i,
    input  wire                                post_grant_i,
    input  wire [   `MB_NUM_ENG*`MB_OWN_W-1:0] owner_i,
    input  wire [                         4:0] busy_i,
    input  wire [                         4:0] hung_i,
    input  wire [                         4:0] done_i,
    input  wire [   `MB_NUM_ENG*`MB_RES_W-1:0] result_i,
    input  wire                                sup_evt_i,
    input  wire                                clk_evt_i,
    input  wire                                run_stop_i,
    output reg                                 post_active_o,
    output reg  [                         4:0] post_start_o,
    output reg  [                         4:0] post_abort_o,
    output reg  [                         4:0] post_hung_o,
    output reg                                 post_begin_o,
    output reg                                 rec_wr_o,
    output reg  [               `MB_STG_W-1:0] rec_stage_o,
    output reg  [               `MB_RES_W-1:0] rec_res_o,
    output reg                                 fail_wr_o,
    output reg  [               `MB_STG_W-1:0] fail_stage_o,
    output reg  [               `MB_RES_W-1:0] fail_res_o,
    output reg                                 pend_wr_o,
    output reg  [               `MB_RES_W-1:0] pend_res_o,
    output reg                                 abort_wr_o,
    output reg  [               `MB_STG_W-1:0] abort_stage_o,
    output reg  [              `MB_CODE_W-1:0] abort_code_o,
    output reg  [               `MB_STG_W-1:0] cur_stage_o,
    output reg  [                         4:0] rec_mask_o,
    output reg                                 post_end_o,
    output reg                                 post_done_o,
    output reg                                 post_pass_o,
    output reg                                 clk_degraded_o,
    output reg                                 wdog_evt_o,
    output reg  [              `MB_ITEM_W-1:0] wdog_item_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RES_W = MB_RES_W;
  localparam integer LIM_W = 24;
  localparam integer STG_W = 3;

  // The main chain and the image stage step through the same states, and
  // mb_seq_stage uses the same codes. The image stage waits in DECIDE for
  // CLK and its parent, and holds its result in END until LOGIC has
  // recorded.
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DECIDE = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_ABORT = 3'd3;
  localparam [2:0] ST_END = 3'd4;

  // STATE
  reg [2:0] main_state_q;
  reg [2:0] main_state_d;
  reg [1:0] head_q;
  reg [1:0] head_d;
  reg [LIM_W-1:0] main_wdog_q;
  reg [LIM_W-1:0] main_wdog_d;
  reg main_hit_q;
  reg main_hit_d;

  reg [2:0] img_state_q;
  reg [2:0] img_state_d;
  reg [RES_W-1:0] img_res_q;
  reg [RES_W-1:0] img_res_d;
  reg [LIM_W-1:0] img_wdog_q;
  reg [LIM_W-1:0] img_wdog_d;
  reg img_hit_q;
  reg img_hit_d;
  reg img_fail_pend_q;
  reg img_wdog_pend_q;

  reg [4:0] sat_q;
  reg pass_acc_q;
  reg stop_q;
  reg [7:0] stop_code_q;

  // STAGE HELPERS
  wire [7:0] rec_ext = {3'b111, rec_mask_o};
  wire [7:0] sat_ext = {3'b111, sat_q};

  wire [2:0] head_stage = {1'b0, head_q};
  wire [2:0] head_parent = stg_parent_i[head_q*STG_W+:STG_W];
  wire [2:0] img_parent = stg_parent_i[MB_STG_IMG*STG_W+:STG_W];
  wire [RES_W-1:0] head_res = result_i[head_q*RES_W+:RES_W];
  wire [LIM_W-1:0] head_limit = wdog_limit_i[head_q*LIM_W+:LIM_W];
  wire [LIM_W-1:0] img_limit = wdog_limit_i[MB_STG_IMG*LIM_W+:LIM_W];
  wire [RES_W-1:0] img_eng_res = result_i[MB_ENG_CRC*RES_W+:RES_W];
  wire [2:0] head_status = head_res[MB_RES_ST+:3];
  wire [3:0] head_onehot = 4'b0001 << head_q;
  wire head_done = done_i[head_stage];
  wire img_ready = rec_mask_o[MB_STG_CLK] && rec_ext[img_parent];

  reg [4:0] eng_free;
  integer e;
  always @* begin
    for (e = 0; e < 5; e = e + 1) begin
      eng_free[e] = (owner_i[e*2+:2] == MB_OWN_NONE) && !busy_i[e];
    end
  end

  wire [4:0] eng_hung = hung_i & busy_i;

  function res_good;
    input [2:0] status;
    input [7:0] code;
    begin
      res_good = (status == MB_ST_PASS) || (status == MB_ST_DEGRADED) ||
          ((status == MB_ST_SKIPPED) && (code == MB_CODE_DISABLED));
    end
  endfunction

  // STOP DETECT
  wire img_last = (img_state_q == ST_END) && rec_mask_o[MB_STG_LOGIC];
  wire sup_fail = (main_state_q == ST_RUN) && (head_stage == MB_STG_SUP) && head_done &&
      (head_status == MB_ST_FAIL);
  wire supply_stop = sup_evt_i || sup_fail;
  wire stop_now = post_active_o && !stop_q && !img_last && (supply_stop || run_stop_i);
  wire [7:0] stop_code_now = supply_stop ? MB_CODE_ABORT_SUPPLY : MB_CODE_ABORT_KEY;

  // MAIN CHAIN (SUP, CLK, MEM, LOGIC)
  wire [2:0] main_step_state;
  wire [LIM_W-1:0] main_step_wdog;
  wire main_step_hit;
  wire main_rec;
  wire [RES_W-1:0] main_res;
  wire main_start;
  wire main_wdog;
  wire main_hung;

  mb_seq_stage #(
      .LIM_W(LIM_W)
  ) u_main_stage (
      .state_i    (main_state_q),
      .wdog_i     (main_wdog_q),
      .hit_i      (main_hit_q),
      .stage_i    (head_stage),
      .ready_i    (1'b1),
      .enabled_i  (stg_en_i[head_stage]),
      .parent_i   (head_parent),
      .parent_ok_i(sat_ext[head_parent]),
      .hung_i     (eng_hung[head_stage]),
      .free_i     (eng_free[head_stage]),
      .done_i     (head_done),
      .result_i   (head_res),
      .limit_i    (head_limit),
      .stopped_i  (stop_q),
      .stopping_i (stop_now),
      .stop_code_i(stop_code_q),
      .frz        (frz),
      .state_o    (main_step_state),
      .wdog_o     (main_step_wdog),
      .hit_o      (main_step_hit),
      .rec_o      (main_rec),
      .res_o      (main_res),
      .start_o    (main_start),
      .wdog_evt_o (main_wdog),
      .hung_rec_o (main_hung)
  );

  always @* begin
    main_state_d = main_step_state;
    main_wdog_d  = main_step_wdog;
    main_hit_d   = main_step_hit;
    head_d       = head_q;

    case (main_state_q)
      ST_IDLE: begin
        if (post_grant_i) begin
          main_state_d = ST_DECIDE;
          head_d = MB_STG_SUP[1:0];
        end
      end

      ST_DECIDE, ST_RUN, ST_ABORT: ;

      default: begin
        if (img_last) begin
          main_state_d = ST_IDLE;
        end
      end
    endcase

    if (main_rec) begin
      if (head_stage == MB_STG_LOGIC) begin
        main_state_d = ST_END;
      end else begin
        head_d = head_q + 1'b1;
        main_state_d = ST_DECIDE;
      end
    end
  end

  wire main_fail = main_rec && (main_res[MB_RES_ST+:3] == MB_ST_FAIL);

  // IMAGE STAGE
  wire [2:0] img_step_state;
  wire [LIM_W-1:0] img_step_wdog;
  wire img_step_hit;
  wire img_cap;
  wire [RES_W-1:0] img_cap_res;
  wire img_start;
  wire img_wdog;
  wire img_hung_rec;
  reg img_rec;

  mb_seq_stage #(
      .LIM_W(LIM_W)
  ) u_img_stage (
      .state_i    (img_state_q),
      .wdog_i     (img_wdog_q),
      .hit_i      (img_hit_q),
      .stage_i    (MB_STG_IMG),
      .ready_i    (img_ready),
      .enabled_i  (stg_en_i[MB_STG_IMG]),
      .parent_i   (img_parent),
      .parent_ok_i(sat_ext[img_parent]),
      .hung_i     (eng_hung[MB_ENG_CRC]),
      .free_i     (eng_free[MB_ENG_CRC]),
      .done_i     (done_i[MB_ENG_CRC]),
      .result_i   (img_eng_res),
      .limit_i    (img_limit),
      .stopped_i  (stop_q),
      .stopping_i (stop_now),
      .stop_code_i(stop_code_q),
      .frz        (frz),
      .state_o    (img_step_state),
      .wdog_o     (img_step_wdog),
      .hit_o      (img_step_hit),
      .rec_o      (img_cap),
      .res_o      (img_cap_res),
      .start_o    (img_start),
      .wdog_evt_o (img_wdog),
      .hung_rec_o (img_hung_rec)
  );

  always @* begin
    img_state_d = img_step_state;
    img_wdog_d  = img_step_wdog;
    img_hit_d   = img_step_hit;
    img_rec     = 1'b0;

    case (img_state_q)
      ST_IDLE: begin
        if (post_grant_i) begin
          img_state_d = ST_DECIDE;
        end
      end

      ST_DECIDE, ST_RUN, ST_ABORT: ;

      default: begin
        if (rec_mask_o[MB_STG_LOGIC]) begin
          img_rec = 1'b1;
          img_state_d = ST_IDLE;
        end
      end
    endcase

    if (img_cap) begin
      img_state_d = ST_END;
    end
  end

  always @* begin
    img_res_d = img_res_q;
    if (img_cap) begin
      img_res_d = img_cap_res;
    end
  end

  wire img_fail = img_cap && (img_cap_res[MB_RES_ST+:3] == MB_ST_FAIL);

  // RECORD BOOKKEEPING
  wire rec_any = main_rec || img_rec;
  wire [2:0] rec_stage = img_rec ? MB_STG_IMG : head_stage;
  wire [RES_W-1:0] rec_res = img_rec ? img_res_q : main_res;
  wire rec_good = res_good(rec_res[MB_RES_ST+:3], rec_res[MB_RES_CD+:8]);
  wire [2:0] rec_ptr_d = cur_stage_o + {2'd0, rec_any};

  reg [4:0] rec_mask_d;
  reg [4:0] sat_d;
  always @* begin
    rec_mask_d = rec_mask_o;
    sat_d = sat_q;
    if (img_rec) begin
      rec_mask_d[MB_STG_IMG] = 1'b1;
      sat_d[MB_STG_IMG] = rec_good;
    end else if (main_rec) begin
      rec_mask_d = rec_mask_o | {1'b0, head_onehot};
      sat_d = sat_q | ({1'b0, head_onehot} & {MB_NUM_STAGES{rec_good}});
    end
  end

  always @* begin
    post_start_o = {img_start, head_onehot & {4{main_start}}};
    post_hung_o  = {img_hung_rec, head_onehot & {4{main_hung}}};
    post_abort_o = {img_state_q == ST_ABORT, head_onehot & {4{main_state_q == ST_ABORT}}};
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      main_state_q <= ST_IDLE;
      head_q       <= MB_STG_SUP[1:0];
      main_wdog_q  <= {LIM_W{1'b0}};
      main_hit_q   <= 1'b0;
      img_state_q  <= ST_IDLE;
      img_res_q    <= {RES_W{1'b0}};
      img_wdog_q   <= {LIM_W{1'b0}};
      img_hit_q    <= 1'b0;
    end else begin
      main_state_q <= main_state_d;
      head_q       <= head_d;
      main_wdog_q  <= main_wdog_d;
      main_hit_q   <= main_hit_d;
      img_state_q  <= img_state_d;
      img_res_q    <= img_res_d;
      img_wdog_q   <= img_wdog_d;
      img_hit_q    <= img_hit_d;
    end
  end

  // RUN STATE
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      post_active_o <= 1'b0;
      rec_mask_o    <= 5'd0;
      sat_q         <= 5'd0;
      cur_stage_o   <= MB_STG_SUP;
      pass_acc_q    <= 1'b0;
      stop_q        <= 1'b0;
      stop_code_q   <= MB_CODE_NONE;
      post_done_o   <= 1'b0;
      post_pass_o   <= 1'b0;
    end else if (post_grant_i) begin
      post_active_o <= 1'b1;
      rec_mask_o    <= 5'd0;
      sat_q         <= 5'd0;
      cur_stage_o   <= MB_STG_SUP;
      pass_acc_q    <= 1'b1;
      stop_q        <= 1'b0;
      stop_code_q   <= MB_CODE_NONE;
      post_done_o   <= 1'b0;
      post_pass_o   <= 1'b0;
    end else begin
      rec_mask_o  <= rec_mask_d;
      sat_q       <= sat_d;
      cur_stage_o <= rec_ptr_d;
      if (rec_any) begin
        pass_acc_q <= pass_acc_q && rec_good;
      end
      if (stop_now) begin
        stop_q      <= 1'b1;
        stop_code_q <= stop_code_now;
      end
      if (img_rec) begin
        post_active_o <= 1'b0;
        post_done_o   <= 1'b1;
        post_pass_o   <= pass_acc_q && rec_good;
      end
    end
  end

  // BANK WRITES
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      post_begin_o  <= 1'b0;
      rec_wr_o      <= 1'b0;
      rec_stage_o   <= MB_STG_SUP;
      rec_res_o     <= {RES_W{1'b0}};
      pend_wr_o     <= 1'b0;
      pend_res_o    <= {RES_W{1'b0}};
      abort_wr_o    <= 1'b0;
      abort_stage_o <= MB_STG_SUP;
      abort_code_o  <= MB_CODE_NONE;
      post_end_o    <= 1'b0;
    end else begin
      post_begin_o <= post_grant_i;
      rec_wr_o     <= rec_any;
      if (rec_any) begin
        rec_stage_o <= rec_stage;
        rec_res_o   <= rec_res;
      end
      pend_wr_o <= img_cap;
      if (img_cap) begin
        pend_res_o <= img_cap_res;
      end
      abort_wr_o <= stop_now;
      if (stop_now) begin
        abort_stage_o <= rec_ptr_d;
        abort_code_o  <= stop_code_now;
      end
      post_end_o <= img_rec;
    end
  end

  // FIRST FAILURE AND WATCHDOG SOURCE
  // MEM or LOGIC wins a same-cycle collision and IMG's report follows a
  // cycle later. The main chain cannot report again in that cycle because
  // it is deciding its next stage.
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      fail_wr_o       <= 1'b0;
      fail_stage_o    <= MB_STG_SUP;
      fail_res_o      <= {RES_W{1'b0}};
      img_fail_pend_q <= 1'b0;
      wdog_evt_o      <= 1'b0;
      wdog_item_o     <= 8'd0;
      img_wdog_pend_q <= 1'b0;
    end else begin
      fail_wr_o <= main_fail || img_fail || img_fail_pend_q;
      if (main_fail) begin
        fail_stage_o    <= head_stage;
        fail_res_o      <= main_res;
        img_fail_pend_q <= img_fail || img_fail_pend_q;
      end else if (img_fail) begin
        fail_stage_o <= MB_STG_IMG;
        fail_res_o   <= img_cap_res;
      end else if (img_fail_pend_q) begin
        fail_stage_o    <= MB_STG_IMG;
        fail_res_o      <= img_res_q;
        img_fail_pend_q <= 1'b0;
      end

      wdog_evt_o <= main_wdog || img_wdog || img_wdog_pend_q;
      if (main_wdog) begin
        wdog_item_o     <= {5'd0, head_stage};
        img_wdog_pend_q <= img_wdog || img_wdog_pend_q;
      end else if (img_wdog || img_wdog_pend_q) begin
        wdog_item_o     <= {5'd0, MB_STG_IMG};
        img_wdog_pend_q <= 1'b0;
      end
    end
  end

  // DEGRADED CLOCK
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      clk_degraded_o <= 1'b0;
    end else if (clk_evt_i || (rec_any && (rec_stage == MB_STG_CLK) &&
                               (rec_res[MB_RES_ST+:3] == MB_ST_DEGRADED))) begin
      clk_degraded_o <= 1'b1;
    end
  end

endmodule
