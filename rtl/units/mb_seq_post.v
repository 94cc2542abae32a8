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

  localparam [2:0] M_IDLE = 3'd0;
  localparam [2:0] M_DECIDE = 3'd1;
  localparam [2:0] M_RUN = 3'd2;
  localparam [2:0] M_ABORT = 3'd3;
  localparam [2:0] M_END = 3'd4;

  localparam [2:0] I_IDLE = 3'd0;
  localparam [2:0] I_WAIT = 3'd1;
  localparam [2:0] I_RUN = 3'd2;
  localparam [2:0] I_ABORT = 3'd3;
  localparam [2:0] I_HELD = 3'd4;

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
  wire [RES_W-1:0] img_eng_res = result_i[MB_ENG_CRC*RES_W+:RES_W];
  wire [2:0] head_status = head_res[MB_RES_ST+:3];
  wire             head_clk_wdog = (head_stage == MB_STG_CLK) && (head_status == MB_ST_FAIL) &&
      (head_res[MB_RES_CD+:8] == MB_CODE_WDOG);
  wire [2:0] img_status = img_eng_res[MB_RES_ST+:3];
  wire [3:0] main_done = done_i[MB_STG_LOGIC:0];
  wire [3:0] main_en = stg_en_i[MB_STG_LOGIC:0];
  wire [3:0] head_onehot = 4'b0001 << head_q;
  wire head_done = main_done[head_q];
  wire [3:0] main_busy = busy_i[MB_STG_LOGIC:0];
  wire [3:0] main_hung_in = hung_i[MB_STG_LOGIC:0];
  wire head_free = (owner_i[head_q*2+:2] == MB_OWN_NONE) && !main_busy[head_q];
  wire img_free = (owner_i[MB_ENG_CRC*2+:2] == MB_OWN_NONE) && !busy_i[MB_ENG_CRC];
  wire head_hung = main_hung_in[head_q] && main_busy[head_q];
  wire img_hung = hung_i[MB_ENG_CRC] && busy_i[MB_ENG_CRC];
  wire head_hung_res = (head_res[MB_RES_UN+:4] == MB_UNIT_SEQ) &&
      (head_res[MB_RES_CD+:8] == MB_CODE_ENG_HUNG);
  wire img_hung_res = (img_eng_res[MB_RES_UN+:4] == MB_UNIT_SEQ) &&
      (img_eng_res[MB_RES_CD+:8] == MB_CODE_ENG_HUNG);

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
  wire img_last = (img_state_q == I_HELD) && rec_mask_o[MB_STG_LOGIC];
  wire sup_fail = (main_state_q == M_RUN) && (head_stage == MB_STG_SUP) && head_done &&
      (head_status == MB_ST_FAIL);
  wire supply_stop = sup_evt_i || sup_fail;
  wire stop_now = post_active_o && !stop_q && !img_last && (supply_stop || run_stop_i);
  wire [7:0] stop_code_now = supply_stop ? MB_CODE_ABORT_SUPPLY : MB_CODE_ABORT_KEY;

  // MAIN CHAIN (SUP, CLK, MEM, LOGIC)
  reg main_rec;
  reg [RES_W-1:0] main_res;
  reg main_start;
  reg main_wdog;
  reg main_hung;

  always @* begin
    main_state_d = main_state_q;
    head_d = head_q;
    main_wdog_d = main_wdog_q;
    main_hit_d = main_hit_q;
    main_rec = 1'b0;
    main_res = {RES_W{1'b0}};
    main_start = 1'b0;
    main_wdog = 1'b0;
    main_hung = 1'b0;

    case (main_state_q)
      M_IDLE: begin
        if (post_grant_i) begin
          main_state_d = M_DECIDE;
          head_d = MB_STG_SUP[1:0];
        end
      end

      M_DECIDE: begin
        if (stop_q) begin
          main_rec = 1'b1;
          main_res = seq_res(MB_ST_ABORTED, stop_code_q, head_stage);
        end else if (stop_now) begin
          main_state_d = M_DECIDE;
        end else if (!main_en[head_q]) begin
          main_rec = 1'b1;
          main_res = seq_res(MB_ST_SKIPPED, MB_CODE_DISABLED, head_stage);
        end else if (!sat_ext[head_parent]) begin
          main_rec = 1'b1;
          main_res = seq_res(MB_ST_SKIPPED, MB_CODE_PARENT, head_parent);
        end else if (head_hung) begin
          main_rec  = 1'b1;
          main_res  = seq_res(MB_ST_FAIL, MB_CODE_ENG_HUNG, head_stage);
          main_hung = 1'b1;
        end else if (head_free && !frz) begin
          main_start   = 1'b1;
          main_wdog_d  = head_limit;
          main_hit_d   = 1'b0;
          main_state_d = M_RUN;
        end
      end

      M_RUN: begin
        if (head_done) begin
          main_rec  = 1'b1;
          main_res  = head_res;
          // The clock monitor counts the CLK stage's watchdog itself, so its
          // expiry reaches the fatal watchdog source only through the result.
          main_wdog = head_clk_wdog;
        end else if (stop_now) begin
          main_state_d = M_ABORT;
        end else if ((head_stage != MB_STG_CLK) && (main_wdog_q <= 1)) begin
          main_hit_d   = 1'b1;
          main_state_d = M_ABORT;
        end else begin
          main_wdog_d = main_wdog_q - 1'b1;
        end
      end

      M_ABORT: begin
        if (head_done) begin
          main_rec = 1'b1;
          if (head_hung_res) begin
            main_res = head_res;
          end else if (main_hit_q) begin
            main_res  = seq_res(MB_ST_FAIL, MB_CODE_WDOG, head_stage);
            main_wdog = 1'b1;
          end else if (head_status != MB_ST_ABORTED) begin
            main_res = head_res;
          end else begin
            main_res = seq_res(MB_ST_ABORTED, stop_code_q, head_stage);
          end
        end
      end

      default: begin
        if (img_last) begin
          main_state_d = M_IDLE;
        end
      end
    endcase

    if (main_rec) begin
      if (head_stage == MB_STG_LOGIC) begin
        main_state_d = M_END;
      end else begin
        head_d = head_q + 1'b1;
        main_state_d = M_DECIDE;
      end
    end
  end

  wire             main_fail = main_rec && (main_res[MB_RES_ST+:3] == MB_ST_FAIL);

  // IMAGE STAGE
  reg              img_cap;
  reg  [RES_W-1:0] img_cap_res;
  reg              img_start;
  reg              img_wdog;
  reg              img_rec;
  reg              img_hung_rec;

  always @* begin
    img_state_d = img_state_q;
    img_wdog_d = img_wdog_q;
    img_hit_d = img_hit_q;
    img_cap = 1'b0;
    img_cap_res = {RES_W{1'b0}};
    img_start = 1'b0;
    img_wdog = 1'b0;
    img_rec = 1'b0;
    img_hung_rec = 1'b0;

    case (img_state_q)
      I_IDLE: begin
        if (post_grant_i) begin
          img_state_d = I_WAIT;
        end
      end

      I_WAIT: begin
        if (stop_q) begin
          img_cap = 1'b1;
          img_cap_res = seq_res(MB_ST_ABORTED, stop_code_q, MB_STG_IMG);
        end else if (stop_now) begin
          img_state_d = I_WAIT;
        end else if (rec_mask_o[MB_STG_CLK] && rec_ext[img_parent]) begin
          if (!stg_en_i[MB_STG_IMG]) begin
            img_cap = 1'b1;
            img_cap_res = seq_res(MB_ST_SKIPPED, MB_CODE_DISABLED, MB_STG_IMG);
          end else if (!sat_ext[img_parent]) begin
            img_cap = 1'b1;
            img_cap_res = seq_res(MB_ST_SKIPPED, MB_CODE_PARENT, img_parent);
          end else if (img_hung) begin
            img_cap = 1'b1;
            img_cap_res = seq_res(MB_ST_FAIL, MB_CODE_ENG_HUNG, MB_STG_IMG);
            img_hung_rec = 1'b1;
          end else if (img_free && !frz) begin
            img_start   = 1'b1;
            img_wdog_d  = wdog_limit_i[MB_STG_IMG*LIM_W+:LIM_W];
            img_hit_d   = 1'b0;
            img_state_d = I_RUN;
          end
        end
      end

      I_RUN: begin
        if (done_i[MB_ENG_CRC]) begin
          img_cap = 1'b1;
          img_cap_res = img_eng_res;
        end else if (stop_now) begin
          img_state_d = I_ABORT;
        end else if (img_wdog_q <= 1) begin
          img_hit_d   = 1'b1;
          img_state_d = I_ABORT;
        end else begin
          img_wdog_d = img_wdog_q - 1'b1;
        end
      end

      I_ABORT: begin
        if (done_i[MB_ENG_CRC]) begin
          img_cap = 1'b1;
          if (img_hung_res) begin
            img_cap_res = img_eng_res;
          end else if (img_hit_q) begin
            img_cap_res = seq_res(MB_ST_FAIL, MB_CODE_WDOG, MB_STG_IMG);
            img_wdog = 1'b1;
          end else if (img_status != MB_ST_ABORTED) begin
            img_cap_res = img_eng_res;
          end else begin
            img_cap_res = seq_res(MB_ST_ABORTED, stop_code_q, MB_STG_IMG);
          end
        end
      end

      default: begin
        if (rec_mask_o[MB_STG_LOGIC]) begin
          img_rec = 1'b1;
          img_state_d = I_IDLE;
        end
      end
    endcase

    if (img_cap) begin
      img_state_d = I_HELD;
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
    post_start_o = 5'd0;
    if (main_start) begin
      post_start_o[MB_STG_LOGIC:0] = head_onehot;
    end
    if (img_start) begin
      post_start_o[MB_ENG_CRC] = 1'b1;
    end

    post_hung_o = 5'd0;
    if (main_hung) begin
      post_hung_o[MB_STG_LOGIC:0] = head_onehot;
    end
    if (img_hung_rec) begin
      post_hung_o[MB_ENG_CRC] = 1'b1;
    end

    post_abort_o = 5'd0;
    if (main_state_q == M_ABORT) begin
      post_abort_o[MB_STG_LOGIC:0] = head_onehot;
    end
    if (img_state_q == I_ABORT) begin
      post_abort_o[MB_ENG_CRC] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      main_state_q <= M_IDLE;
      head_q       <= MB_STG_SUP[1:0];
      main_wdog_q  <= {LIM_W{1'b0}};
      main_hit_q   <= 1'b0;
      img_state_q  <= I_IDLE;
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
