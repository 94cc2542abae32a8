// Run-time scheduler placing test slices into the radar's idle windows.
`include "mb_widths.vh"
module mb_rts #(
    parameter integer NDOM   = 4,
    parameter integer NMEM   = 16,
    parameter integer MEM_AW = 12
) (
    input  wire                            clk,
    input  wire                            rst_clk_n,
    input  wire                            frz,
    // register window 9
    input  wire                            rb_sel_i,
    input  wire [                    11:0] rb_addr_i,
    input  wire [                    31:0] rb_wdata_i,
    input  wire                            rb_wr_i,
    input  wire                            rb_rd_i,
    output wire [                    31:0] rb_rdata_o,
    output wire                            rb_err_o,
    // radar window
    input  wire                            rts_win_i,
    output wire                            rts_busy_o,
    // run arbiter
    input  wire                            sched_en_i,
    output wire                            rts_req_o,
    output wire                            rts_eng_o,
    output wire [`MB_MODE_W-`MB_OWN_W-1:0] rts_mode_o,
    input  wire                            rts_gnt_i,
    input  wire                            rts_done_i,
    input  wire [           `MB_RES_W-1:0] rts_result_i,
    // logic slice
    output wire [                     1:0] slice_dom_o,
    output wire [                     1:0] slice_seg_o,
    input  wire [                     3:0] svc_mask_i,
    input  wire [             10*NDOM-1:0] lane_state_i,
    // memory slice
    output wire [                     3:0] slice_mem_o,
    output wire [                    12:0] slice_words_o,
    output wire [              MEM_AW-1:0] slice_addr_o,
    input  wire [              MEM_AW-1:0] slice_next_addr_i,
    // fault source RTS_PERIOD
    output wire                            flt_evt_o,
    output wire                            flt_cause_o,
    output wire [          `MB_CODE_W-1:0] flt_code_o,
    output wire [          `MB_ITEM_W-1:0] flt_item_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ITEMS
  localparam integer ITEMS = 32;
  localparam integer ITEM_W = 5;
  localparam integer MEM_BASE = 16;
  localparam [ITEMS-1:0] DOM_ITEMS = (32'd1 << NDOM) - 32'd1;
  localparam [ITEMS-1:0] MEM_ITEMS = ((32'd1 << NMEM) - 32'd1) << MEM_BASE;
  localparam [ITEMS-1:0] ITEM_VALID = DOM_ITEMS | MEM_ITEMS;

  // FIELDS
  localparam integer SEGS = 4;
  localparam integer SEG_W = 2;
  localparam integer LANE_W = 10;
  localparam integer AGE_W = 16;
  localparam integer PRE_W = 24;
  localparam integer CNT_W = 32;
  localparam integer MEM_IDX_W = 4;
  localparam integer WORDS_W = 13;
  localparam integer STATE_W = 2 * MEM_AW;  // {words passed, resume address}
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  // SLICE MODES (engine mode bits [7:2])
  localparam [5:0] MODE_LB_CONTINUE = 6'b000001;
  localparam [5:0] MODE_MB_TRANSP = 6'b000001;

  // RESET VALUES
  localparam [MEM_AW-1:0] WORDS_RESET = 256;
  localparam [PRE_W-1:0] PRESCALE_RESET = 24'd95_999;  // 1 ms at 96 MHz
  localparam [AGE_W-1:0] PERIOD_RESET = 16'd1000;

  // WORDS (offset / 4)
  localparam [9:0] WORD_STATUS = 10'h000;
  localparam [9:0] WORD_ITEM_EN = 10'h001;
  localparam [9:0] WORD_MEM_WORDS = 10'h002;
  localparam [9:0] WORD_PRESCALE = 10'h003;
  localparam [9:0] WORD_PERIOD = 10'h004;
  localparam [9:0] WORD_LAST = 10'h005;
  localparam [9:0] WORD_SLICES = 10'h006;
  localparam [9:0] WORD_PREEMPTS = 10'h007;
  localparam [9:0] WORD_COVERED = 10'h008;
  localparam [9:0] WORD_LATE = 10'h009;
  localparam [7:0] PAGE_DOM_STATE = 8'h04;  // words 0x010 to 0x013
  localparam [5:0] PAGE_MEM_STATE = 6'h02;  // words 0x020 to 0x02F
  localparam [4:0] PAGE_AGE = 5'h02;  // words 0x040 to 0x05F

  // STATES
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_PICK = 3'd1;
  localparam [2:0] S_FETCH = 3'd2;
  localparam [2:0] S_LOAD = 3'd3;
  localparam [2:0] S_REQ = 3'd4;
  localparam [2:0] S_RUN = 3'd6;
  localparam [2:0] S_RESULT = 3'd7;

  // The byte offset bits are always zero on the register bus.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] addr_byte_unused = rb_addr_i[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  function [ITEM_W-1:0] lowest_item;
    input [ITEMS-1:0] bits;
    integer j;
    begin
      lowest_item = {ITEM_W{1'b0}};
      for (j = ITEMS - 1; j >= 0; j = j - 1) begin
        if (bits[j]) begin
          lowest_item = j[ITEM_W-1:0];
        end
      end
    end
  endfunction

  // Next segment of the mask after seg, wrapping round to seg itself.
  function [SEG_W-1:0] next_seg;
    input [SEG_W-1:0] seg;
    input [SEGS-1:0] mask;
    integer j;
    reg found;
    reg [SEG_W-1:0] probe;
    begin
      next_seg = seg;
      found = 1'b0;
      for (j = 1; j <= SEGS; j = j + 1) begin
        probe = seg + j[SEG_W-1:0];
        if (!found && mask[probe]) begin
          next_seg = probe;
          found = 1'b1;
        end
      end
    end
  endfunction

  // REGISTERS
  reg     [           ITEMS-1:0] rts_item_en_q;
  reg     [          MEM_AW-1:0] rts_words_q;
  reg     [           PRE_W-1:0] rts_prescale_q;
  reg     [           AGE_W-1:0] rts_period_q;
  reg     [           ITEMS-1:0] rts_covered_q;
  reg     [           ITEMS-1:0] rts_late_q;
  reg     [        MB_RES_W-1:0] rts_last_res_q;
  reg     [          ITEM_W-1:0] rts_last_item_q;
  reg                            rts_last_valid_q;

  // SLICE STATE
  reg     [                 2:0] rts_state_q;
  reg     [          ITEM_W-1:0] rts_item_q;
  reg                            rts_adv_q;
  reg                            rts_req_q;
  reg                            rts_busy_q;
  reg                            rts_eng_q;
  reg     [                 5:0] rts_mode_q;
  reg     [           SEG_W-1:0] rts_dom_q;
  reg     [           SEG_W-1:0] rts_seg_q;
  reg     [       MEM_IDX_W-1:0] rts_mem_q;
  reg     [          MEM_AW-1:0] rts_addr_q;
  reg     [          MEM_AW-1:0] rts_slice_words_q;
  reg     [          MEM_AW-1:0] rts_prog_q;
  reg     [MB_RES_W-1:MB_RES_CD] rts_res_q;  // status, unit and code
  reg     [          MEM_AW-1:0] rts_next_q;
  reg     [          MEM_AW-1:0] rts_advance_q;  // words the engine moved on

  // PER-DOMAIN STATE
  reg     [      SEG_W*NDOM-1:0] rts_dom_seg_q;
  reg     [       SEGS*NDOM-1:0] rts_dom_done_q;

  // AGES
  reg     [           PRE_W-1:0] rts_pre_q;
  reg     [     AGE_W*ITEMS-1:0] rts_age_q;
  reg     [     AGE_W*ITEMS-1:0] rts_age_d;
  reg     [           ITEMS-1:0] rts_late_d;
  reg     [           ITEMS-1:0] rts_pend_q;
  reg     [           ITEMS-1:0] rts_pend_d;
  reg                            rts_evt_q;
  reg                            rts_cause_q;
  reg     [          ITEM_W-1:0] rts_evt_item_q;

  // READ PATH
  reg     [                31:0] rts_rdata_q;
  reg     [                31:0] rts_rdata_d;
  reg                            rts_rd_state_q;

  wire    [         STATE_W-1:0] ram_rdata;
  integer                        i;

  // ELIGIBLE ITEMS AND ROTATION
  wire    [           ITEMS-1:0] svc_any = {ITEMS{|svc_mask_i}} & DOM_ITEMS;
  wire    [           ITEMS-1:0] eligible = rts_item_en_q & (MEM_ITEMS | svc_any);
  wire                           any_eligible = |eligible;
  wire    [           ITEMS-1:0] above_mask = ~((32'd2 << rts_item_q) - 32'd1);
  wire    [           ITEMS-1:0] above = eligible & above_mask;
  wire                           stay = !rts_adv_q && eligible[rts_item_q];

  reg     [          ITEM_W-1:0] pick;
  always @(*) begin
    if (stay) begin
      pick = rts_item_q;
    end else if (|above) begin
      pick = lowest_item(above);
    end else begin
      pick = lowest_item(eligible);
    end
  end

  wire item_is_mem = rts_item_q[ITEM_W-1];
  wire [SEG_W-1:0] item_dom = rts_item_q[SEG_W-1:0];
  wire [MEM_IDX_W-1:0] item_mem = rts_item_q[MEM_IDX_W-1:0];
  wire [SEG_W-1:0] dom_seg_now = rts_dom_seg_q[SEG_W*item_dom+:SEG_W];
  wire [SEG_W-1:0] load_seg = svc_mask_i[dom_seg_now] ? dom_seg_now : next_seg(
      dom_seg_now, svc_mask_i
  );

  wire go = sched_en_i && rts_win_i && !frz;

  // REGISTER BUS DECODE
  wire [9:0] word = rb_addr_i[11:2];
  wire bus_wr = rb_sel_i && rb_wr_i;
  wire bus_rd = rb_sel_i && rb_rd_i;
  wire bus_state_rd = bus_rd && (word[9:4] == PAGE_MEM_STATE) &&
      ({1'b0, word[MEM_IDX_W-1:0]} < NMEM[MEM_IDX_W:0]);
  wire fetch_rd = (rts_state_q == S_FETCH) && !bus_state_rd;

  // MEMORY RESUME TABLE
  wire state_we;
  wire [STATE_W-1:0] state_wdata;

  mb_ram_rf #(
      .WIDTH (STATE_W),
      .DEPTH (NMEM),
      .ADDR_W(MEM_IDX_W)
  ) u_state (
      .clk    (clk),
      .rst_n  (rst_clk_n),
      .we_i   (state_we),
      .waddr_i(rts_mem_q),
      .wdata_i(state_wdata),
      .re_i   (bus_state_rd || fetch_rd),
      .raddr_i(bus_state_rd ? word[MEM_IDX_W-1:0] : item_mem),
      .rdata_o(ram_rdata)
  );

  // SLICE RESULT
  wire [2:0] res_status = rts_res_q[MB_RES_ST+:3];
  wire [3:0] res_unit = rts_res_q[MB_RES_UN+:4];
  wire [7:0] res_code = rts_res_q[MB_RES_CD+:8];
  wire res_pass = res_status == MB_ST_PASS;
  wire res_abort = res_status == MB_ST_ABORTED;
  wire res_fail = !res_pass && !res_abort;
  wire in_result = rts_state_q == S_RESULT;

  // A passed segment is marked, and any end but an abort moves the domain on.
  wire [SEG_W-1:0] res_dom_seg_next = next_seg(rts_seg_q, svc_mask_i);
  wire [SEGS-1:0] res_dom_done = rts_dom_done_q[SEGS*rts_dom_q+:SEGS] |
      (res_pass ? (4'd1 << rts_seg_q) : 4'd0);
  wire res_dom_full = res_pass && (svc_mask_i != 4'd0) &&
      ((res_dom_done & svc_mask_i) == svc_mask_i);

  // The engine's next address counts only if it lies inside the slice.
  wire [MEM_AW-1:0] res_advance = rts_advance_q;
  wire res_take = (res_unit == MB_UNIT_MBIST) && (res_code != MB_CODE_MEM_CFG) &&
      (res_advance <= rts_slice_words_q);
  wire res_credit = res_take && !res_fail;

  // The sum is formed with the whole advance and selected afterwards, so the
  // address compare and the carry chain run side by side.
  wire [MEM_AW:0] res_sum = {1'b0, rts_prog_q} + {1'b0, res_advance};
  wire [MEM_AW-1:0] res_done = res_credit ? res_sum[MEM_AW-1:0] : rts_prog_q;
  wire res_mem_full = res_credit && res_sum[MEM_AW];
  wire [MEM_AW-1:0] res_addr = res_take ? rts_next_q : rts_addr_q;

  assign state_we = in_result && rts_eng_q;
  assign state_wdata = {res_done, res_addr};

  wire item_full = in_result && (rts_eng_q ? res_mem_full : res_dom_full);
  wire [ITEMS-1:0] restart_d = item_full ? (32'd1 << rts_item_q) : {ITEMS{1'b0}};

  // Ages restart a cycle after the result, which keeps the address compare
  // and the word sum off the age update path.
  reg [ITEMS-1:0] rts_restart_q;
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rts_restart_q <= {ITEMS{1'b0}};
    end else begin
      rts_restart_q <= restart_d;
    end
  end

  // SLICE SEQUENCE
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rts_state_q       <= S_IDLE;
      rts_item_q        <= {ITEM_W{1'b0}};
      rts_adv_q         <= 1'b0;
      rts_req_q         <= 1'b0;
      rts_eng_q         <= 1'b0;
      rts_mode_q        <= 6'd0;
      rts_dom_q         <= {SEG_W{1'b0}};
      rts_seg_q         <= {SEG_W{1'b0}};
      rts_mem_q         <= {MEM_IDX_W{1'b0}};
      rts_addr_q        <= {MEM_AW{1'b0}};
      rts_slice_words_q <= {MEM_AW{1'b0}};
      rts_prog_q        <= {MEM_AW{1'b0}};
      rts_res_q         <= {(MB_RES_W - MB_RES_CD) {1'b0}};
      rts_next_q        <= {MEM_AW{1'b0}};
      rts_advance_q     <= {MEM_AW{1'b0}};
    end else begin
      case (rts_state_q)
        S_IDLE: begin
          if (go && any_eligible) begin
            rts_state_q <= S_PICK;
          end
        end

        S_PICK: begin
          rts_item_q <= pick;
          rts_adv_q  <= 1'b0;
          if (any_eligible) begin
            rts_state_q <= S_FETCH;
          end else begin
            rts_state_q <= S_IDLE;
          end
        end

        // A register read of the resume table takes the read port first.
        S_FETCH: begin
          if (fetch_rd) begin
            rts_state_q <= S_LOAD;
          end
        end

        S_LOAD: begin
          rts_eng_q  <= item_is_mem;
          rts_mode_q <= item_is_mem ? MODE_MB_TRANSP : MODE_LB_CONTINUE;
          if (item_is_mem) begin
            rts_mem_q         <= item_mem;
            rts_addr_q        <= ram_rdata[MEM_AW-1:0];
            rts_prog_q        <= ram_rdata[STATE_W-1:MEM_AW];
            rts_slice_words_q <= rts_words_q;
          end else begin
            rts_dom_q <= item_dom;
            rts_seg_q <= load_seg;
          end
          if (go) begin
            rts_req_q   <= 1'b1;
            rts_state_q <= S_REQ;
          end else begin
            rts_state_q <= S_IDLE;
          end
        end

        S_REQ: begin
          if (!go) begin
            rts_req_q <= 1'b0;
          end
          if (rts_gnt_i) begin
            rts_state_q <= S_RUN;
          end else if (!go) begin
            rts_state_q <= S_IDLE;
          end
        end

        // Once dropped, the request stays low until done even if the window reopens.
        S_RUN: begin
          if (!go || rts_done_i) begin
            rts_req_q <= 1'b0;
          end
          if (rts_done_i) begin
            rts_res_q <= rts_result_i[MB_RES_W-1:MB_RES_CD];
            rts_next_q <= slice_next_addr_i;
            rts_advance_q <= slice_next_addr_i - rts_addr_q;
            rts_state_q <= S_RESULT;
          end
        end

        // A preempted item gives up its turn as well, so a domain whose
        // interval never fits a window cannot hold back the memories.
        S_RESULT: begin
          rts_adv_q   <= 1'b1;
          rts_state_q <= S_IDLE;
        end

        default: rts_state_q <= S_IDLE;
      endcase
    end
  end

  // DOMAIN SEGMENTS
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rts_dom_seg_q  <= {SEG_W * NDOM{1'b0}};
      rts_dom_done_q <= {SEGS * NDOM{1'b0}};
    end else if (in_result && !rts_eng_q && !res_abort) begin
      rts_dom_seg_q[SEG_W*rts_dom_q+:SEG_W] <= res_dom_seg_next;
      rts_dom_done_q[SEGS*rts_dom_q+:SEGS]  <= res_dom_full ? {SEGS{1'b0}} : res_dom_done;
    end
  end

  // BUSY AND COUNTS
  // Counts step one cycle after their event to keep the 32-bit carry off the
  // handshake inputs.
  reg rts_slice_evt_q;
  reg rts_preempt_evt_q;

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rts_busy_q        <= 1'b0;
      rts_slice_evt_q   <= 1'b0;
      rts_preempt_evt_q <= 1'b0;
      rts_last_res_q    <= {MB_RES_W{1'b0}};
      rts_last_item_q   <= {ITEM_W{1'b0}};
      rts_last_valid_q  <= 1'b0;
    end else begin
      if (rts_gnt_i) begin
        rts_busy_q <= 1'b1;
      end else if (rts_done_i) begin
        rts_busy_q <= 1'b0;
      end
      rts_slice_evt_q   <= rts_gnt_i;
      rts_preempt_evt_q <= rts_done_i && (rts_result_i[MB_RES_ST+:3] == MB_ST_ABORTED);
      if (rts_done_i) begin
        rts_last_res_q   <= rts_result_i;
        rts_last_item_q  <= rts_item_q;
        rts_last_valid_q <= 1'b1;
      end
    end
  end

  wire [CNT_W-1:0] rts_slices;
  wire [CNT_W-1:0] rts_preempts;

  mb_rts_count #(
      .WIDTH(CNT_W)
  ) u_slice_count (
      .clk    (clk),
      .rst_n  (rst_clk_n),
      .step_i (rts_slice_evt_q),
      .count_o(rts_slices)
  );

  mb_rts_count #(
      .WIDTH(CNT_W)
  ) u_preempt_count (
      .clk    (clk),
      .rst_n  (rst_clk_n),
      .step_i (rts_preempt_evt_q),
      .count_o(rts_preempts)
  );

  // PRESCALER
  wire tick = sched_en_i && (rts_pre_q == {PRE_W{1'b0}});

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rts_pre_q <= PRESCALE_RESET;
    end else if (!sched_en_i || tick) begin
      rts_pre_q <= rts_prescale_q;
    end else begin
      rts_pre_q <= rts_pre_q - 1'b1;
    end
  end

  // AGES AND PERIOD MISSES
  // Misses leave in rotation after the last one reported, so none starves.
  wire [ITEMS-1:0] evt_above = rts_pend_q & ~((32'd2 << rts_evt_item_q) - 32'd1);
  wire [ITEM_W-1:0] evt_item = (|evt_above) ? lowest_item(evt_above) : lowest_item(rts_pend_q);
  wire evt_now = |rts_pend_q;
  wire [ITEMS-1:0] item_on = rts_item_en_q & ITEM_VALID;

  reg [AGE_W:0] age_inc;
  always @(*) begin
    rts_age_d  = rts_age_q;
    rts_late_d = rts_late_q;
    rts_pend_d = rts_pend_q;
    if (evt_now) begin
      rts_pend_d[evt_item] = 1'b0;
    end
    for (i = 0; i < ITEMS; i = i + 1) begin
      age_inc = {1'b0, rts_age_q[AGE_W*i+:AGE_W]} + 1'b1;
      if (!item_on[i]) begin
        rts_age_d[AGE_W*i+:AGE_W] = {AGE_W{1'b0}};
        rts_late_d[i] = 1'b0;
        rts_pend_d[i] = 1'b0;
      end else if (rts_restart_q[i]) begin
        rts_age_d[AGE_W*i+:AGE_W] = {AGE_W{1'b0}};
        rts_late_d[i] = 1'b0;
      end else if (tick) begin
        if ((rts_period_q != {AGE_W{1'b0}}) && (age_inc >= {1'b0, rts_period_q})) begin
          rts_age_d[AGE_W*i+:AGE_W] = {AGE_W{1'b0}};
          rts_late_d[i] = 1'b1;
          rts_pend_d[i] = 1'b1;
        end else if (rts_age_q[AGE_W*i+:AGE_W] != AGE_MAX) begin
          rts_age_d[AGE_W*i+:AGE_W] = age_inc[AGE_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rts_age_q      <= {AGE_W * ITEMS{1'b0}};
      rts_late_q     <= {ITEMS{1'b0}};
      rts_pend_q     <= {ITEMS{1'b0}};
      rts_evt_q      <= 1'b0;
      rts_cause_q    <= 1'b0;
      rts_evt_item_q <= {ITEM_W{1'b1}};
    end else begin
      rts_age_q   <= rts_age_d;
      rts_late_q  <= rts_late_d;
      rts_pend_q  <= rts_pend_d;
      rts_evt_q   <= evt_now;
      rts_cause_q <= evt_now || (|rts_late_d);
      if (evt_now) begin
        rts_evt_item_q <= evt_item;
      end
    end
  end

  // CONFIGURATION AND COVERED FLAGS
  wire [MEM_AW-1:0] words_wr = (rb_wdata_i[MEM_AW-1:0] == {MEM_AW{1'b0}}) ?
      {{(MEM_AW - 1) {1'b0}}, 1'b1} : rb_wdata_i[MEM_AW-1:0];
  wire cov_clr = bus_wr && (word == WORD_COVERED);

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rts_item_en_q  <= ITEM_VALID;
      rts_words_q    <= WORDS_RESET;
      rts_prescale_q <= PRESCALE_RESET;
      rts_period_q   <= PERIOD_RESET;
      rts_covered_q  <= {ITEMS{1'b0}};
    end else begin
      if (bus_wr && (word == WORD_ITEM_EN)) begin
        rts_item_en_q <= rb_wdata_i & ITEM_VALID;
      end
      if (bus_wr && (word == WORD_MEM_WORDS)) begin
        rts_words_q <= words_wr;
      end
      if (bus_wr && (word == WORD_PRESCALE)) begin
        rts_prescale_q <= rb_wdata_i[PRE_W-1:0];
      end
      if (bus_wr && (word == WORD_PERIOD)) begin
        rts_period_q <= rb_wdata_i[AGE_W-1:0];
      end
      rts_covered_q <= (rts_covered_q & ~(cov_clr ? rb_wdata_i : {ITEMS{1'b0}})) | rts_restart_q;
    end
  end

  // READ DATA
  always @(*) begin
    rts_rdata_d = 32'h0000_0000;
    if (word[9:2] == PAGE_DOM_STATE) begin
      if ({1'b0, word[1:0]} < NDOM[2:0]) begin
        rts_rdata_d[SEG_W-1:0] = rts_dom_seg_q[SEG_W*word[1:0]+:SEG_W];
        rts_rdata_d[4+:SEGS] = rts_dom_done_q[SEGS*word[1:0]+:SEGS];
        rts_rdata_d[16+:LANE_W] = lane_state_i[LANE_W*word[1:0]+:LANE_W];
      end
    end else if (word[9:5] == PAGE_AGE) begin
      rts_rdata_d[AGE_W-1:0] = rts_age_q[AGE_W*word[4:0]+:AGE_W];
    end else begin
      case (word)
        WORD_STATUS: begin
          rts_rdata_d[0] = sched_en_i;
          rts_rdata_d[1] = rts_win_i;
          rts_rdata_d[2] = rts_req_o;
          rts_rdata_d[3] = rts_busy_q;
          rts_rdata_d[8+:ITEM_W] = rts_item_q;
        end
        WORD_ITEM_EN:   rts_rdata_d = rts_item_en_q;
        WORD_MEM_WORDS: rts_rdata_d[MEM_AW-1:0] = rts_words_q;
        WORD_PRESCALE:  rts_rdata_d[PRE_W-1:0] = rts_prescale_q;
        WORD_PERIOD:    rts_rdata_d[AGE_W-1:0] = rts_period_q;
        WORD_LAST: begin
          rts_rdata_d[MB_RES_W-1:0] = rts_last_res_q;
          rts_rdata_d[24+:ITEM_W] = rts_last_item_q;
          rts_rdata_d[31] = rts_last_valid_q;
        end
        WORD_SLICES:    rts_rdata_d = rts_slices;
        WORD_PREEMPTS:  rts_rdata_d = rts_preempts;
        WORD_COVERED:   rts_rdata_d = rts_covered_q;
        WORD_LATE:      rts_rdata_d = rts_late_q;
        default:        rts_rdata_d = 32'h0000_0000;
      endcase
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rts_rdata_q    <= 32'h0000_0000;
      rts_rd_state_q <= 1'b0;
    end else begin
      rts_rd_state_q <= bus_state_rd;
      if (bus_rd) begin
        rts_rdata_q <= rts_rdata_d;
      end
    end
  end

  // The resume table answers from its own read flops, so a table read is
  // steered there in the response cycle.
  wire [31:0] state_word = {
    {(16 - MEM_AW) {1'b0}},
    ram_rdata[STATE_W-1:MEM_AW],
    {(16 - MEM_AW) {1'b0}},
    ram_rdata[MEM_AW-1:0]
  };

  assign rb_rdata_o = rts_rd_state_q ? state_word : rts_rdata_q;
  assign rb_err_o = 1'b0;

  // OUTPUTS
  assign rts_busy_o = rts_busy_q;
  // A request still waiting for its grant is withdrawn in the cycle the
  // window is seen closed, so the arbiter cannot start a slice after it.
  assign rts_req_o = rts_req_q && (go || rts_gnt_i || (rts_state_q != S_REQ));
  assign rts_eng_o = rts_eng_q;
  assign rts_mode_o = rts_mode_q;
  assign slice_dom_o = rts_dom_q;
  assign slice_seg_o = rts_seg_q;
  assign slice_mem_o = rts_mem_q;
  assign slice_words_o = {{(WORDS_W - MEM_AW) {1'b0}}, rts_slice_words_q};
  assign slice_addr_o = rts_addr_q;
  assign flt_evt_o = rts_evt_q;
  assign flt_cause_o = rts_cause_q;
  assign flt_code_o = MB_CODE_RTS_PERIOD;
  assign flt_item_o = {{(8 - ITEM_W) {1'b0}}, rts_evt_item_q};

endmodule
