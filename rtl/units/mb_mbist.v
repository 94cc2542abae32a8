// Memory self-test engine with group lanes, power budget, collars and failure log.
module mb_mbist #(
    parameter integer NMEM = 16,
    parameter integer NGRP = 4,
    parameter integer HAS_TRANSP = 1,
    parameter integer MEM_AW = 12,
    parameter integer MEM_DW = 64,
    parameter integer MEM_CW = 3
) (
    input  wire                   clk,
    input  wire                   rst_clk_n,
    input  wire                   rst_ret_clk_n,
    input  wire                   frz,
    // register bus
    input  wire                   rb_sel_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Offsets are word aligned, so bits [1:0] are always zero.
    input  wire [           11:0] rb_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           31:0] rb_wdata_i,
    input  wire                   rb_wr_i,
    input  wire                   rb_rd_i,
    output wire [           31:0] rb_rdata_o,
    output wire                   rb_err_o,
    // engine handshake
    input  wire                   start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Mode bits [7:3] are reserved for this engine.
    input  wire [            7:0] mode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   abort_i,
    output reg                    busy_o,
    output reg                    done_o,
    output reg  [           22:0] result_o,
    // transparent slice
    input  wire [            3:0] slice_mem_i,
    input  wire [           12:0] slice_words_i,
    input  wire [     MEM_AW-1:0] slice_addr_i,
    output wire [     MEM_AW-1:0] slice_next_addr_o,
    // fault events
    output reg                    mem_flt_evt_o,
    output reg                    mem_flt_cause_o,
    output reg  [            7:0] mem_flt_code_o,
    output reg  [            7:0] mem_flt_item_o,
    output reg                    cfg_flt_evt_o,
    output reg                    cfg_flt_cause_o,
    output reg  [            7:0] cfg_flt_code_o,
    output reg  [            7:0] cfg_flt_item_o,
    // functional ports
    input  wire [       NMEM-1:0] fn_valid_i,
    output wire [       NMEM-1:0] fn_ready_o,
    input  wire [       NMEM-1:0] fn_we_i,
    input  wire [NMEM*MEM_AW-1:0] fn_addr_i,
    input  wire [NMEM*MEM_DW-1:0] fn_wdata_i,
    input  wire [NMEM*MEM_DW-1:0] fn_wmask_i,
    output wire [       NMEM-1:0] fn_rvalid_o,
    output wire [NMEM*MEM_DW-1:0] fn_rdata_o,
    // macro ports
    output wire [       NMEM-1:0] ram_cs_o,
    output wire [       NMEM-1:0] ram_we_o,
    output wire [NMEM*MEM_AW-1:0] ram_addr_o,
    output wire [NMEM*MEM_DW-1:0] ram_wdata_o,
    output wire [NMEM*MEM_DW-1:0] ram_wmask_o,
    input  wire [NMEM*MEM_DW-1:0] ram_rdata_i
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SIZES
  localparam integer MPG = NMEM / NGRP;
  localparam integer LM_W = (MPG > 1) ? $clog2(MPG) : 1;
  localparam integer MEM_W = 4;
  localparam integer NUC = 8;
  localparam integer UC_W = 18;
  localparam integer ELEM_W = 3;
  localparam integer OP_W = 3;
  localparam integer PAUSE_W = 24;
  localparam integer WORD_W = 13;
  localparam integer WT_W = 4;
  localparam integer BUD_W = 8;
  localparam integer OVF_W = 16;
  localparam integer LOG_W = MEM_W + MEM_AW + ELEM_W + OP_W + MEM_DW;
  localparam integer BITS_W = 96;

  // REGISTER OFFSETS (word index)
  localparam [9:0] REG_CTRL = 10'h000;
  localparam [9:0] REG_STATUS = 10'h001;
  localparam [9:0] REG_RESULT = 10'h002;
  localparam [9:0] REG_FAIL_MAP = 10'h003;
  localparam [9:0] REG_MEM_EN = 10'h004;
  localparam [9:0] REG_BUDGET = 10'h005;
  localparam [9:0] REG_WEIGHT0 = 10'h006;
  localparam [9:0] REG_WEIGHT1 = 10'h007;
  localparam [9:0] REG_PAUSE = 10'h008;
  localparam [9:0] REG_TR_MEM = 10'h009;
  localparam [9:0] REG_TR_ADDR = 10'h00A;
  localparam [9:0] REG_TR_WORDS = 10'h00B;
  localparam [9:0] REG_TR_NEXT = 10'h00C;
  localparam [9:0] REG_UCODE = 10'h010;
  localparam [9:0] REG_LOG_STAT = 10'h020;
  localparam [9:0] REG_LOG = 10'h040;

  // CTRL FIELDS
  localparam integer CTRL_SEL = 0;
  localparam integer CTRL_ROW = 1;
  localparam integer CTRL_BG = 2;
  localparam integer CTRL_LEN = 4;
  localparam integer LOG_CLR = 8;

  // RESET VALUES
  localparam [6:0] CTRL_RESET = 7'h50;
  localparam [BUD_W-1:0] BUDGET_RESET = 8'd4;
  localparam [PAUSE_W-1:0] PAUSE_RESET = 24'h000400;
  localparam [WORD_W-1:0] WORDS_RESET = 13'h1000;
  localparam [ELEM_W-1:0] MARCH_LAST = 3'd5;
  localparam [NUC*UC_W-1:0] MARCH_C = {
    18'h00000, 18'h00000, 18'h21000, 18'h12009, 18'h1200C, 18'h02009, 18'h0200C, 18'h21002
  };
  localparam [1:0] DIR_PAUSE = 2'd3;

  // RUN STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_LAUNCH = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_RESULT = 3'd4;

  localparam [7:0] ITEM_NONE = 8'hFF;

  integer                 i;
  integer                 e;

  // CONFIGURATION REGISTERS
  reg     [          6:0] ctrl_q;
  reg     [     NMEM-1:0] mem_en_q;
  reg     [    BUD_W-1:0] budget_q;
  reg     [NMEM*WT_W-1:0] weight_q;
  reg     [  PAUSE_W-1:0] pause_q;
  reg     [    MEM_W-1:0] tr_mem_q;
  reg     [   MEM_AW-1:0] tr_addr_q;
  reg     [   WORD_W-1:0] tr_words_q;
  reg     [ NUC*UC_W-1:0] ucode_q;

  wire                    wr_en;
  wire    [          9:0] wr_word;
  wire                    cfg_wr;
  reg                     log_clr_q;

  assign wr_en   = rb_sel_i && rb_wr_i;
  assign wr_word = rb_addr_i[11:2];
  assign cfg_wr  = wr_en && !busy_o;
  // The clear is registered to keep the register-bus decode off the log's
  // entry paths; software sees it before its next transfer can read the log.
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      log_clr_q <= 1'b0;
    end else begin
      log_clr_q <= wr_en && (wr_word == REG_LOG_STAT) && rb_wdata_i[LOG_CLR];
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      ctrl_q     <= CTRL_RESET;
      mem_en_q   <= {NMEM{1'b1}};
      budget_q   <= BUDGET_RESET;
      weight_q   <= {NMEM{4'h1}};
      pause_q    <= PAUSE_RESET;
      tr_mem_q   <= {MEM_W{1'b0}};
      tr_addr_q  <= {MEM_AW{1'b0}};
      tr_words_q <= WORDS_RESET;
      ucode_q    <= MARCH_C;
    end else if (cfg_wr) begin
      case (wr_word)
        REG_CTRL: ctrl_q <= rb_wdata_i[6:0];
        REG_MEM_EN: mem_en_q <= rb_wdata_i[NMEM-1:0];
        REG_BUDGET: budget_q <= rb_wdata_i[BUD_W-1:0];
        REG_WEIGHT0:
        weight_q[0+:((NMEM>8)?32 : NMEM*WT_W)] <= rb_wdata_i[0+:((NMEM>8)?32 : NMEM*WT_W)];
        REG_WEIGHT1: begin
          if (NMEM > 8) begin
            weight_q[NMEM*WT_W-1-:((NMEM > 8) ? (NMEM - 8) * WT_W : 1)] <= rb_wdata_i[0+:((NMEM > 8) ? (NMEM - 8) * WT_W : 1)];
          end
        end
        REG_PAUSE: pause_q <= rb_wdata_i[PAUSE_W-1:0];
        REG_TR_MEM: tr_mem_q <= rb_wdata_i[MEM_W-1:0];
        REG_TR_ADDR: tr_addr_q <= rb_wdata_i[MEM_AW-1:0];
        REG_TR_WORDS: tr_words_q <= rb_wdata_i[WORD_W-1:0];
        default: begin
          for (e = 0; e < NUC; e = e + 1) begin
            if (wr_word == REG_UCODE + e[9:0]) begin
              ucode_q[e*UC_W+:UC_W] <= rb_wdata_i[UC_W-1:0];
            end
          end
        end
      endcase
    end
  end

  // RUN CONTROL
  reg  [       2:0] state_q;
  reg               run_trn_q;
  reg  [ MEM_W-1:0] run_mem_q;
  reg  [MEM_AW-1:0] run_addr_q;
  reg  [WORD_W-1:0] run_words_q;
  reg               abort_seen_q;
  reg               launched_q;
  reg               cfg_err_q;
  reg  [       7:0] cfg_item_q;
  reg               lane_start_q;
  reg  [  NMEM-1:0] fail_map_q;
  reg  [  NMEM-1:0] skip_map_q;
  reg  [MEM_AW-1:0] tr_next_q;
  reg               dirty_any_q;

  wire [  NGRP-1:0] lane_fin;
  wire [MEM_AW-1:0] lane_next    [0:NGRP-1];
  wire [  NMEM-1:0] col_dirty;
  wire [  NMEM-1:0] col_fail;
  wire              arb_skip_evt;
  wire [ MEM_W-1:0] arb_skip_mem;

  reg               check_err;
  reg  [       7:0] check_item;
  reg  [MEM_AW-1:0] next_addr;
  reg  [       7:0] fail_item;
  reg  [       7:0] skip_item;
  reg  [      22:0] result_d;

  reg               run_mem_en;

  // start-time checks
  always @(*) begin
    run_mem_en = 1'b0;
    for (i = 0; i < NMEM; i = i + 1) begin
      if (run_mem_q == i[MEM_W-1:0]) begin
        run_mem_en = mem_en_q[i];
      end
    end
    check_err  = 1'b0;
    check_item = ITEM_NONE;
    if (run_trn_q) begin
      if (HAS_TRANSP == 0) begin
        check_err = 1'b1;
      end else if ({1'b0, run_mem_q} >= NMEM[MEM_W:0]) begin
        check_err  = 1'b1;
        check_item = {4'd0, run_mem_q};
      end else if (!run_mem_en) begin
        check_err  = 1'b1;
        check_item = {4'd0, run_mem_q};
      end
    end else if (ctrl_q[CTRL_SEL]) begin
      for (e = 0; e < NUC; e = e + 1) begin
        if (e[ELEM_W-1:0] <= ctrl_q[CTRL_LEN+:ELEM_W] && ucode_q[e*UC_W+16+:2] != DIR_PAUSE &&
            (ucode_q[e*UC_W+12+:3] == 3'd0 || ucode_q[e*UC_W+12+:3] == 3'd7)) begin
          check_err = 1'b1;
        end
      end
    end
  end

  // result selection
  always @(*) begin
    fail_item = 8'd0;
    skip_item = 8'd0;
    for (i = NMEM - 1; i >= 0; i = i - 1) begin
      if (fail_map_q[i]) begin
        fail_item = i[7:0];
      end
      if (skip_map_q[i]) begin
        skip_item = i[7:0];
      end
    end
    next_addr = lane_next[0];
    for (i = 0; i < NGRP; i = i + 1) begin
      if (run_mem_q >= i[MEM_W-1:0] * MPG[MEM_W-1:0] &&
          {1'b0, run_mem_q} < {1'b0, i[MEM_W-1:0] * MPG[MEM_W-1:0]} + {1'b0, MPG[MEM_W-1:0]}) begin
        next_addr = lane_next[i];
      end
    end
    if (abort_seen_q || abort_i) begin
      result_d = {MB_ST_ABORTED, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0};
    end else if (cfg_err_q) begin
      result_d = {MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_CFG, cfg_item_q};
    end else if (|fail_map_q) begin
      result_d = {MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_FAIL, fail_item};
    end else if (|skip_map_q) begin
      result_d = {MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_BUDGET, skip_item};
    end else begin
      result_d = {MB_ST_PASS, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0};
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      state_q      <= ST_IDLE;
      busy_o       <= 1'b0;
      done_o       <= 1'b0;
      result_o     <= 23'd0;
      run_trn_q    <= 1'b0;
      run_mem_q    <= {MEM_W{1'b0}};
      run_addr_q   <= {MEM_AW{1'b0}};
      run_words_q  <= {WORD_W{1'b0}};
      abort_seen_q <= 1'b0;
      cfg_err_q    <= 1'b0;
      launched_q   <= 1'b0;
      cfg_item_q   <= 8'd0;
      lane_start_q <= 1'b0;
      fail_map_q   <= {NMEM{1'b0}};
      skip_map_q   <= {NMEM{1'b0}};
      tr_next_q    <= {MEM_AW{1'b0}};
      dirty_any_q  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      lane_start_q <= 1'b0;
      dirty_any_q <= |col_dirty;
      if (state_q != ST_IDLE) begin
        fail_map_q <= fail_map_q | col_fail;
        for (i = 0; i < NMEM; i = i + 1) begin
          if (arb_skip_evt && arb_skip_mem == i[MEM_W-1:0]) begin
            skip_map_q[i] <= 1'b1;
          end
        end
      end

      case (state_q)
        ST_IDLE: begin
          if (done_o) begin
            busy_o <= 1'b0;
          end else if (start_i) begin
            state_q      <= ST_CHECK;
            busy_o       <= 1'b1;
            run_trn_q    <= mode_i[2];
            abort_seen_q <= 1'b0;
            cfg_err_q    <= 1'b0;
            launched_q   <= 1'b0;
            fail_map_q   <= {NMEM{1'b0}};
            skip_map_q   <= {NMEM{1'b0}};
            if (mode_i[1:0] == MB_OWN_SLICE) begin
              run_mem_q   <= slice_mem_i;
              run_addr_q  <= slice_addr_i;
              run_words_q <= slice_words_i;
            end else begin
              run_mem_q   <= tr_mem_q;
              run_addr_q  <= tr_addr_q;
              run_words_q <= tr_words_q;
            end
          end
        end

        ST_CHECK: begin
          if (abort_i) begin
            state_q      <= ST_RESULT;
            abort_seen_q <= 1'b1;
          end else if (check_err) begin
            state_q    <= ST_RESULT;
            cfg_err_q  <= 1'b1;
            cfg_item_q <= check_item;
          end else begin
            state_q      <= ST_LAUNCH;
            lane_start_q <= 1'b1;
            launched_q   <= 1'b1;
          end
        end

        ST_LAUNCH: begin
          state_q <= ST_RUN;
          if (abort_i) begin
            abort_seen_q <= 1'b1;
          end
        end

        ST_RUN: begin
          if (abort_i) begin
            abort_seen_q <= 1'b1;
          end
          if (&lane_fin && !dirty_any_q && !(|col_dirty)) begin
            state_q <= ST_RESULT;
          end
        end

        ST_RESULT: begin
          state_q  <= ST_IDLE;
          done_o   <= 1'b1;
          result_o <= result_d;
          // A run stopped before the lanes started resumes at its own first word.
          if (run_trn_q) begin
            tr_next_q <= launched_q ? next_addr : run_addr_q;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign slice_next_addr_o = tr_next_q;

  // FAULT EVENTS
  wire             log_evt;
  wire [MEM_W-1:0] log_evt_mem;

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      mem_flt_evt_o   <= 1'b0;
      mem_flt_cause_o <= 1'b0;
      mem_flt_code_o  <= MB_CODE_NONE;
      mem_flt_item_o  <= 8'd0;
      cfg_flt_evt_o   <= 1'b0;
      cfg_flt_cause_o <= 1'b0;
      cfg_flt_code_o  <= MB_CODE_NONE;
      cfg_flt_item_o  <= 8'd0;
    end else begin
      mem_flt_evt_o   <= log_evt;
      mem_flt_cause_o <= log_evt;
      mem_flt_code_o  <= MB_CODE_MEM_FAIL;
      mem_flt_item_o  <= {4'd0, log_evt_mem};
      cfg_flt_evt_o   <= arb_skip_evt;
      cfg_flt_cause_o <= arb_skip_evt;
      cfg_flt_code_o  <= MB_CODE_MEM_BUDGET;
      cfg_flt_item_o  <= {4'd0, arb_skip_mem};
      if (state_q == ST_CHECK && !abort_i && check_err) begin
        cfg_flt_evt_o   <= 1'b1;
        cfg_flt_cause_o <= 1'b1;
        cfg_flt_code_o  <= MB_CODE_MEM_CFG;
        cfg_flt_item_o  <= check_item;
      end
    end
  end

  // LANES
  wire [   NUC*UC_W-1:0] ucode_run;
  wire [     ELEM_W-1:0] ucode_last;
  wire [       NGRP-1:0] lane_req;
  wire [  NGRP*LM_W-1:0] lane_req_mem;
  wire [       NGRP-1:0] lane_rel;
  wire [       NGRP-1:0] lane_grant;
  wire [       NGRP-1:0] lane_skip;
  wire [       NMEM-1:0] lane_own;
  wire [       NGRP-1:0] bus_valid;
  wire [  NGRP*LM_W-1:0] bus_mem;
  wire [       NGRP-1:0] bus_we;
  wire [NGRP*MEM_AW-1:0] bus_addr;
  wire [NGRP*MEM_DW-1:0] bus_data;
  wire [       NGRP-1:0] bus_cmp;
  wire [NGRP*ELEM_W-1:0] bus_elem;
  wire [  NGRP*OP_W-1:0] bus_op;
  wire [       NGRP-1:0] bus_trn;
  wire [       NGRP-1:0] bus_inv;
  wire [       NGRP-1:0] bus_cap;

  assign ucode_run  = ctrl_q[CTRL_SEL] ? ucode_q : MARCH_C;
  assign ucode_last = ctrl_q[CTRL_SEL] ? ctrl_q[CTRL_LEN+:ELEM_W] : MARCH_LAST;

  genvar g;
  genvar m;
  generate
    for (g = 0; g < NGRP; g = g + 1) begin : g_lane
      wire [MPG-1:0] lane_en;
      for (m = 0; m < MPG; m = m + 1) begin : g_en
        localparam integer MEM_NUM = g * MPG + m;
        localparam [MEM_W-1:0] MEM_ID = MEM_NUM[MEM_W-1:0];
        assign lane_en[m] = run_trn_q ? (run_mem_q == MEM_ID) : mem_en_q[g*MPG+m];
      end

      mb_mbist_lane #(
          .NLM    (MPG),
          .LM_W   (LM_W),
          .AW     (MEM_AW),
          .DW     (MEM_DW),
          .CW     (MEM_CW),
          .NUC    (NUC),
          .UC_W   (UC_W),
          .ELEM_W (ELEM_W),
          .OP_W   (OP_W),
          .PAUSE_W(PAUSE_W),
          .WORD_W (WORD_W)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_clk_n),
          .start_i     (lane_start_q),
          .abort_i     (abort_i),
          .trn_i       (run_trn_q),
          .mem_en_i    (lane_en),
          .tr_addr_i   (run_addr_q),
          .tr_words_i  (run_words_q),
          .ucode_i     (ucode_run),
          .ucode_last_i(ucode_last),
          .row_fast_i  (ctrl_q[CTRL_ROW]),
          .bg_i        (ctrl_q[CTRL_BG+:2]),
          .pause_i     (pause_q),
          .grant_i     (lane_grant[g]),
          .skip_i      (lane_skip[g]),
          .req_o       (lane_req[g]),
          .req_mem_o   (lane_req_mem[g*LM_W+:LM_W]),
          .rel_o       (lane_rel[g]),
          .own_o       (lane_own[g*MPG+:MPG]),
          .fin_o       (lane_fin[g]),
          .bus_valid_o (bus_valid[g]),
          .bus_mem_o   (bus_mem[g*LM_W+:LM_W]),
          .bus_we_o    (bus_we[g]),
          .bus_addr_o  (bus_addr[g*MEM_AW+:MEM_AW]),
          .bus_data_o  (bus_data[g*MEM_DW+:MEM_DW]),
          .bus_cmp_o   (bus_cmp[g]),
          .bus_elem_o  (bus_elem[g*ELEM_W+:ELEM_W]),
          .bus_op_o    (bus_op[g*OP_W+:OP_W]),
          .bus_trn_o   (bus_trn[g]),
          .bus_inv_o   (bus_inv[g]),
          .bus_cap_o   (bus_cap[g]),
          .next_addr_o (lane_next[g])
      );
    end
  endgenerate

  // POWER BUDGET
  mb_mbist_pwr #(
      .NLANE(NGRP),
      .NMEM (NMEM),
      .MEM_W(MEM_W),
      .NLM  (MPG),
      .LM_W (LM_W),
      .WT_W (WT_W),
      .BUD_W(BUD_W)
  ) u_pwr (
      .clk       (clk),
      .rst_n     (rst_clk_n),
      .req_i     (lane_req),
      .req_mem_i (lane_req_mem),
      .rel_i     (lane_rel),
      .weight_i  (weight_q),
      .budget_i  (budget_q),
      .grant_o   (lane_grant),
      .skip_o    (lane_skip),
      .skip_evt_o(arb_skip_evt),
      .skip_mem_o(arb_skip_mem)
  );

  // GROUP BUSES
  reg [       NGRP-1:0] gb_valid_q;
  reg [  NGRP*LM_W-1:0] gb_mem_q;
  reg [       NGRP-1:0] gb_we_q;
  reg [NGRP*MEM_AW-1:0] gb_addr_q;
  reg [NGRP*MEM_DW-1:0] gb_data_q;
  reg [       NGRP-1:0] gb_cmp_q;
  reg [NGRP*ELEM_W-1:0] gb_elem_q;
  reg [  NGRP*OP_W-1:0] gb_op_q;
  reg [       NGRP-1:0] gb_trn_q;
  reg [       NGRP-1:0] gb_inv_q;
  reg [       NGRP-1:0] gb_cap_q;
  reg [       NMEM-1:0] gb_own_q;

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      gb_valid_q <= {NGRP{1'b0}};
      gb_mem_q   <= {(NGRP * LM_W) {1'b0}};
      gb_we_q    <= {NGRP{1'b0}};
      gb_addr_q  <= {(NGRP * MEM_AW) {1'b0}};
      gb_data_q  <= {(NGRP * MEM_DW) {1'b0}};
      gb_cmp_q   <= {NGRP{1'b0}};
      gb_elem_q  <= {(NGRP * ELEM_W) {1'b0}};
      gb_op_q    <= {(NGRP * OP_W) {1'b0}};
      gb_trn_q   <= {NGRP{1'b0}};
      gb_inv_q   <= {NGRP{1'b0}};
      gb_cap_q   <= {NGRP{1'b0}};
      gb_own_q   <= {NMEM{1'b0}};
    end else begin
      gb_valid_q <= bus_valid;
      gb_mem_q   <= bus_mem;
      gb_we_q    <= bus_we;
      gb_addr_q  <= bus_addr;
      gb_data_q  <= bus_data;
      gb_cmp_q   <= bus_cmp;
      gb_elem_q  <= bus_elem;
      gb_op_q    <= bus_op;
      gb_trn_q   <= bus_trn;
      gb_inv_q   <= bus_inv;
      gb_cap_q   <= bus_cap;
      gb_own_q   <= lane_own;
    end
  end

  // COLLARS
  wire [       NMEM-1:0] fail_valid;
  wire [NMEM*MEM_AW-1:0] fail_addr;
  wire [NMEM*ELEM_W-1:0] fail_elem;
  wire [  NMEM*OP_W-1:0] fail_op;
  wire [NMEM*MEM_DW-1:0] fail_bits;

  generate
    for (m = 0; m < NMEM; m = m + 1) begin : g_col
      localparam integer GRP = m / MPG;
      localparam integer IDX = m % MPG;

      mb_col #(
          .AW    (MEM_AW),
          .DW    (MEM_DW),
          .ELEM_W(ELEM_W),
          .OP_W  (OP_W)
      ) u_col (
          .clk          (clk),
          .rst_clk_n    (rst_clk_n),
          .rst_ret_clk_n(rst_ret_clk_n),
          .frz          (frz),
          .fn_valid_i   (fn_valid_i[m]),
          .fn_ready_o   (fn_ready_o[m]),
          .fn_we_i      (fn_we_i[m]),
          .fn_addr_i    (fn_addr_i[m*MEM_AW+:MEM_AW]),
          .fn_wdata_i   (fn_wdata_i[m*MEM_DW+:MEM_DW]),
          .fn_wmask_i   (fn_wmask_i[m*MEM_DW+:MEM_DW]),
          .fn_rvalid_o  (fn_rvalid_o[m]),
          .fn_rdata_o   (fn_rdata_o[m*MEM_DW+:MEM_DW]),
          .ram_cs_o     (ram_cs_o[m]),
          .ram_we_o     (ram_we_o[m]),
          .ram_addr_o   (ram_addr_o[m*MEM_AW+:MEM_AW]),
          .ram_wdata_o  (ram_wdata_o[m*MEM_DW+:MEM_DW]),
          .ram_wmask_o  (ram_wmask_o[m*MEM_DW+:MEM_DW]),
          .ram_rdata_i  (ram_rdata_i[m*MEM_DW+:MEM_DW]),
          .tst_own_i    (gb_own_q[m]),
          .tst_valid_i  (gb_valid_q[GRP] && gb_mem_q[GRP*LM_W+:LM_W] == IDX[LM_W-1:0]),
          .tst_we_i     (gb_we_q[GRP]),
          .tst_addr_i   (gb_addr_q[GRP*MEM_AW+:MEM_AW]),
          .tst_data_i   (gb_data_q[GRP*MEM_DW+:MEM_DW]),
          .tst_cmp_i    (gb_cmp_q[GRP]),
          .tst_elem_i   (gb_elem_q[GRP*ELEM_W+:ELEM_W]),
          .tst_op_i     (gb_op_q[GRP*OP_W+:OP_W]),
          .tst_trn_i    (gb_trn_q[GRP]),
          .tst_inv_i    (gb_inv_q[GRP]),
          .tst_cap_i    (gb_cap_q[GRP]),
          .fail_valid_o (fail_valid[m]),
          .fail_addr_o  (fail_addr[m*MEM_AW+:MEM_AW]),
          .fail_elem_o  (fail_elem[m*ELEM_W+:ELEM_W]),
          .fail_op_o    (fail_op[m*OP_W+:OP_W]),
          .fail_bits_o  (fail_bits[m*MEM_DW+:MEM_DW]),
          .dirty_o      (col_dirty[m])
      );
    end
  endgenerate

  assign col_fail = fail_valid;

  // GROUP FAIL MUX
  reg     [       NGRP-1:0] ge_valid_q;
  reg     [ NGRP*MEM_W-1:0] ge_mem_q;
  reg     [NGRP*MEM_AW-1:0] ge_addr_q;
  reg     [NGRP*ELEM_W-1:0] ge_elem_q;
  reg     [  NGRP*OP_W-1:0] ge_op_q;
  reg     [NGRP*MEM_DW-1:0] ge_bits_q;
  reg     [       NGRP-1:0] ge_valid_d;
  reg     [ NGRP*MEM_W-1:0] ge_mem_d;
  reg     [NGRP*MEM_AW-1:0] ge_addr_d;
  reg     [NGRP*ELEM_W-1:0] ge_elem_d;
  reg     [  NGRP*OP_W-1:0] ge_op_d;
  reg     [NGRP*MEM_DW-1:0] ge_bits_d;
  integer                   k;

  // A lane holds one memory at a time, so at most one collar of a group reports per cycle.
  always @(*) begin
    ge_valid_d = {NGRP{1'b0}};
    ge_mem_d   = {(NGRP * MEM_W) {1'b0}};
    ge_addr_d  = {(NGRP * MEM_AW) {1'b0}};
    ge_elem_d  = {(NGRP * ELEM_W) {1'b0}};
    ge_op_d    = {(NGRP * OP_W) {1'b0}};
    ge_bits_d  = {(NGRP * MEM_DW) {1'b0}};
    for (k = 0; k < NMEM; k = k + 1) begin
      if (fail_valid[k]) begin
        ge_valid_d[k/MPG] = 1'b1;
        ge_mem_d[(k/MPG)*MEM_W+:MEM_W] = ge_mem_d[(k/MPG)*MEM_W+:MEM_W] | k[MEM_W-1:0];
        ge_addr_d[(k/MPG)*MEM_AW+:MEM_AW] = ge_addr_d[(k/MPG)*MEM_AW+:MEM_AW] |
            fail_addr[k*MEM_AW+:MEM_AW];
        ge_elem_d[(k/MPG)*ELEM_W+:ELEM_W] = ge_elem_d[(k/MPG)*ELEM_W+:ELEM_W] |
            fail_elem[k*ELEM_W+:ELEM_W];
        ge_op_d[(k/MPG)*OP_W+:OP_W] = ge_op_d[(k/MPG)*OP_W+:OP_W] | fail_op[k*OP_W+:OP_W];
        ge_bits_d[(k/MPG)*MEM_DW+:MEM_DW] = ge_bits_d[(k/MPG)*MEM_DW+:MEM_DW] |
            fail_bits[k*MEM_DW+:MEM_DW];
      end
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      ge_valid_q <= {NGRP{1'b0}};
      ge_mem_q   <= {(NGRP * MEM_W) {1'b0}};
      ge_addr_q  <= {(NGRP * MEM_AW) {1'b0}};
      ge_elem_q  <= {(NGRP * ELEM_W) {1'b0}};
      ge_op_q    <= {(NGRP * OP_W) {1'b0}};
      ge_bits_q  <= {(NGRP * MEM_DW) {1'b0}};
    end else begin
      ge_valid_q <= ge_valid_d;
      ge_mem_q   <= ge_mem_d;
      ge_addr_q  <= ge_addr_d;
      ge_elem_q  <= ge_elem_d;
      ge_op_q    <= ge_op_d;
      ge_bits_q  <= ge_bits_d;
    end
  end

  // FAILURE LOG
  wire             log_rd;
  wire [LOG_W-1:0] log_entry;
  wire [      4:0] log_count;
  wire [OVF_W-1:0] log_overflow;

  assign log_rd = rb_sel_i && rb_rd_i && (rb_addr_i[11:8] == REG_LOG[9:6]);

  mb_col_log #(
      .NLANE (NGRP),
      .MEM_W (MEM_W),
      .AW    (MEM_AW),
      .DW    (MEM_DW),
      .ELEM_W(ELEM_W),
      .OP_W  (OP_W),
      .OVF_W (OVF_W)
  ) u_log (
      .clk        (clk),
      .rst_n      (rst_clk_n),
      .clr_i      (log_clr_q),
      .evt_valid_i(ge_valid_q),
      .evt_mem_i  (ge_mem_q),
      .evt_addr_i (ge_addr_q),
      .evt_elem_i (ge_elem_q),
      .evt_op_i   (ge_op_q),
      .evt_bits_i (ge_bits_q),
      .rd_en_i    (log_rd),
      .rd_entry_i (rb_addr_i[7:4]),
      .rd_data_o  (log_entry),
      .count_o    (log_count),
      .overflow_o (log_overflow),
      .flt_evt_o  (log_evt),
      .flt_mem_o  (log_evt_mem)
  );

  // REGISTER READ
  reg  [      31:0] rdata_q;
  reg               log_sel_q;
  reg  [       1:0] log_word_q;
  reg  [      31:0] rdata_d;
  wire [BITS_W-1:0] log_bits;
  wire [      31:0] log_info;
  reg  [      31:0] log_word;

  assign log_bits = {{(BITS_W - MEM_DW) {1'b0}}, log_entry[MEM_DW-1:0]};
  assign log_info = {
    log_entry[LOG_W-1-:MEM_W],
    1'b0,
    log_entry[MEM_DW+OP_W+:ELEM_W],
    1'b0,
    log_entry[MEM_DW+:OP_W],
    8'd0,
    log_entry[MEM_DW+OP_W+ELEM_W+:MEM_AW]
  };
  always @(*) begin
    case (log_word_q)
      2'd0:    log_word = log_info;
      2'd1:    log_word = log_bits[31:0];
      2'd2:    log_word = log_bits[63:32];
      default: log_word = log_bits[95:64];
    endcase
  end

  always @(*) begin
    rdata_d = 32'd0;
    case (rb_addr_i[11:2])
      REG_CTRL:     rdata_d[6:0] = ctrl_q;
      REG_STATUS:   rdata_d[1:0] = {log_count[4], busy_o};
      REG_RESULT:   rdata_d[22:0] = result_o;
      REG_FAIL_MAP: begin
        rdata_d[NMEM-1:0] = fail_map_q;
        rdata_d[16+:NMEM] = skip_map_q;
      end
      REG_MEM_EN:   rdata_d[NMEM-1:0] = mem_en_q;
      REG_BUDGET:   rdata_d[BUD_W-1:0] = budget_q;
      REG_WEIGHT0:  rdata_d[((NMEM>8)?32 : NMEM*WT_W)-1:0] = weight_q[0+:((NMEM>8)?32 : NMEM*WT_W)];
      REG_WEIGHT1: begin
        if (NMEM > 8) begin
          rdata_d[((NMEM > 8) ? (NMEM - 8) * WT_W : 1)-1:0] = weight_q[NMEM*WT_W-1-:((NMEM > 8) ? (NMEM - 8) * WT_W : 1)];
        end
      end
      REG_PAUSE:    rdata_d[PAUSE_W-1:0] = pause_q;
      REG_TR_MEM:   rdata_d[MEM_W-1:0] = tr_mem_q;
      REG_TR_ADDR:  rdata_d[MEM_AW-1:0] = tr_addr_q;
      REG_TR_WORDS: rdata_d[WORD_W-1:0] = tr_words_q;
      REG_TR_NEXT:  rdata_d[MEM_AW-1:0] = tr_next_q;
      REG_LOG_STAT: rdata_d = {log_overflow, 11'd0, log_count};
      default: begin
        for (e = 0; e < NUC; e = e + 1) begin
          if (rb_addr_i[11:2] == REG_UCODE + e[9:0]) begin
            rdata_d[UC_W-1:0] = ucode_q[e*UC_W+:UC_W];
          end
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rdata_q    <= 32'd0;
      log_sel_q  <= 1'b0;
      log_word_q <= 2'd0;
    end else if (rb_sel_i && rb_rd_i) begin
      rdata_q    <= rdata_d;
      log_sel_q  <= log_rd;
      log_word_q <= rb_addr_i[3:2];
    end
  end

  // Log entries come from the bank read register through a word select.
  assign rb_rdata_o = log_sel_q ? log_word : rdata_q;
  assign rb_err_o   = 1'b0;

endmodule
