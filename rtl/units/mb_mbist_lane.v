// March lane of one memory group: memory walk, address generator, sequencer and data pipeline.
module mb_mbist_lane #(
    parameter integer NLM = 4,
    parameter integer LM_W = 2,
    parameter integer AW = 12,
    parameter integer DW = 64,
    parameter integer CW = 3,
    parameter integer NUC = 8,
    parameter integer UC_W = 18,
    parameter integer ELEM_W = 3,
    parameter integer OP_W = 3,
    parameter integer PAUSE_W = 24,
    parameter integer WORD_W = 13,
    parameter integer DRAIN = 14
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                start_i,
    input  wire                abort_i,
    input  wire                trn_i,
    input  wire [     NLM-1:0] mem_en_i,
    input  wire [      AW-1:0] tr_addr_i,
    input  wire [  WORD_W-1:0] tr_words_i,
    input  wire [NUC*UC_W-1:0] ucode_i,
    input  wire [  ELEM_W-1:0] ucode_last_i,
    input  wire                row_fast_i,
    input  wire [         1:0] bg_i,
    input  wire [ PAUSE_W-1:0] pause_i,
    input  wire                grant_i,
    input  wire                skip_i,
    output wire                req_o,
    output wire [    LM_W-1:0] req_mem_o,
    output reg                 rel_o,
    output reg  [     NLM-1:0] own_o,
    output wire                fin_o,
    output reg                 bus_valid_o,
    output reg  [    LM_W-1:0] bus_mem_o,
    output reg                 bus_we_o,
    output reg  [      AW-1:0] bus_addr_o,
    output reg  [      DW-1:0] bus_data_o,
    output reg                 bus_cmp_o,
    output reg  [  ELEM_W-1:0] bus_elem_o,
    output reg  [    OP_W-1:0] bus_op_o,
    output reg                 bus_trn_o,
    output reg                 bus_inv_o,
    output reg                 bus_cap_o,
    output wire [      AW-1:0] next_addr_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STATES
  localparam [2:0] ST_FIN = 3'd0;
  localparam [2:0] ST_SCAN = 3'd1;
  localparam [2:0] ST_REQ = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;

  // MICROCODE FIELDS
  localparam integer UC_OPS = 0;
  localparam integer UC_CNT = 12;
  localparam integer UC_DIR = 16;
  localparam [1:0] DIR_DOWN = 2'd1;
  localparam [1:0] DIR_PAUSE = 2'd3;

  // BACKGROUNDS
  localparam [1:0] BG_SOLID = 2'd0;
  localparam [1:0] BG_CHECKER = 2'd1;
  localparam [1:0] BG_ROW = 2'd2;

  // TRANSPARENT SLOTS
  localparam integer SLOT_W = 3;
  localparam [SLOT_W-1:0] SLOT_READ = 3'd0;
  localparam [SLOT_W-1:0] SLOT_WINV = 3'd3;
  localparam [SLOT_W-1:0] SLOT_RINV = 3'd4;
  localparam [SLOT_W-1:0] SLOT_WORIG = 3'd5;
  localparam [SLOT_W-1:0] SLOT_LAST = 3'd6;

  localparam integer DRAIN_W = 5;
  localparam [AW-1:0] ADDR_MAX = {AW{1'b1}};
  localparam [DW-1:0] PAT_ODD = {(DW / 2) {2'b01}};

  reg     [        2:0] state_q;
  reg     [   LM_W-1:0] mem_q;
  reg     [    NLM-1:0] pend_q;
  reg     [ ELEM_W-1:0] elem_q;
  reg     [   OP_W-1:0] op_q;
  reg     [     AW-1:0] addr_q;
  reg     [PAUSE_W-1:0] pause_q;
  reg     [ SLOT_W-1:0] slot_q;
  reg     [ WORD_W-1:0] words_q;
  reg     [DRAIN_W-1:0] drain_q;
  reg                   trn_q;

  wire    [       11:0] elem_ops;
  wire    [        2:0] elem_cnt;
  wire    [        1:0] elem_dir;
  wire    [        1:0] next_dir;
  wire    [ ELEM_W-1:0] elem_next;
  wire                  elem_pause;
  wire                  last_op;
  wire                  last_addr;
  wire                  elem_end;
  wire                  run_end;
  wire                  word_end;
  wire    [   LM_W-1:0] first_mem;
  wire                  any_pend;
  wire    [       15:0] ops_pad;
  wire    [        1:0] op_code;
  wire    [        7:0] slot_code;

  reg                   issue;
  reg                   issue_we;
  reg                   issue_inv;
  reg                   issue_cmp;
  reg                   issue_cap;
  reg     [   OP_W-1:0] issue_op;

  integer               i;

  // Transparent slot operations, {issue, we, inv, cmp, cap, op}
  function [7:0] slot_issue;
    input [SLOT_W-1:0] slot;
    begin
      case (slot)
        SLOT_READ:  slot_issue = {5'b1_0001, 3'd0};
        SLOT_WINV:  slot_issue = {5'b1_1100, 3'd1};
        SLOT_RINV:  slot_issue = {5'b1_0110, 3'd2};
        SLOT_WORIG: slot_issue = {5'b1_1000, 3'd3};
        SLOT_LAST:  slot_issue = {5'b1_0010, 3'd4};
        default:    slot_issue = 8'd0;
      endcase
    end
  endfunction

  // ELEMENT DECODE
  assign elem_next = elem_q + 1'b1;
  assign elem_ops = ucode_i[elem_q*UC_W+UC_OPS+:12];
  assign elem_cnt = ucode_i[elem_q*UC_W+UC_CNT+:3];
  assign elem_dir = ucode_i[elem_q*UC_W+UC_DIR+:2];
  assign next_dir = ucode_i[elem_next*UC_W+UC_DIR+:2];
  assign elem_pause = (elem_dir == DIR_PAUSE);
  assign ops_pad = {4'd0, elem_ops};
  assign op_code = ops_pad[{op_q, 1'b0}+:2];

  assign last_op = (op_q == elem_cnt - 1'b1);
  assign last_addr = (elem_dir == DIR_DOWN) ? (addr_q == {AW{1'b0}}) : (addr_q == ADDR_MAX);
  assign elem_end   = elem_pause ? (pause_q <= {{(PAUSE_W - 1) {1'b0}}, 1'b1}) : (last_op && last_addr);
  assign run_end = elem_end && (elem_q == ucode_last_i);
  assign word_end = (words_q == tr_words_i - 1'b1);

  // NEXT MEMORY
  reg [LM_W-1:0] first_idx;
  reg            first_any;
  always @(*) begin
    first_idx = {LM_W{1'b0}};
    first_any = 1'b0;
    for (i = NLM - 1; i >= 0; i = i - 1) begin
      if (pend_q[i]) begin
        first_idx = i[LM_W-1:0];
        first_any = 1'b1;
      end
    end
  end
  assign first_mem = first_idx;
  assign any_pend  = first_any;

  assign req_o     = (state_q == ST_REQ) && !abort_i;
  assign req_mem_o = mem_q;
  assign fin_o     = (state_q == ST_FIN);

  // OPERATION ISSUE
  assign slot_code = slot_issue(slot_q);

  always @(*) begin
    issue     = 1'b0;
    issue_we  = 1'b0;
    issue_inv = 1'b0;
    issue_cmp = 1'b0;
    issue_cap = 1'b0;
    issue_op  = op_q;
    if (state_q == ST_RUN && !abort_i) begin
      if (trn_q) begin
        {issue, issue_we, issue_inv, issue_cmp, issue_cap} = slot_code[7:3];
        if (issue) begin
          issue_op = slot_code[2:0];
        end
      end else if (!elem_pause) begin
        issue     = 1'b1;
        issue_we  = op_code[1];
        issue_inv = op_code[0];
        issue_cmp = !op_code[1];
      end
    end
  end

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_FIN;
      mem_q   <= {LM_W{1'b0}};
      pend_q  <= {NLM{1'b0}};
      elem_q  <= {ELEM_W{1'b0}};
      op_q    <= {OP_W{1'b0}};
      addr_q  <= {AW{1'b0}};
      pause_q <= {PAUSE_W{1'b0}};
      slot_q  <= {SLOT_W{1'b0}};
      words_q <= {WORD_W{1'b0}};
      drain_q <= {DRAIN_W{1'b0}};
      trn_q   <= 1'b0;
      own_o   <= {NLM{1'b0}};
      rel_o   <= 1'b0;
    end else begin
      rel_o <= 1'b0;
      case (state_q)
        ST_FIN: begin
          if (start_i) begin
            state_q <= ST_SCAN;
            pend_q  <= mem_en_i;
            trn_q   <= trn_i;
            addr_q  <= tr_addr_i;
          end
        end

        ST_SCAN: begin
          if (abort_i || !any_pend) begin
            state_q <= ST_FIN;
          end else begin
            state_q <= ST_REQ;
            mem_q   <= first_mem;
          end
        end

        ST_REQ: begin
          if (grant_i) begin
            own_o[mem_q] <= 1'b1;
            elem_q       <= {ELEM_W{1'b0}};
            op_q         <= {OP_W{1'b0}};
            pause_q      <= pause_i;
            slot_q       <= SLOT_READ;
            words_q      <= {WORD_W{1'b0}};
            if (!trn_q) begin
              addr_q <= (ucode_i[UC_DIR+:2] == DIR_DOWN) ? ADDR_MAX : {AW{1'b0}};
            end
            if (abort_i || (trn_q && tr_words_i == {WORD_W{1'b0}})) begin
              state_q <= ST_DRAIN;
              drain_q <= DRAIN[DRAIN_W-1:0];
            end else begin
              state_q <= ST_RUN;
            end
          end else if (skip_i) begin
            pend_q[mem_q] <= 1'b0;
            state_q       <= ST_SCAN;
          end else if (abort_i) begin
            state_q <= ST_FIN;
          end
        end

        ST_RUN: begin
          if (abort_i) begin
            state_q <= ST_DRAIN;
            drain_q <= DRAIN[DRAIN_W-1:0];
          end else if (trn_q) begin
            if (slot_q == SLOT_LAST) begin
              slot_q  <= SLOT_READ;
              addr_q  <= addr_q + 1'b1;
              words_q <= words_q + 1'b1;
              if (word_end) begin
                state_q <= ST_DRAIN;
                drain_q <= DRAIN[DRAIN_W-1:0];
              end
            end else begin
              slot_q <= slot_q + 1'b1;
            end
          end else if (elem_end) begin
            op_q    <= {OP_W{1'b0}};
            pause_q <= pause_i;
            if (run_end) begin
              state_q <= ST_DRAIN;
              drain_q <= DRAIN[DRAIN_W-1:0];
            end else begin
              elem_q <= elem_next;
              addr_q <= (next_dir == DIR_DOWN) ? ADDR_MAX : {AW{1'b0}};
            end
          end else if (elem_pause) begin
            pause_q <= pause_q - 1'b1;
          end else if (last_op) begin
            op_q   <= {OP_W{1'b0}};
            addr_q <= (elem_dir == DIR_DOWN) ? addr_q - 1'b1 : addr_q + 1'b1;
          end else begin
            op_q <= op_q + 1'b1;
          end
        end

        ST_DRAIN: begin
          if (drain_q == {DRAIN_W{1'b0}}) begin
            state_q       <= ST_SCAN;
            own_o         <= {NLM{1'b0}};
            rel_o         <= 1'b1;
            pend_q[mem_q] <= 1'b0;
          end else begin
            drain_q <= drain_q - 1'b1;
          end
        end

        default: state_q <= ST_FIN;
      endcase
    end
  end

  // Transparent runs keep the word address in addr_q, which is the resume point.
  assign next_addr_o = addr_q;

  // ADDRESS MAPPING
  reg               valid_s1;
  reg  [  LM_W-1:0] mem_s1;
  reg               we_s1;
  reg               inv_s1;
  reg               cmp_s1;
  reg               cap_s1;
  reg               trn_s1;
  reg  [ELEM_W-1:0] elem_s1;
  reg  [  OP_W-1:0] op_s1;
  reg  [    AW-1:0] addr_s1;
  wire [    AW-1:0] addr_map;

  assign addr_map = (row_fast_i && !trn_q) ? {addr_q[AW-CW-1:0], addr_q[AW-1:AW-CW]} : addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      mem_s1   <= {LM_W{1'b0}};
      we_s1    <= 1'b0;
      inv_s1   <= 1'b0;
      cmp_s1   <= 1'b0;
      cap_s1   <= 1'b0;
      trn_s1   <= 1'b0;
      elem_s1  <= {ELEM_W{1'b0}};
      op_s1    <= {OP_W{1'b0}};
      addr_s1  <= {AW{1'b0}};
    end else begin
      valid_s1 <= issue;
      mem_s1   <= mem_q;
      we_s1    <= issue_we;
      inv_s1   <= issue_inv;
      cmp_s1   <= issue_cmp;
      cap_s1   <= issue_cap;
      trn_s1   <= trn_q;
      elem_s1  <= elem_q;
      op_s1    <= issue_op;
      addr_s1  <= addr_map;
    end
  end

  // BACKGROUND DATA
  reg [DW-1:0] background;
  always @(*) begin
    case (bg_i)
      BG_SOLID:   background = {DW{1'b0}};
      BG_CHECKER: background = (addr_s1[CW] ^ addr_s1[0]) ? ~PAT_ODD : PAT_ODD;
      BG_ROW:     background = {DW{addr_s1[CW]}};
      default:    background = {DW{addr_s1[0]}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valid_o <= 1'b0;
      bus_mem_o   <= {LM_W{1'b0}};
      bus_we_o    <= 1'b0;
      bus_addr_o  <= {AW{1'b0}};
      bus_data_o  <= {DW{1'b0}};
      bus_cmp_o   <= 1'b0;
      bus_elem_o  <= {ELEM_W{1'b0}};
      bus_op_o    <= {OP_W{1'b0}};
      bus_trn_o   <= 1'b0;
      bus_inv_o   <= 1'b0;
      bus_cap_o   <= 1'b0;
    end else begin
      bus_valid_o <= valid_s1;
      bus_mem_o   <= mem_s1;
      bus_we_o    <= we_s1;
      bus_addr_o  <= addr_s1;
      bus_data_o  <= background ^ {DW{inv_s1}};
      bus_cmp_o   <= cmp_s1;
      bus_elem_o  <= elem_s1;
      bus_op_o    <= op_s1;
      bus_trn_o   <= trn_s1;
      bus_inv_o   <= inv_s1;
      bus_cap_o   <= cap_s1;
    end
  end

endmodule
