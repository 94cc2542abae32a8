// Power-on test stage walker with watchdogs and in-order records.
module mb_seq_post (
    input  wire         clk,
    input  wire         rst_clk_n,
    input  wire         frz,
    input  wire [  4:0] stg_en_i,
    input  wire [ 14:0] stg_parent_i,
    input  wire [119:0] wdog_limit_i,
    input  wire         post_grant_i,
    input  wire [  9:0] owner_i,
    input  wire [  4:0] busy_i,
    input  wire [  4:0] hung_i,
    input  wire [  4:0] done_i,
    input  wire [114:0] result_i,
    input  wire         sup_evt_i,
    input  wire         clk_evt_i,
    input  wire         run_stop_i,
    output reg          post_active_o,
    output reg  [  4:0] post_start_o,
    output reg  [  4:0] post_abort_o,
    output reg  [  4:0] post_hung_o,
    output reg          post_begin_o,
    output reg          rec_wr_o,
    output reg  [  2:0] rec_stage_o,
    output reg  [ 22:0] rec_res_o,
    output reg          fail_wr_o,
    output reg  [  2:0] fail_stage_o,
    output reg  [ 22:0] fail_res_o,
    output reg          pend_wr_o,
    output reg  [ 22:0] pend_res_o,
    output reg          abort_wr_o,
    output reg  [  2:0] abort_stage_o,
    output reg  [  7:0] abort_code_o,
    output reg  [  2:0] cur_stage_o,
    output reg  [  4:0] rec_mask_o,
    output reg          post_end_o,
    output reg          post_done_o,
    output reg          post_pass_o,
    output reg          clk_degraded_o,
    output reg          wdog_evt_o,
    output reg  [  7:0] wdog_item_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RES_W = MB_RES_W;
  localparam integer LIM_W = 24;
  localparam integer STG_W = 3;

  // The main chain and the image stage step through the same states. The
  // image stage waits in DECIDE for CLK and its parent, and holds its
  // result in END until LOGIC has recorded.
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DECIDE = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_ABORT = 3'd3;
  localparam [2:0] ST_END = 3'd4;

  localparam integer STEP_W = 3 + LIM_W + 2 + RES_W + 3;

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

  function [RES_W-1:0] seq_res;
    input [2:0] status;
    input [7:0] code;
    input [2:0] item;
    begin
      seq_res = {status, MB_UNIT_SEQ, code, 5'd0, item};
    end
  endfunction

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

  // STAGE STEP
  // Result is {state, watchdog count, hit, record, result, start, watchdog
  // event, hang}. The clock monitor counts the CLK stage's watchdog itself,
  // so its expiry reaches the fatal watchdog source only through the result.
  function automatic [STEP_W-1:0] stage_step;
    input [2:0] state;
    input [LIM_W-1:0] wdog;
    input hit;
    input [2:0] stage;
    input ready;
    input enabled;
    input [2:0] parent;
    input parent_ok;
    input hung;
    input free;
    input done;
    input [RES_W-1:0] eng_res;
    input [LIM_W-1:0] limit;
    input stopped;
    input stopping;
    input [7:0] stop_code;
    input frozen;
    reg [2:0] state_n;
    reg [LIM_W-1:0] wdog_n;
    reg hit_n;
    reg rec;
    reg [RES_W-1:0] res;
    reg start;
    reg wdog_evt;
    reg hung_rec;
    reg hang_res;
    begin
      state_n = state;
      wdog_n = wdog;
      hit_n = hit;
      rec = 1'b0;
      res = {RES_W{1'b0}};
      start = 1'b0;
      wdog_evt = 1'b0;
      hung_rec = 1'b0;
      hang_res = (eng_res[MB_RES_UN+:4] == MB_UNIT_SEQ) &&
          (eng_res[MB_RES_CD+:8] == MB_CODE_ENG_HUNG);

      case (state)
        ST_DECIDE: begin
          if (stopped) begin
            rec = 1'b1;
            res = seq_res(MB_ST_ABORTED, stop_code, stage);
          end else if (stopping) begin
            state_n = ST_DECIDE;
          end else if (ready) begin
            if (!enabled) begin
              rec = 1'b1;
              res = seq_res(MB_ST_SKIPPED, MB_CODE_DISABLED, stage);
            end else if (!parent_ok) begin
              rec = 1'b1;
              res = seq_res(MB_ST_SKIPPED, MB_CODE_PARENT, parent);
            end else if (hung) begin
              rec = 1'b1;
              res = seq_res(MB_ST_FAIL, MB_CODE_ENG_HUNG, stage);
              hung_rec = 1'b1;
            end else if (free && !frozen) begin
              start = 1'b1;
              wdog_n = limit;
              hit_n = 1'b0;
              state_n = ST_RUN;
            end
          end
        end

        ST_RUN: begin
          if (done) begin
            rec = 1'b1;
            res = eng_res;
            wdog_evt = (stage == MB_STG_CLK) && (eng_res[MB_RES_ST+:3] == MB_ST_FAIL) &&
                (eng_res[MB_RES_CD+:8] == MB_CODE_WDOG);
          end else if (stopping) begin
            state_n = ST_ABORT;
          end else if ((stage != MB_STG_CLK) && (wdog <= 1)) begin
            hit_n = 1'b1;
            state_n = ST_ABORT;
          end else begin
            wdog_n = wdog - 1'b1;
          end
        end

        ST_ABORT: begin
          if (done) begin
            rec = 1'b1;
            if (hang_res) begin
              res = eng_res;
            end else if (hit) begin
              res = seq_res(MB_ST_FAIL, MB_CODE_WDOG, stage);
              wdog_evt = 1'b1;
            end else if (eng_res[MB_RES_ST+:3] != MB_ST_ABORTED) begin
              res = eng_res;
            end else begin
              res = seq_res(MB_ST_ABORTED, stop_code, stage);
            end
          end
        end

        default: ;
      endcase

      stage_step = {state_n, wdog_n, hit_n, rec, res, start, wdog_evt, hung_rec};
    end
  endfunction

  // MAIN CHAIN (SUP, CLK, MEM, LOGIC)
  reg main_rec;
  reg [RES_W-1:0] main_res;
  reg main_start;
  reg main_wdog;
  reg main_hung;

  always @* begin
    {main_state_d, main_wdog_d, main_hit_d, main_rec, main_res, main_start, main_wdog, main_hung} =
        stage_step(main_state_q, main_wdog_q, main_hit_q, head_stage, 1'b1, stg_en_i[head_stage],
                   head_parent, sat_ext[head_parent], eng_hung[head_stage], eng_free[head_stage],
                   head_done, head_res, head_limit, stop_q, stop_now, stop_code_q, frz);
    head_d = head_q;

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
  reg img_cap;
  reg [RES_W-1:0] img_cap_res;
  reg img_start;
  reg img_wdog;
  reg img_rec;
  reg img_hung_rec;

  always @* begin
    {img_state_d, img_wdog_d, img_hit_d, img_cap, img_cap_res, img_start, img_wdog, img_hung_rec} =
        stage_step(img_state_q, img_wdog_q, img_hit_q, MB_STG_IMG, img_ready,
                   stg_en_i[MB_STG_IMG], img_parent, sat_ext[img_parent], eng_hung[MB_ENG_CRC],
                   eng_free[MB_ENG_CRC], done_i[MB_ENG_CRC], img_eng_res, img_limit, stop_q,
                   stop_now, stop_code_q, frz);
    img_rec = 1'b0;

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
