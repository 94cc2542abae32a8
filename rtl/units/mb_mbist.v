// Memory self-test engine with run control, register window, lane dispatch, failure log and repair.
`include "mb_widths.vh"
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
    input  wire                   rep_rb_sel_i,
    output wire [           31:0] rep_rb_rdata_o,
    output wire                   rep_rb_err_o,
    // engine handshake
    input  wire                   start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Mode bits [7:4] are reserved for this engine.
    input  wire [ `MB_MODE_W-1:0] mode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   abort_i,
    output reg                    busy_o,
    output reg                    done_o,
    output reg  [  `MB_RES_W-1:0] result_o,
    // transparent slice
    input  wire [            3:0] slice_mem_i,
    input  wire [           12:0] slice_words_i,
    input  wire [     MEM_AW-1:0] slice_addr_i,
    output wire [     MEM_AW-1:0] slice_next_addr_o,
    // fault events
    output reg                    mem_flt_evt_o,
    output reg                    mem_flt_cause_o,
    output reg  [ `MB_CODE_W-1:0] mem_flt_code_o,
    output reg  [ `MB_ITEM_W-1:0] mem_flt_item_o,
    output reg                    cfg_flt_evt_o,
    output reg                    cfg_flt_cause_o,
    output reg  [ `MB_CODE_W-1:0] cfg_flt_code_o,
    output reg  [ `MB_ITEM_W-1:0] cfg_flt_item_o,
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
    input  wire [NMEM*MEM_DW-1:0] ram_rdata_i,
    // repair chain
    output wire                   rep_shift_o,
    output wire                   rep_sdo_o,
    input  wire                   rep_sdi_i,
    output wire                   rep_upd_o,
    output wire                   rep_irq_o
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
  localparam integer REP_W = `MB_REP_WORD_W;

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
  localparam [2:0] ST_FLOW = 3'd5;

  // MODE BITS
  localparam integer MODE_TRN = 2;
  localparam integer MODE_LOAD = 3;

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
  reg               run_rep_q;  // repair flow
  reg               run_load_q;  // repair load only
  reg               flow_start_q;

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
  reg  [       7:0] bad_item;
  reg               bad_spare;
  reg  [      22:0] result_d;

  // REPAIR FLOW LINKS
  wire              rep_en;
  wire              flow_done;
  wire              flow_busy;
  wire              flow_lane_start;
  wire [  NMEM-1:0] flow_mask;
  wire              flow_ana_en;
  wire [4*NMEM-1:0] flow_avail;
  wire [  NMEM-1:0] flow_hold;
  wire              upd_hold;
  wire              flow_chain;
  wire [ MEM_W-1:0] flow_chain_mem;
  wire [  NMEM-1:0] flow_unrep;
  wire [  NMEM-1:0] flow_spare;
  wire [       4:0] flow_count;
  wire              flow_flt_req;
  wire [       7:0] flow_flt_code;
  wire [       7:0] flow_flt_item;
  wire [  NMEM-1:0] fail_map_view;

  wire              rep_run = run_rep_q || run_load_q;

  // A slice is always transparent and never loads the chain.
  wire              start_load = mode_i[MODE_LOAD] && (mode_i[1:0] != MB_OWN_SLICE);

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

  // The start check ends a run in ST_CHECK unless an abort comes first. A repair
  // load runs no microcode and is never refused.
  wire check_fail = (state_q == ST_CHECK) && !abort_i && check_err && !run_load_q;

  // An abort from the cycle after start to the cycle before done aborts the run.
  wire run_aborted = abort_seen_q || abort_i;

  // A repair flow that ran to its end, was not aborted, met no chain fault and
  // left a memory repaired sets STATUS.REPAIRED as its result is taken.
  wire rep_repaired = (state_q == ST_RESULT) && run_rep_q && !cfg_err_q && !run_aborted &&
      !flow_chain && (flow_count != 5'd0);

  // result selection
  always @(*) begin
    fail_item = 8'd0;
    skip_item = 8'd0;
    bad_item  = 8'd0;
    bad_spare = 1'b0;
    for (i = NMEM - 1; i >= 0; i = i - 1) begin
      if (fail_map_q[i]) begin
        fail_item = i[7:0];
      end
      if (skip_map_q[i]) begin
        skip_item = i[7:0];
      end
      if (flow_unrep[i] || flow_spare[i]) begin
        bad_item  = i[7:0];
        bad_spare = flow_spare[i];
      end
    end
    if (run_aborted) begin
      result_d = {MB_ST_ABORTED, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0};
    end else if (cfg_err_q) begin
      result_d = {MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_CFG, cfg_item_q};
    end else if (rep_run && flow_chain) begin
      result_d = {MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_CHAIN, 4'd0, flow_chain_mem};
    end else if (rep_run && (|(flow_unrep | flow_spare))) begin
      result_d = {
        MB_ST_FAIL, MB_UNIT_MBIST, bad_spare ? MB_CODE_MEM_SPARE : MB_CODE_MEM_UNREP, bad_item
      };
    end else if (!rep_run && (|fail_map_q)) begin
      result_d = {MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_FAIL, fail_item};
    end else if (|skip_map_q) begin
      result_d = {MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_BUDGET, skip_item};
    end else if (rep_run && flow_count != 5'd0) begin
      result_d = {MB_ST_PASS, MB_UNIT_MBIST, MB_CODE_MEM_REPAIRED, 3'd0, flow_count};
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
      run_rep_q    <= 1'b0;
      run_load_q   <= 1'b0;
      flow_start_q <= 1'b0;
    end else begin
      done_o <= 1'b0;
      lane_start_q <= 1'b0;
      flow_start_q <= 1'b0;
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
            run_load_q   <= start_load;
            run_trn_q    <= mode_i[MODE_TRN] && !start_load;
            run_rep_q    <= rep_en && !mode_i[MODE_TRN] && !start_load;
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
          end else if (check_fail) begin
            state_q    <= ST_RESULT;
            cfg_err_q  <= 1'b1;
            cfg_item_q <= check_item;
          end else if (rep_run) begin
            state_q      <= ST_FLOW;
            flow_start_q <= 1'b1;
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

        ST_FLOW: begin
          if (abort_i) begin
            abort_seen_q <= 1'b1;
          end
          if (flow_done) begin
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
      mem_flt_evt_o   <= log_evt || flow_flt_req;
      mem_flt_cause_o <= log_evt || flow_flt_req;
      mem_flt_code_o  <= MB_CODE_MEM_FAIL;
      mem_flt_item_o  <= {4'd0, log_evt_mem};
      if (flow_flt_req && !log_evt) begin
        mem_flt_code_o <= flow_flt_code;
        mem_flt_item_o <= flow_flt_item;
      end
      cfg_flt_evt_o   <= arb_skip_evt;
      cfg_flt_cause_o <= arb_skip_evt;
      cfg_flt_code_o  <= MB_CODE_MEM_BUDGET;
      cfg_flt_item_o  <= {4'd0, arb_skip_mem};
      if (check_fail) begin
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
      .fail_map_i    (fail_map_view),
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
  wire [       NGRP-1:0] res_valid;
  wire [     2*NGRP-1:0] res_state;
  wire [ NGRP*REP_W-1:0] res_word;
  wire [ NGRP*MEM_W-1:0] res_mem;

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
      .start_i      (lane_start_q || flow_lane_start),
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
      .mem_en_i     (run_rep_q ? flow_mask : mem_en),
      .budget_i     (budget),
      .weight_i     (weight),
      .pause_i      (pause),
      .ucode_i      (ucode),
      .hold_i       (flow_hold),
      .ana_en_i     (flow_ana_en),
      .avail_i      (flow_avail),
      .res_valid_o  (res_valid),
      .res_state_o  (res_state),
      .res_word_o   (res_word),
      .res_mem_o    (res_mem),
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
      .quiet_i    (run_rep_q),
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

  // REPAIR FLOW
  assign fail_map_view = run_load_q ? {NMEM{1'b0}} : run_rep_q ? (flow_unrep | flow_spare) :
      fail_map_q;

  wire                  sol_wr;
  wire [     MEM_W-1:0] sol_mem;
  wire [           1:0] sol_state;
  wire [     REP_W-1:0] sol_word;
  wire [    2*NMEM-1:0] sol_state_file;
  wire [NMEM*REP_W-1:0] sol_word_file;
  wire                  load;
  wire                  load_abort;
  wire                  load_busy;
  wire                  load_done;
  wire                  load_ok;
  wire                  load_fault;
  wire [     MEM_W-1:0] load_mem;

  mb_mbist_flow #(
      .NMEM  (NMEM),
      .NGRP  (NGRP),
      .MEM_AW(MEM_AW),
      .MEM_DW(MEM_DW),
      .MEM_CW(MEM_CW),
      .MEM_W (MEM_W)
  ) u_flow (
      .clk         (clk),
      .rst_n       (rst_clk_n),
      .start_i     (flow_start_q),
      .load_only_i (run_load_q),
      .abort_i     (abort_i),
      .mem_en_i    (mem_en),
      .done_o      (flow_done),
      .busy_o      (flow_busy),
      .lane_start_o(flow_lane_start),
      .pass_mask_o (flow_mask),
      .ana_en_o    (flow_ana_en),
      .avail_o     (flow_avail),
      .lane_fin_i  (lane_fin),
      .evt_valid_i (ge_valid),
      .evt_mem_i   (ge_mem),
      .evt_addr_i  (ge_addr),
      .evt_bits_i  (ge_bits),
      .res_valid_i (res_valid),
      .res_state_i (res_state),
      .res_word_i  (res_word),
      .res_mem_i   (res_mem),
      .sol_wr_o    (sol_wr),
      .sol_mem_o   (sol_mem),
      .sol_state_o (sol_state),
      .sol_word_o  (sol_word),
      .sol_word_i  (sol_word_file),
      .load_o      (load),
      .load_abort_o(load_abort),
      .hold_o      (flow_hold),
      .upd_hold_i  (upd_hold),
      .load_busy_i (load_busy),
      .load_done_i (load_done),
      .load_fault_i(load_fault),
      .load_mem_i  (load_mem),
      .chain_o     (flow_chain),
      .chain_mem_o (flow_chain_mem),
      .unrep_map_o (flow_unrep),
      .spare_map_o (flow_spare),
      .count_o     (flow_count),
      .evt_ready_i (!log_evt),
      .flt_req_o   (flow_flt_req),
      .flt_code_o  (flow_flt_code),
      .flt_item_o  (flow_flt_item)
  );

  // SOLUTION FILE AND LOADER
  mb_mbist_rep #(
      .NMEM(NMEM)
  ) u_rep (
      .clk            (clk),
      .rst_clk_n      (rst_clk_n),
      .rst_ret_clk_n  (rst_ret_clk_n),
      .frz            (frz),
      .rb_sel_i       (rep_rb_sel_i),
      .rb_addr_i      (rb_addr_i),
      .rb_wdata_i     (rb_wdata_i),
      .rb_wr_i        (rb_wr_i),
      .rb_rd_i        (rb_rd_i),
      .rb_rdata_o     (rep_rb_rdata_o),
      .rb_err_o       (rep_rb_err_o),
      .en_o           (rep_en),
      .flow_busy_i    (flow_busy),
      .flow_repaired_i(rep_repaired),
      .sol_wr_i       (sol_wr),
      .sol_mem_i      (sol_mem),
      .sol_state_i    (sol_state),
      .sol_word_i     (sol_word),
      .sol_state_o    (sol_state_file),
      .sol_word_o     (sol_word_file),
      .load_i         (load),
      .load_abort_i   (load_abort),
      .load_busy_o    (load_busy),
      .load_done_o    (load_done),
      .load_ok_o      (load_ok),
      .load_fault_o   (load_fault),
      .load_mem_o     (load_mem),
      .rep_shift_o    (rep_shift_o),
      .rep_sdo_o      (rep_sdo_o),
      .rep_sdi_i      (rep_sdi_i),
      .rep_upd_o      (rep_upd_o),
      .upd_hold_o     (upd_hold),
      .irq_o          (rep_irq_o)
  );

  // The flow keeps its own record of the entries it wrote, and only a chain fault
  // matters at the end of a load.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rep = ^{sol_state_file, load_ok};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
