// Repair flow of the memory-test engine: passes, solution entries, retired spares and results.
`include "mb_widths.vh"
module mb_mbist_flow #(
    parameter integer NMEM   = 16,
    parameter integer NGRP   = 4,
    parameter integer MEM_AW = 12,
    parameter integer MEM_DW = 64,
    parameter integer MEM_CW = 3,
    parameter integer MEM_W  = 4
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // run
    input  wire                           start_i,
    input  wire                           load_only_i,
    input  wire                           abort_i,
    input  wire [               NMEM-1:0] mem_en_i,
    output reg                            done_o,
    output wire                           busy_o,
    // passes
    output reg                            lane_start_o,
    output reg  [               NMEM-1:0] pass_mask_o,
    output wire                           ana_en_o,
    output wire [             4*NMEM-1:0] avail_o,
    input  wire [               NGRP-1:0] lane_fin_i,
    // group fail events
    input  wire [               NGRP-1:0] evt_valid_i,
    input  wire [         NGRP*MEM_W-1:0] evt_mem_i,
    input  wire [        NGRP*MEM_AW-1:0] evt_addr_i,
    input  wire [        NGRP*MEM_DW-1:0] evt_bits_i,
    // analyzer results
    input  wire [               NGRP-1:0] res_valid_i,
    input  wire [             2*NGRP-1:0] res_state_i,
    input  wire [NGRP*`MB_REP_WORD_W-1:0] res_word_i,
    input  wire [         NGRP*MEM_W-1:0] res_mem_i,
    // solution file
    output reg                            sol_wr_o,
    output reg  [              MEM_W-1:0] sol_mem_o,
    output reg  [                    1:0] sol_state_o,
    output reg  [     `MB_REP_WORD_W-1:0] sol_word_o,
    input  wire [NMEM*`MB_REP_WORD_W-1:0] sol_word_i,
    // loader
    output reg                            load_o,
    output wire                           load_abort_o,
    output wire [               NMEM-1:0] hold_o,
    input  wire                           upd_hold_i,
    input  wire                           load_busy_i,
    input  wire                           load_done_i,
    input  wire                           load_fault_i,
    input  wire [              MEM_W-1:0] load_mem_i,
    // results
    output reg                            chain_o,
    output reg  [              MEM_W-1:0] chain_mem_o,
    output reg  [               NMEM-1:0] unrep_map_o,
    output reg  [               NMEM-1:0] spare_map_o,
    output reg  [                    4:0] count_o,
    // fault events
    input  wire                           evt_ready_i,
    output reg                            flt_req_o,
    output reg  [         `MB_CODE_W-1:0] flt_code_o,
    output reg  [         `MB_ITEM_W-1:0] flt_item_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REP_W = `MB_REP_WORD_W;
  localparam integer ROW_W = MEM_AW - MEM_CW;
  localparam integer SETTLE = 4;  // analyzer latency after the release, plus one

  // STATES
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_WRITE = 3'd1;
  localparam [2:0] F_HOLD = 3'd2;
  localparam [2:0] F_LOAD = 3'd3;
  localparam [2:0] F_MARCH = 3'd4;
  localparam [2:0] F_SETTLE = 3'd5;
  localparam [2:0] F_END = 3'd6;

  // STEPS
  localparam [1:0] STEP_ANA = 2'd0;  // March with analysis
  localparam [1:0] STEP_RERUN = 2'd1;  // rerun of the memories that took spares
  localparam [1:0] STEP_RETRY = 2'd2;  // analysis again, retired slots unavailable
  localparam [1:0] STEP_CHECK = 2'd3;  // rerun of the retried memories

  // RETIRED SLOTS {col1, col0, row1, row0}
  localparam [3:0] SLOT_ROW0 = 4'b0001;
  localparam [3:0] SLOT_ROW1 = 4'b0010;
  localparam [3:0] SLOT_COL0 = 4'b0100;
  localparam [3:0] SLOT_COL1 = 4'b1000;

  integer                  m;
  integer                  l;
  integer                  b;

  // FLOW STATE
  reg     [           2:0] state_q;
  reg     [           1:0] step_q;
  reg                      load_only_q;
  reg     [      NMEM-1:0] test_mask_q;  // MEM_EN of a destructive run
  reg                      abort_q;
  reg     [           2:0] settle_q;
  reg     [      NMEM-1:0] wr_pend_q;
  reg                      wr_spare_q;

  // PER-MEMORY BOOKKEEPING
  reg     [      NMEM-1:0] took_q;  // took spares in this analysis pass
  reg     [      NMEM-1:0] fail_q;  // failed this rerun
  reg     [      NMEM-1:0] repaired_q;  // entry is REPAIRED
  reg     [    4*NMEM-1:0] retired_q;
  reg     [      NMEM-1:0] evt_pend_q;
  reg     [      NMEM-1:0] evt_spare_q;
  reg                      chain_pend_q;

  // ANALYZER RESULT SLOTS
  reg     [      NGRP-1:0] slot_pend_q;
  reg     [    2*NGRP-1:0] slot_state_q;
  reg     [NGRP*REP_W-1:0] slot_word_q;
  reg     [NGRP*MEM_W-1:0] slot_mem_q;

  wire                     stop;
  wire                     ana_step;
  wire                     rerun;
  wire                     lanes_done;

  assign stop         = abort_i || abort_q;
  assign ana_step     = (step_q == STEP_ANA) || (step_q == STEP_RETRY);
  assign rerun        = !ana_step;
  assign lanes_done   = (&lane_fin_i) && !lane_start_o;

  assign busy_o       = (state_q != F_IDLE);
  assign ana_en_o     = ana_step && ((state_q == F_MARCH) || (state_q == F_SETTLE));
  assign load_abort_o = stop;

  // A memory under test is held from the cycle before the load starts, so no
  // functional access meets a shift. Shifting leaves the active repair alone,
  // so every other memory is held only around the update.
  wire load_hold = (state_q == F_HOLD) || (state_q == F_LOAD) || load_busy_i;

  assign hold_o = (test_mask_q & {NMEM{load_hold}}) | {NMEM{upd_hold_i}};

  genvar g;
  generate
    for (g = 0; g < NMEM; g = g + 1) begin : g_avail
      assign avail_o[g*4+:4] = (step_q == STEP_RETRY) ? ~retired_q[g*4+:4] : 4'hF;
    end
  endgenerate

  // ENTRY WRITE PICK
  // Analyzer results go first. Mask writes only run between passes, when no
  // result is waiting.
  reg [ NGRP-1:0] slot_pick;  // one-hot
  reg             slot_any;
  reg [ NMEM-1:0] mem_first;
  reg [MEM_W-1:0] mem_pick;
  reg [REP_W-1:0] mem_word;
  reg             mem_any;
  reg [MEM_W-1:0] pick_mem;
  reg [      1:0] pick_state;
  reg [REP_W-1:0] pick_word;

  always @(*) begin
    slot_pick = slot_pend_q & (~slot_pend_q + 1'b1);
    slot_any  = |slot_pend_q;
    mem_first = wr_pend_q & (~wr_pend_q + 1'b1);
    mem_any   = |wr_pend_q;
    mem_pick  = {MEM_W{1'b0}};
    mem_word  = {REP_W{1'b0}};
    for (m = 0; m < NMEM; m = m + 1) begin
      if (mem_first[m]) begin
        mem_pick = m[MEM_W-1:0];
        mem_word = sol_word_i[m*REP_W+:REP_W];
      end
    end

    if (slot_any) begin
      pick_mem   = {MEM_W{1'b0}};
      pick_state = MB_REP_NONE;
      pick_word  = {REP_W{1'b0}};
      for (l = 0; l < NGRP; l = l + 1) begin
        if (slot_pick[l]) begin
          pick_mem   = slot_mem_q[l*MEM_W+:MEM_W];
          pick_state = slot_state_q[l*2+:2];
          pick_word  = slot_word_q[l*REP_W+:REP_W];
        end
      end
      if (pick_state != MB_REP_REPAIRED) begin
        pick_word = {REP_W{1'b0}};
      end
    end else begin
      pick_mem   = mem_pick;
      pick_state = wr_spare_q ? MB_REP_SPARE : MB_REP_NONE;
      pick_word  = wr_spare_q ? mem_word : {REP_W{1'b0}};
    end
  end

  wire write_slot = slot_any && !stop;
  wire write_mem = !slot_any && mem_any && (state_q == F_WRITE) && !stop;
  wire write_any = write_slot || write_mem;

  // FIRST RERUN FAIL
  // The row and the lowest failing bit of each lane's event are registered first,
  // and the slot compare against the memory's word follows in the next cycle.
  localparam integer BIT_W = MB_REP_BIT_W;

  reg [NGRP-1:0] first_valid_q;
  reg [NGRP*MEM_W-1:0] first_mem_q;
  reg [NGRP*ROW_W-1:0] first_row_q;
  reg [NGRP*BIT_W-1:0] first_bit_q;
  reg [BIT_W-1:0] low_bit[0:NGRP-1];
  reg [3:0] first_slot[0:NGRP-1];
  reg [REP_W-1:0] first_word[0:NGRP-1];
  reg [MB_REP_ROW_W-1:0] first_row[0:NGRP-1];
  reg [BIT_W-1:0] first_bit[0:NGRP-1];

  wire rerun_pass = rerun && ((state_q == F_MARCH) || (state_q == F_SETTLE));

  always @(*) begin
    for (l = 0; l < NGRP; l = l + 1) begin
      low_bit[l] = {BIT_W{1'b0}};
      for (b = MEM_DW - 1; b >= 0; b = b - 1) begin
        if (evt_bits_i[l*MEM_DW+b]) begin
          low_bit[l] = b[BIT_W-1:0];
        end
      end

      first_word[l] = {REP_W{1'b0}};
      for (m = 0; m < NMEM; m = m + 1) begin
        if (first_mem_q[l*MEM_W+:MEM_W] == m[MEM_W-1:0]) begin
          first_word[l] = sol_word_i[m*REP_W+:REP_W];
        end
      end
      first_row[l] = {{(MB_REP_ROW_W - ROW_W) {1'b0}}, first_row_q[l*ROW_W+:ROW_W]};
      first_bit[l] = first_bit_q[l*BIT_W+:BIT_W];
      if (first_word[l][MB_REP_ROW0+MB_REP_ROW_W] &&
          first_word[l][MB_REP_ROW0+:MB_REP_ROW_W] == first_row[l]) begin
        first_slot[l] = SLOT_ROW0;
      end else if (first_word[l][MB_REP_ROW1+MB_REP_ROW_W] &&
                   first_word[l][MB_REP_ROW1+:MB_REP_ROW_W] == first_row[l]) begin
        first_slot[l] = SLOT_ROW1;
      end else if (first_word[l][MB_REP_COL0+MB_REP_BIT_W] &&
                   first_word[l][MB_REP_COL0+:MB_REP_BIT_W] == first_bit[l]) begin
        first_slot[l] = SLOT_COL0;
      end else if (first_word[l][MB_REP_COL1+MB_REP_BIT_W] &&
                   first_word[l][MB_REP_COL1+:MB_REP_BIT_W] == first_bit[l]) begin
        first_slot[l] = SLOT_COL1;
      end else begin
        first_slot[l] = 4'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= {NGRP{1'b0}};
      first_mem_q   <= {(NGRP * MEM_W) {1'b0}};
      first_row_q   <= {(NGRP * ROW_W) {1'b0}};
      first_bit_q   <= {(NGRP * BIT_W) {1'b0}};
    end else begin
      first_valid_q <= evt_valid_i & {NGRP{rerun_pass}};
      for (l = 0; l < NGRP; l = l + 1) begin
        first_mem_q[l*MEM_W+:MEM_W] <= evt_mem_i[l*MEM_W+:MEM_W];
        first_row_q[l*ROW_W+:ROW_W] <= evt_addr_i[l*MEM_AW+MEM_CW+:ROW_W];
        first_bit_q[l*BIT_W+:BIT_W] <= low_bit[l];
      end
    end
  end

  // FAULT EVENTS
  // A chain fault goes first, then the memories in number order.
  reg  [ NMEM-1:0] evt_first;
  reg  [MEM_W-1:0] evt_pick;
  reg              evt_spare;
  wire             evt_sent;

  always @(*) begin
    evt_first = evt_pend_q & (~evt_pend_q + 1'b1);
    evt_pick  = {MEM_W{1'b0}};
    evt_spare = 1'b0;
    for (m = 0; m < NMEM; m = m + 1) begin
      if (evt_first[m]) begin
        evt_pick  = m[MEM_W-1:0];
        evt_spare = evt_spare_q[m];
      end
    end
    flt_req_o  = chain_pend_q || (|evt_pend_q);
    flt_code_o = evt_spare ? MB_CODE_MEM_SPARE : MB_CODE_MEM_UNREP;
    flt_item_o = {{(`MB_ITEM_W - MEM_W) {1'b0}}, evt_pick};
    if (chain_pend_q) begin
      flt_code_o = MB_CODE_MEM_CHAIN;
      flt_item_o = {{(`MB_ITEM_W - MEM_W) {1'b0}}, chain_mem_o};
    end
  end

  assign evt_sent = evt_ready_i && !chain_pend_q;

  // REPAIRED COUNT
  reg [4:0] count_d;

  always @(*) begin
    count_d = 5'd0;
    for (m = 0; m < NMEM; m = m + 1) begin
      count_d = count_d + {4'd0, repaired_q[m]};
    end
  end

  // FLOW
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= F_IDLE;
      step_q       <= STEP_ANA;
      load_only_q  <= 1'b0;
      test_mask_q  <= {NMEM{1'b0}};
      abort_q      <= 1'b0;
      settle_q     <= 3'd0;
      wr_pend_q    <= {NMEM{1'b0}};
      wr_spare_q   <= 1'b0;
      pass_mask_o  <= {NMEM{1'b0}};
      lane_start_o <= 1'b0;
      load_o       <= 1'b0;
      done_o       <= 1'b0;
      chain_o      <= 1'b0;
      chain_mem_o  <= {MEM_W{1'b0}};
      count_o      <= 5'd0;
    end else begin
      lane_start_o <= 1'b0;
      load_o       <= 1'b0;
      done_o       <= 1'b0;
      if (abort_i && state_q != F_IDLE) begin
        abort_q <= 1'b1;
      end
      if (write_mem) begin
        wr_pend_q <= wr_pend_q & ~mem_first;
      end

      case (state_q)
        F_IDLE: begin
          if (start_i) begin
            load_only_q <= load_only_i;
            test_mask_q <= load_only_i ? {NMEM{1'b0}} : mem_en_i;
            abort_q     <= 1'b0;
            chain_o     <= 1'b0;
            count_o     <= 5'd0;
            pass_mask_o <= mem_en_i;
            step_q      <= STEP_ANA;
            wr_spare_q  <= 1'b0;
            if (load_only_i) begin
              state_q <= F_HOLD;
            end else if (mem_en_i == {NMEM{1'b0}}) begin
              state_q <= F_END;
            end else begin
              state_q   <= F_WRITE;
              wr_pend_q <= mem_en_i;
            end
          end
        end

        F_WRITE: begin
          if (stop) begin
            state_q <= F_END;
          end else if (!mem_any) begin
            state_q <= wr_spare_q ? F_END : F_HOLD;
          end
        end

        F_HOLD: begin
          if (stop) begin
            state_q <= F_END;
          end else begin
            state_q <= F_LOAD;
            load_o  <= 1'b1;
          end
        end

        // The loader answers an abort with its done as well.
        F_LOAD: begin
          if (load_done_i) begin
            if (load_fault_i) begin
              chain_o     <= 1'b1;
              chain_mem_o <= load_mem_i;
              state_q     <= F_END;
            end else if (stop || load_only_q) begin
              state_q <= F_END;
            end else begin
              state_q      <= F_MARCH;
              lane_start_o <= 1'b1;
            end
          end
        end

        F_MARCH: begin
          if (lanes_done) begin
            state_q  <= stop ? F_END : F_SETTLE;
            settle_q <= SETTLE[2:0];
          end
        end

        F_SETTLE: begin
          if (stop) begin
            state_q <= F_END;
          end else if (settle_q != 3'd0) begin
            settle_q <= settle_q - 1'b1;
          end else if (!slot_any) begin
            case (step_q)
              STEP_ANA, STEP_RETRY: begin
                if (took_q == {NMEM{1'b0}}) begin
                  state_q <= F_END;
                end else begin
                  state_q     <= F_HOLD;
                  step_q      <= (step_q == STEP_ANA) ? STEP_RERUN : STEP_CHECK;
                  pass_mask_o <= took_q;
                end
              end
              STEP_RERUN: begin
                if ((fail_q & pass_mask_o) == {NMEM{1'b0}}) begin
                  state_q <= F_END;
                end else begin
                  state_q     <= F_WRITE;
                  step_q      <= STEP_RETRY;
                  pass_mask_o <= fail_q & pass_mask_o;
                  wr_pend_q   <= fail_q & pass_mask_o;
                end
              end
              default: begin
                if ((fail_q & pass_mask_o) == {NMEM{1'b0}}) begin
                  state_q <= F_END;
                end else begin
                  state_q    <= F_WRITE;
                  wr_pend_q  <= fail_q & pass_mask_o;
                  wr_spare_q <= 1'b1;
                end
              end
            endcase
          end
        end

        F_END: begin
          state_q   <= F_IDLE;
          done_o    <= 1'b1;
          count_o   <= count_d;
          wr_pend_q <= {NMEM{1'b0}};
        end

        default: state_q <= F_IDLE;
      endcase
    end
  end

  // BOOKKEEPING
  reg  [  NMEM-1:0] wr_hot;
  reg  [  NMEM-1:0] wr_repaired;
  reg  [  NMEM-1:0] wr_unrep;
  reg  [  NMEM-1:0] wr_spare;
  reg  [  NMEM-1:0] wr_bad;
  reg  [  NMEM-1:0] fail_set;
  reg  [  NMEM-1:0] retire_set;
  reg  [4*NMEM-1:0] retire_slot;
  wire [  NMEM-1:0] start_clr = {NMEM{state_q == F_IDLE && start_i}};

  always @(*) begin
    fail_set    = {NMEM{1'b0}};
    retire_set  = {NMEM{1'b0}};
    retire_slot = {(4 * NMEM) {1'b0}};
    for (m = 0; m < NMEM; m = m + 1) begin
      wr_hot[m] = write_any && (pick_mem == m[MEM_W-1:0]);
      for (l = 0; l < NGRP; l = l + 1) begin
        if (first_valid_q[l] && (first_mem_q[l*MEM_W+:MEM_W] == m[MEM_W-1:0]) && !fail_q[m]) begin
          fail_set[m]         = 1'b1;
          retire_set[m]       = (step_q == STEP_RERUN);
          retire_slot[m*4+:4] = first_slot[l];
        end
      end
    end
    wr_repaired = {NMEM{pick_state == MB_REP_REPAIRED}};
    wr_unrep    = {NMEM{pick_state == MB_REP_UNREP}};
    wr_spare    = {NMEM{pick_state == MB_REP_SPARE}};
    wr_bad      = wr_unrep | wr_spare;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      took_q       <= {NMEM{1'b0}};
      fail_q       <= {NMEM{1'b0}};
      repaired_q   <= {NMEM{1'b0}};
      retired_q    <= {(4 * NMEM) {1'b0}};
      unrep_map_o  <= {NMEM{1'b0}};
      spare_map_o  <= {NMEM{1'b0}};
      evt_pend_q   <= {NMEM{1'b0}};
      evt_spare_q  <= {NMEM{1'b0}};
      chain_pend_q <= 1'b0;
      slot_pend_q  <= {NGRP{1'b0}};
      slot_state_q <= {(2 * NGRP) {1'b0}};
      slot_word_q  <= {(NGRP * REP_W) {1'b0}};
      slot_mem_q   <= {(NGRP * MEM_W) {1'b0}};
      sol_wr_o     <= 1'b0;
      sol_mem_o    <= {MEM_W{1'b0}};
      sol_state_o  <= MB_REP_NONE;
      sol_word_o   <= {REP_W{1'b0}};
    end else begin
      if (state_q == F_IDLE && start_i) begin
        slot_pend_q <= {NGRP{1'b0}};
      end

      // fault events
      if (state_q == F_LOAD && load_done_i && load_fault_i) begin
        chain_pend_q <= 1'b1;
      end else if (evt_ready_i) begin
        chain_pend_q <= 1'b0;
      end
      evt_pend_q  <= (evt_pend_q & ~(evt_first &{NMEM{evt_sent}})) | (wr_hot & wr_bad);
      evt_spare_q <= (evt_spare_q & ~(wr_hot & wr_bad)) | (wr_hot & wr_spare);

      // analyzer results, one slot per lane
      for (l = 0; l < NGRP; l = l + 1) begin
        if (write_slot && slot_pick[l]) begin
          slot_pend_q[l] <= 1'b0;
        end
        if (ana_en_o && res_valid_i[l] && !stop) begin
          slot_pend_q[l]              <= 1'b1;
          slot_state_q[l*2+:2]        <= res_state_i[l*2+:2];
          slot_word_q[l*REP_W+:REP_W] <= res_word_i[l*REP_W+:REP_W];
          slot_mem_q[l*MEM_W+:MEM_W]  <= res_mem_i[l*MEM_W+:MEM_W];
        end
      end

      // entry writes
      sol_wr_o <= write_any;
      if (write_any) begin
        sol_mem_o   <= pick_mem;
        sol_state_o <= pick_state;
        sol_word_o  <= pick_word;
      end
      repaired_q <= ((repaired_q & ~wr_hot) | (wr_hot & wr_repaired)) & ~start_clr;
      took_q <= (took_q & ~{NMEM{lane_start_o}}) | (wr_hot & wr_repaired);
      unrep_map_o <= (unrep_map_o & ~start_clr) | (wr_hot & wr_unrep);
      spare_map_o <= (spare_map_o & ~start_clr) | (wr_hot & wr_spare);

      // first fail of each memory in a rerun
      fail_q <= (fail_q & ~{NMEM{lane_start_o}}) | fail_set;
      for (m = 0; m < NMEM; m = m + 1) begin
        if (start_clr[m]) begin
          retired_q[m*4+:4] <= 4'd0;
        end else if (retire_set[m]) begin
          retired_q[m*4+:4] <= retire_slot[m*4+:4];
        end
      end
    end
  end

endmodule
