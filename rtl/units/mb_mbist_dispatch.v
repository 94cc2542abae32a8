// Lane dispatch of the memory-test engine: lanes, power budget, group buses, collars and fail mux.
`include "mb_widths.vh"
module mb_mbist_dispatch #(
    parameter integer NMEM = 16,
    parameter integer NGRP = 4,
    parameter integer MEM_AW = 12,
    parameter integer MEM_DW = 64,
    parameter integer MEM_CW = 3,
    parameter integer MEM_W = 4,
    parameter integer NUC = 8,
    parameter integer UC_W = 18,
    parameter integer ELEM_W = 3,
    parameter integer OP_W = 3,
    parameter integer PAUSE_W = 24,
    parameter integer WORD_W = 13,
    parameter integer WT_W = 4,
    parameter integer BUD_W = 8
) (
    input  wire                   clk,
    input  wire                   rst_clk_n,
    input  wire                   rst_ret_clk_n,
    input  wire                   frz,
    // run
    input  wire                   start_i,
    input  wire                   abort_i,
    input  wire                   trn_i,
    input  wire [      MEM_W-1:0] run_mem_i,
    input  wire [     MEM_AW-1:0] run_addr_i,
    input  wire [     WORD_W-1:0] run_words_i,
    output wire [       NGRP-1:0] fin_o,
    output reg  [     MEM_AW-1:0] next_addr_o,
    output wire [       NMEM-1:0] dirty_o,
    output wire [       NMEM-1:0] fail_o,
    output wire                   skip_evt_o,
    output wire [      MEM_W-1:0] skip_mem_o,
    // configuration
    input  wire [            6:0] ctrl_i,
    input  wire [       NMEM-1:0] mem_en_i,
    input  wire [      BUD_W-1:0] budget_i,
    input  wire [  NMEM*WT_W-1:0] weight_i,
    input  wire [    PAUSE_W-1:0] pause_i,
    input  wire [   NUC*UC_W-1:0] ucode_i,
    // repair
    input  wire [       NMEM-1:0] hold_i,
    input  wire                   ana_en_i,
    input  wire [     4*NMEM-1:0] avail_i,
    output wire [       NGRP-1:0] res_valid_o,
    output wire [     2*NGRP-1:0] res_state_o,
    output wire [NGRP*`MB_REP_WORD_W-1:0] res_word_o,
    output wire [ NGRP*MEM_W-1:0] res_mem_o,
    // group fail events
    output wire [       NGRP-1:0] evt_valid_o,
    output wire [ NGRP*MEM_W-1:0] evt_mem_o,
    output wire [NGRP*MEM_AW-1:0] evt_addr_o,
    output wire [NGRP*ELEM_W-1:0] evt_elem_o,
    output wire [  NGRP*OP_W-1:0] evt_op_o,
    output wire [NGRP*MEM_DW-1:0] evt_bits_o,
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

  localparam integer MPG = NMEM / NGRP;
  localparam integer LM_W = (MPG > 1) ? $clog2(MPG) : 1;

  // CTRL FIELDS
  localparam integer CTRL_SEL = 0;
  localparam integer CTRL_ROW = 1;
  localparam integer CTRL_BG = 2;
  localparam integer CTRL_LEN = 4;

  localparam [ELEM_W-1:0] MARCH_LAST = 3'd5;
  localparam [NUC*UC_W-1:0] MARCH_C = {
    18'h00000, 18'h00000, 18'h21000, 18'h12009, 18'h1200C, 18'h02009, 18'h0200C, 18'h21002
  };

  integer i;

  // LANES
  wire [       NGRP-1:0] lane_fin;
  wire [     MEM_AW-1:0] lane_next    [0:NGRP-1];
  wire [       NMEM-1:0] col_dirty;
  wire                   arb_skip_evt;
  wire [      MEM_W-1:0] arb_skip_mem;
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

  assign ucode_run  = ctrl_i[CTRL_SEL] ? ucode_i : MARCH_C;
  assign ucode_last = ctrl_i[CTRL_SEL] ? ctrl_i[CTRL_LEN+:ELEM_W] : MARCH_LAST;

  genvar g;
  genvar m;
  generate
    for (g = 0; g < NGRP; g = g + 1) begin : g_lane
      wire [MPG-1:0] lane_en;
      for (m = 0; m < MPG; m = m + 1) begin : g_en
        localparam integer MEM_NUM = g * MPG + m;
        localparam [MEM_W-1:0] MEM_ID = MEM_NUM[MEM_W-1:0];
        assign lane_en[m] = trn_i ? (run_mem_i == MEM_ID) : mem_en_i[g*MPG+m];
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
          .start_i     (start_i),
          .abort_i     (abort_i),
          .trn_i       (trn_i),
          .mem_en_i    (lane_en),
          .tr_addr_i   (run_addr_i),
          .tr_words_i  (run_words_i),
          .ucode_i     (ucode_run),
          .ucode_last_i(ucode_last),
          .row_fast_i  (ctrl_i[CTRL_ROW]),
          .bg_i        (ctrl_i[CTRL_BG+:2]),
          .pause_i     (pause_i),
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
      .weight_i  (weight_i),
      .budget_i  (budget_i),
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
          .hold_i       (hold_i[m]),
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

  // GROUP FAIL MUX
  // A group event is {bits, op, elem, addr, mem, valid}.
  localparam integer GE_W = MEM_DW + OP_W + ELEM_W + MEM_AW + MEM_W + 1;

  reg     [NGRP*GE_W-1:0] ge_d;
  reg     [NGRP*GE_W-1:0] ge_q;
  integer                 k;

  // A lane holds one memory at a time, so at most one collar of a group reports per cycle.
  always @(*) begin
    ge_d = {(NGRP * GE_W) {1'b0}};
    for (k = 0; k < NMEM; k = k + 1) begin
      if (fail_valid[k]) begin
        ge_d[(k/MPG)*GE_W+:GE_W] = ge_d[(k/MPG)*GE_W+:GE_W] | {fail_bits[k*MEM_DW+:MEM_DW],
            fail_op[k*OP_W+:OP_W], fail_elem[k*ELEM_W+:ELEM_W], fail_addr[k*MEM_AW+:MEM_AW],
            k[MEM_W-1:0], 1'b1};
      end
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      ge_q <= {(NGRP * GE_W) {1'b0}};
    end else begin
      ge_q <= ge_d;
    end
  end

  generate
    for (g = 0; g < NGRP; g = g + 1) begin : g_evt
      assign {evt_bits_o[g*MEM_DW+:MEM_DW], evt_op_o[g*OP_W+:OP_W], evt_elem_o[g*ELEM_W+:ELEM_W],
              evt_addr_o[g*MEM_AW+:MEM_AW], evt_mem_o[g*MEM_W+:MEM_W], evt_valid_o[g]} =
          ge_q[g*GE_W+:GE_W];
    end
  endgenerate

  // REPAIR ANALYSIS
  // The lane's release comes 15 cycles after its last operation and 9 cycles after
  // the last group event of the memory, so it also ends the analysis.
  localparam integer REP_W = `MB_REP_WORD_W;

  reg [    4*NGRP-1:0] avail_q;
  reg [NGRP*MEM_W-1:0] end_mem_q;

  generate
    for (g = 0; g < NGRP; g = g + 1) begin : g_ana
      localparam integer BASE = g * MPG;
      localparam [MEM_W-1:0] BASE_ID = BASE[MEM_W-1:0];

      wire [MEM_W-1:0] lane_mem;
      wire [4*MPG-1:0] lane_avail;
      wire [      2:0] res_count;

      assign lane_mem   = BASE_ID + {{(MEM_W - LM_W) {1'b0}}, lane_req_mem[g*LM_W+:LM_W]};
      assign lane_avail = avail_i[BASE*4+:4*MPG];

      always @(posedge clk or negedge rst_clk_n) begin
        if (!rst_clk_n) begin
          avail_q[g*4+:4]           <= 4'hF;
          end_mem_q[g*MEM_W+:MEM_W] <= {MEM_W{1'b0}};
        end else begin
          avail_q[g*4+:4] <= lane_avail[lane_req_mem[g*LM_W+:LM_W]*4+:4];
          if (lane_rel[g]) begin
            end_mem_q[g*MEM_W+:MEM_W] <= lane_mem;
          end
        end
      end

      mb_mbist_bira #(
          .AW(MEM_AW),
          .DW(MEM_DW),
          .CW(MEM_CW)
      ) u_bira (
          .clk        (clk),
          .rst_n      (rst_clk_n),
          .clr_i      (start_i),
          .en_i       (ana_en_i),
          .avail_i    (avail_q[g*4+:4]),
          .evt_valid_i(ge_q[g*GE_W]),
          .evt_addr_i (ge_q[g*GE_W+1+MEM_W+:MEM_AW]),
          .evt_bits_i (ge_q[g*GE_W+GE_W-MEM_DW+:MEM_DW]),
          .end_i      (lane_rel[g]),
          .res_valid_o(res_valid_o[g]),
          .res_state_o(res_state_o[g*2+:2]),
          .res_word_o (res_word_o[g*REP_W+:REP_W]),
          .res_count_o(res_count)
      );

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_count = ^res_count;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign res_mem_o  = end_mem_q;

  assign fin_o      = lane_fin;
  assign dirty_o    = col_dirty;
  assign fail_o     = fail_valid;
  assign skip_evt_o = arb_skip_evt;
  assign skip_mem_o = arb_skip_mem;

  // NEXT TRANSPARENT WORD
  // The lane of the group that holds the transparent memory gives the resume address.
  always @(*) begin
    next_addr_o = lane_next[0];
    for (i = 0; i < NGRP; i = i + 1) begin
      if (run_mem_i >= i[MEM_W-1:0] * MPG[MEM_W-1:0] &&
          {1'b0, run_mem_i} < {1'b0, i[MEM_W-1:0] * MPG[MEM_W-1:0]} + {1'b0, MPG[MEM_W-1:0]}) begin
        next_addr_o = lane_next[i];
      end
    end
  end

endmodule
