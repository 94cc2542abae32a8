// Memory self-test engine with run control, register window, lane dispatch and failure log.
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

  // CTRL FIELDS
  localparam integer CTRL_SEL = 0;
  localparam integer CTRL_LEN = 4;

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

  // CONFIGURATION
  wire    [          6:0] ctrl;
  wire    [     NMEM-1:0] mem_en;
  wire    [    BUD_W-1:0] budget;
  wire    [NMEM*WT_W-1:0] weight;
  wire    [  PAUSE_W-1:0] pause;
  wire    [    MEM_W-1:0] tr_mem;
  wire    [   MEM_AW-1:0] tr_addr;
  wire    [   WORD_W-1:0] tr_words;
  wire    [ NUC*UC_W-1:0] ucode;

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
  wire [MEM_AW-1:0] next_addr;
  wire [  NMEM-1:0] col_dirty;
  wire [  NMEM-1:0] col_fail;
  wire              arb_skip_evt;
  wire [ MEM_W-1:0] arb_skip_mem;

  reg               check_err;
  reg  [       7:0] check_item;
  reg  [       7:0] fail_item;
  reg  [       7:0] skip_item;
  reg  [      22:0] result_d;

  reg               run_mem_en;

  // start-time checks
  always @(*) begin
    run_mem_en = 1'b0;
    for (i = 0; i < NMEM; i = i + 1) begin
      if (run_mem_q == i[MEM_W-1:0]) begin
        run_mem_en = mem_en[i];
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
    end else if (ctrl[CTRL_SEL]) begin
      for (e = 0; e < NUC; e = e + 1) begin
        if (e[ELEM_W-1:0] <= ctrl[CTRL_LEN+:ELEM_W] && ucode[e*UC_W+16+:2] != DIR_PAUSE &&
            (ucode[e*UC_W+12+:3] == 3'd0 || ucode[e*UC_W+12+:3] == 3'd7)) begin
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
              run_mem_q   <= tr_mem;
              run_addr_q  <= tr_addr;
              run_words_q <= tr_words;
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

  // REGISTER WINDOW
  wire             log_clr;
  wire             log_rd;
  wire [LOG_W-1:0] log_entry;
  wire [      4:0] log_count;
  wire [OVF_W-1:0] log_overflow;

  mb_mbist_regs #(
      .NMEM   (NMEM),
      .MEM_AW (MEM_AW),
      .MEM_DW (MEM_DW),
      .MEM_W  (MEM_W),
      .NUC    (NUC),
      .UC_W   (UC_W),
      .ELEM_W (ELEM_W),
      .OP_W   (OP_W),
      .PAUSE_W(PAUSE_W),
      .WORD_W (WORD_W),
      .WT_W   (WT_W),
      .BUD_W  (BUD_W),
      .OVF_W  (OVF_W),
      .LOG_W  (LOG_W)
  ) u_regs (
      .clk           (clk),
      .rst_clk_n     (rst_clk_n),
      .rb_sel_i      (rb_sel_i),
      .rb_addr_i     (rb_addr_i),
      .rb_wdata_i    (rb_wdata_i),
      .rb_wr_i       (rb_wr_i),
      .rb_rd_i       (rb_rd_i),
      .rb_rdata_o    (rb_rdata_o),
      .rb_err_o      (rb_err_o),
      .busy_i        (busy_o),
      .result_i      (result_o),
      .fail_map_i    (fail_map_q),
      .skip_map_i    (skip_map_q),
      .tr_next_i     (tr_next_q),
      .ctrl_o        (ctrl),
      .mem_en_o      (mem_en),
      .budget_o      (budget),
      .weight_o      (weight),
      .pause_o       (pause),
      .tr_mem_o      (tr_mem),
      .tr_addr_o     (tr_addr),
      .tr_words_o    (tr_words),
      .ucode_o       (ucode),
      .log_clr_o     (log_clr),
      .log_rd_o      (log_rd),
      .log_entry_i   (log_entry),
      .log_count_i   (log_count),
      .log_overflow_i(log_overflow)
  );

  // LANE DISPATCH
  wire [       NGRP-1:0] ge_valid;
  wire [ NGRP*MEM_W-1:0] ge_mem;
  wire [NGRP*MEM_AW-1:0] ge_addr;
  wire [NGRP*ELEM_W-1:0] ge_elem;
  wire [  NGRP*OP_W-1:0] ge_op;
  wire [NGRP*MEM_DW-1:0] ge_bits;

  mb_mbist_dispatch #(
      .NMEM   (NMEM),
      .NGRP   (NGRP),
      .MEM_AW (MEM_AW),
      .MEM_DW (MEM_DW),
      .MEM_CW (MEM_CW),
      .MEM_W  (MEM_W),
      .NUC    (NUC),
      .UC_W   (UC_W),
      .ELEM_W (ELEM_W),
      .OP_W   (OP_W),
      .PAUSE_W(PAUSE_W),
      .WORD_W (WORD_W),
      .WT_W   (WT_W),
      .BUD_W  (BUD_W)
  ) u_dispatch (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .rst_ret_clk_n(rst_ret_clk_n),
      .frz          (frz),
      .start_i      (lane_start_q),
      .abort_i      (abort_i),
      .trn_i        (run_trn_q),
      .run_mem_i    (run_mem_q),
      .run_addr_i   (run_addr_q),
      .run_words_i  (run_words_q),
      .fin_o        (lane_fin),
      .next_addr_o  (next_addr),
      .dirty_o      (col_dirty),
      .fail_o       (col_fail),
      .skip_evt_o   (arb_skip_evt),
      .skip_mem_o   (arb_skip_mem),
      .ctrl_i       (ctrl),
      .mem_en_i     (mem_en),
      .budget_i     (budget),
      .weight_i     (weight),
      .pause_i      (pause),
      .ucode_i      (ucode),
      .evt_valid_o  (ge_valid),
      .evt_mem_o    (ge_mem),
      .evt_addr_o   (ge_addr),
      .evt_elem_o   (ge_elem),
      .evt_op_o     (ge_op),
      .evt_bits_o   (ge_bits),
      .fn_valid_i   (fn_valid_i),
      .fn_ready_o   (fn_ready_o),
      .fn_we_i      (fn_we_i),
      .fn_addr_i    (fn_addr_i),
      .fn_wdata_i   (fn_wdata_i),
      .fn_wmask_i   (fn_wmask_i),
      .fn_rvalid_o  (fn_rvalid_o),
      .fn_rdata_o   (fn_rdata_o),
      .ram_cs_o     (ram_cs_o),
      .ram_we_o     (ram_we_o),
      .ram_addr_o   (ram_addr_o),
      .ram_wdata_o  (ram_wdata_o),
      .ram_wmask_o  (ram_wmask_o),
      .ram_rdata_i  (ram_rdata_i)
  );

  // FAILURE LOG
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
      .clr_i      (log_clr),
      .evt_valid_i(ge_valid),
      .evt_mem_i  (ge_mem),
      .evt_addr_i (ge_addr),
      .evt_elem_i (ge_elem),
      .evt_op_i   (ge_op),
      .evt_bits_i (ge_bits),
      .rd_en_i    (log_rd),
      .rd_entry_i (rb_addr_i[7:4]),
      .rd_data_o  (log_entry),
      .count_o    (log_count),
      .overflow_o (log_overflow),
      .flt_evt_o  (log_evt),
      .flt_mem_o  (log_evt_mem)
  );

endmodule
