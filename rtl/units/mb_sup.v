// Supply digest with ADC sequencing, ordered rail checks and background monitoring.
`include "mb_widths.vh"
module mb_sup #(
    parameter integer NRAIL = 8
) (
    input wire clk,
    input wire rst_clk_n,
    input wire rst_ret_clk_n,
    input wire frz,

    // register bus, window 3
    input  wire        rb_sel_i,
    input  wire [11:0] rb_addr_i,
    input  wire [31:0] rb_wdata_i,
    input  wire        rb_wr_i,
    input  wire        rb_rd_i,
    output reg  [31:0] rb_rdata_o,
    output wire        rb_err_o,

    // engine handshake
    input  wire                  start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The owner field does not change how rails are checked.
    input  wire [`MB_MODE_W-1:0] mode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  abort_i,
    output reg                   busy_o,
    output reg                   done_o,
    output reg  [ `MB_RES_W-1:0] result_o,

    // fault sources, bit 0 MB_SRC_SUP and bit 1 MB_SRC_SUP_CFG
    output reg  [             1:0] flt_evt_o,
    output wire [             1:0] flt_cause_o,
    output reg  [2*`MB_CODE_W-1:0] flt_code_o,
    output reg  [2*`MB_ITEM_W-1:0] flt_item_o,

    // ADC
    output reg  [ 2:0] adc_chan_o,
    output reg         adc_start_o,
    input  wire        adc_done_i,
    input  wire [11:0] adc_data_i
);

  // The shared include holds every unit's codes, most of them unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SIZES AND FIELDS
  localparam integer SAMPLE_W = 12;
  localparam integer SUM_W = SAMPLE_W + 1;
  localparam integer DEV_W = 12;
  localparam integer WIN_W = 10;
  localparam integer RAIL_W = 3;
  localparam integer RAIL_SLOTS = 1 << RAIL_W;
  localparam integer ORDER_LEN = 8;
  localparam integer ORDER_W = ORDER_LEN * RAIL_W;
  localparam integer COUNT_W = 4;
  localparam integer TIMEOUT_W = 16;
  localparam integer SAMPLES = 16;
  localparam [3:0] LAST_SAMPLE = 4'd15;
  localparam integer SORT_TAG_W = RAIL_W + 2;
  localparam integer DIV_TAG_W = SORT_TAG_W + SUM_W;
  localparam integer GUARD_W = 8;
  localparam [COUNT_W-1:0] COUNT_MAX = 4'd8;
  localparam [7:0] ITEM_CONFIG = 8'hFF;

  // RUN STATES
  localparam [1:0] RUN_IDLE = 2'd0;
  localparam [1:0] RUN_WAIT = 2'd1;  // for the monitor's conversion to end
  localparam [1:0] RUN_SAMPLE = 2'd2;
  localparam [1:0] RUN_DRAIN = 2'd3;

  // Next rail of the monitored set after the current one, wrapping around.
  function [RAIL_W-1:0] next_rail;
    input [NRAIL-1:0] mask;
    input [RAIL_W-1:0] current;
    integer offset;
    integer candidate;
    reg found;
    begin
      next_rail = current;
      found = 1'b0;
      for (offset = 1; offset <= NRAIL; offset = offset + 1) begin
        candidate = offset + {{(32 - RAIL_W) {1'b0}}, current};
        if (candidate >= NRAIL) candidate = candidate - NRAIL;
        if (!found && rail_bit(mask, candidate[RAIL_W:0])) begin
          next_rail = candidate[RAIL_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // Bit of a per-rail flag vector, zero for rails at or above NRAIL.
  function rail_bit;
    input [NRAIL-1:0] vector;
    input [RAIL_W:0] index;
    integer r;
    begin
      rail_bit = 1'b0;
      for (r = 0; r < NRAIL; r = r + 1) begin
        if (index == r[RAIL_W:0]) rail_bit = vector[r];
      end
    end
  endfunction

  // Same vector with one rail's flag replaced.
  function [NRAIL-1:0] rail_set;
    input [NRAIL-1:0] vector;
    input [RAIL_W-1:0] index;
    input value;
    integer r;
    begin
      rail_set = vector;
      for (r = 0; r < NRAIL; r = r + 1) begin
        if ({1'b0, index} == r[RAIL_W:0]) rail_set[r] = value;
      end
    end
  endfunction

  // SETTINGS FROM THE REGISTER WINDOW
  wire                              sup_mon_en;
  wire    [            ORDER_W-1:0] sup_order;
  wire    [            COUNT_W-1:0] sup_count;
  wire    [          TIMEOUT_W-1:0] sup_timeout_cfg;
  wire    [RAIL_SLOTS*SAMPLE_W-1:0] sup_nom_all;
  wire    [   RAIL_SLOTS*WIN_W-1:0] sup_win_all;
  wire    [   RAIL_SLOTS*WIN_W-1:0] sup_hyst_all;
  wire    [  RAIL_SLOTS*RAIL_W-1:0] sup_parent_all;
  wire    [              NRAIL-1:0] sup_noparent;

  // RAIL STATE
  reg     [              NRAIL-1:0] sup_out_q;  // retained through warm reset
  reg     [              NRAIL-1:0] sup_passed_q;
  reg     [              NRAIL-1:0] sup_stale_q;  // timed out after its measurement launched

  // RUN
  reg     [                    1:0] sup_run_st_q;
  reg     [            ORDER_W-1:0] sup_run_order_q;
  reg     [            COUNT_W-1:0] sup_run_count_q;
  reg     [             RAIL_W-1:0] sup_run_index_q;
  reg                               sup_found_q;
  reg     [                    2:0] sup_found_status_q;
  reg     [                    7:0] sup_found_code_q;
  reg     [                    7:0] sup_found_item_q;
  reg     [                    2:0] sup_last_status_q;
  reg     [                    7:0] sup_last_code_q;
  reg     [                    7:0] sup_last_item_q;

  // MONITOR
  reg                               sup_mon_armed_q;
  reg     [              NRAIL-1:0] sup_mon_mask_q;
  reg     [             RAIL_W-1:0] sup_mon_rail_q;
  reg                               sup_to_pending_q;
  reg                               sup_to_emit;
  reg     [             RAIL_W-1:0] sup_to_rail_q;

  // CONVERSION
  reg                               sup_conv_q;
  reg                               sup_conv_run_q;  // the run owns the conversion in flight
  reg     [          TIMEOUT_W-1:0] sup_conv_timer_q;
  reg     [          TIMEOUT_W-1:0] sup_conv_limit_q;
  reg     [            GUARD_W-1:0] sup_guard_q;  // quiet time after reset

  // SAMPLE BUFFER
  reg     [   SAMPLES*SAMPLE_W-1:0] sup_samples_q;
  reg     [                    3:0] sup_sample_count_q;
  reg                               sup_launch_q;
  reg     [         SORT_TAG_W-1:0] sup_launch_tag_q;
  reg                               sup_cause_q;

  // DECODE
  wire                              sup_start;
  wire                              sup_mon_go;
  wire                              sup_run_issue;
  wire                              sup_mon_issue;
  wire                              sup_issue;
  wire    [             RAIL_W-1:0] sup_run_rail;
  wire                              sup_run_last;
  wire                              sup_done_ok;
  wire                              sup_timeout;
  wire                              sup_take_run;
  wire                              sup_take_mon;
  wire                              sup_take;
  wire                              sup_rail_full;
  wire                              sup_pipe_busy;
  wire                              sup_finish;
  reg                               sup_order_bad;
  integer                           entry;

  assign sup_start = start_i && !busy_o;

  // ORDER ENTRY
  assign sup_run_rail = sup_run_order_q[sup_run_index_q*RAIL_W+:RAIL_W];
  assign sup_run_last = ({1'b0, sup_run_index_q} == (sup_run_count_q - 1'b1));

  always @(*) begin
    sup_order_bad = (sup_run_count_q == {COUNT_W{1'b0}}) || (sup_run_count_q > COUNT_MAX);
    for (entry = 0; entry < ORDER_LEN; entry = entry + 1) begin
      if ((entry < sup_run_count_q) &&
          ({1'b0, sup_run_order_q[entry*RAIL_W+:RAIL_W]} >= NRAIL[RAIL_W:0])) begin
        sup_order_bad = 1'b1;
      end
    end
  end

  // CONVERSION CONTROL
  assign sup_mon_go = sup_mon_armed_q && sup_mon_en && (sup_run_st_q == RUN_IDLE) &&
                      !start_i && (sup_mon_mask_q != {NRAIL{1'b0}}) && !frz;
  assign sup_run_issue = (sup_run_st_q == RUN_SAMPLE) && !sup_conv_q && !abort_i && !frz &&
                         !sup_found_q && (sup_guard_q == {GUARD_W{1'b0}});
  assign sup_mon_issue = sup_mon_go && !sup_conv_q && (sup_guard_q == {GUARD_W{1'b0}});
  assign sup_issue = sup_run_issue || sup_mon_issue;

  // A done in the start cycle cannot belong to this conversion, so only a stale one is dropped.
  assign sup_done_ok = sup_conv_q && adc_done_i && !adc_start_o;
  assign sup_timeout = sup_conv_q && !sup_done_ok && (sup_conv_timer_q == sup_conv_limit_q);
  assign sup_take_run = sup_done_ok && sup_conv_run_q && (sup_run_st_q == RUN_SAMPLE);
  assign sup_take_mon = sup_done_ok && !sup_conv_run_q && sup_mon_go;
  assign sup_take = sup_take_run || sup_take_mon;
  assign sup_rail_full = (sup_sample_count_q == LAST_SAMPLE);

  // A conversion started before a warm reset may still be answered, so wait that long first.
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      sup_guard_q <= {GUARD_W{1'b1}};
    end else if (sup_guard_q != {GUARD_W{1'b0}}) begin
      sup_guard_q <= sup_guard_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      adc_start_o      <= 1'b0;
      adc_chan_o       <= 3'd0;
      sup_conv_q       <= 1'b0;
      sup_conv_run_q   <= 1'b0;
      sup_conv_timer_q <= {TIMEOUT_W{1'b0}};
      sup_conv_limit_q <= {TIMEOUT_W{1'b0}};
    end else begin
      adc_start_o <= sup_issue;
      if (sup_issue) begin
        adc_chan_o       <= sup_run_issue ? sup_run_rail : sup_mon_rail_q;
        sup_conv_q       <= 1'b1;
        sup_conv_run_q   <= sup_run_issue;
        sup_conv_timer_q <= {TIMEOUT_W{1'b0}};
        sup_conv_limit_q <= sup_timeout_cfg;
      end else if (sup_done_ok || sup_timeout) begin
        sup_conv_q <= 1'b0;
      end else if (sup_conv_q) begin
        sup_conv_timer_q <= sup_conv_timer_q + 1'b1;
      end
    end
  end

  // SAMPLE BUFFER
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      sup_sample_count_q <= 4'd0;
      sup_launch_q       <= 1'b0;
      sup_launch_tag_q   <= {SORT_TAG_W{1'b0}};
    end else begin
      sup_launch_q <= sup_take && sup_rail_full;
      if (sup_take) begin
        sup_sample_count_q <= sup_sample_count_q + 1'b1;
        if (sup_rail_full) begin
          sup_launch_tag_q <= {sup_take_run, adc_chan_o, sup_take_run && sup_run_last};
        end
      end else if (sup_start || sup_finish || sup_timeout ||
                   ((sup_run_st_q == RUN_IDLE) && !sup_mon_go)) begin
        sup_sample_count_q <= 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (sup_take) begin
      sup_samples_q <= {sup_samples_q[(SAMPLES-1)*SAMPLE_W-1:0], adc_data_i};
    end
  end

  // MEDIAN AND DEVIATION
  wire                  sort_valid;
  wire [     SUM_W-1:0] sort_sum;
  wire [SORT_TAG_W-1:0] sort_tag;
  wire                  sort_busy;
  wire [    RAIL_W-1:0] sort_rail;
  wire                  div_valid;
  wire [     DEV_W-1:0] div_dev;
  wire [ DIV_TAG_W-1:0] div_tag;
  wire                  div_busy;

  mb_sup_sort16 #(
      .SAMPLE_W(SAMPLE_W),
      .TAG_W   (SORT_TAG_W)
  ) u_sort (
      .clk      (clk),
      .rst_n    (rst_clk_n),
      .valid_i  (sup_launch_q),
      .samples_i(sup_samples_q),
      .tag_i    (sup_launch_tag_q),
      .valid_o  (sort_valid),
      .sum_o    (sort_sum),
      .tag_o    (sort_tag),
      .busy_o   (sort_busy)
  );

  assign sort_rail = sort_tag[RAIL_W:1];

  mb_sup_div #(
      .SAMPLE_W(SAMPLE_W),
      .DEV_W   (DEV_W),
      .TAG_W   (DIV_TAG_W)
  ) u_div (
      .clk    (clk),
      .rst_n  (rst_clk_n),
      .valid_i(sort_valid),
      .sum_i  (sort_sum),
      .nom_i  (sup_nom_all[sort_rail*SAMPLE_W+:SAMPLE_W]),
      .tag_i  ({sort_sum, sort_tag}),
      .valid_o(div_valid),
      .dev_o  (div_dev),
      .tag_o  (div_tag),
      .busy_o (div_busy)
  );

  assign sup_pipe_busy = sup_launch_q || sort_busy || div_busy;

  // EVALUATION
  wire                eval_run;
  wire [  RAIL_W-1:0] eval_rail;
  wire                eval_last;
  wire [   SUM_W-1:0] eval_sum;
  wire                eval_negative;
  wire [   DEV_W-2:0] eval_magnitude;
  wire [SAMPLE_W-1:0] eval_nom;
  wire [   WIN_W-1:0] eval_window;
  wire [   WIN_W-1:0] eval_hyst;
  wire [  RAIL_W-1:0] eval_parent;
  wire                eval_parent_ok;
  wire                eval_cfg_bad;
  wire                eval_beyond;
  wire [   WIN_W-1:0] eval_return_limit;
  wire                eval_mon_out;
  wire                eval_run_take;
  wire                eval_stale;
  wire [         7:0] eval_code;

  assign eval_run = div_tag[SORT_TAG_W-1];
  assign eval_rail = div_tag[RAIL_W:1];
  assign eval_last = div_tag[0];
  assign eval_sum = div_tag[DIV_TAG_W-1:SORT_TAG_W];
  assign eval_negative = div_dev[DEV_W-1];
  assign eval_magnitude = eval_negative ? (~div_dev[DEV_W-2:0] + 1'b1) : div_dev[DEV_W-2:0];
  assign eval_nom = sup_nom_all[eval_rail*SAMPLE_W+:SAMPLE_W];
  assign eval_window = sup_win_all[eval_rail*WIN_W+:WIN_W];
  assign eval_hyst = sup_hyst_all[eval_rail*WIN_W+:WIN_W];
  assign eval_parent = sup_parent_all[eval_rail*RAIL_W+:RAIL_W];
  assign eval_parent_ok = rail_bit(
      sup_noparent, {1'b0, eval_rail}
  ) || rail_bit(
      sup_passed_q, {1'b0, eval_parent}
  );
  assign eval_cfg_bad = (eval_nom == {SAMPLE_W{1'b0}}) || !eval_parent_ok;
  assign eval_beyond = (eval_magnitude > {1'b0, eval_window});
  assign eval_return_limit = (eval_window > eval_hyst) ? (eval_window - eval_hyst) : {WIN_W{1'b0}};
  assign eval_mon_out = rail_bit(
      sup_out_q, {1'b0, eval_rail}
  ) ? (eval_magnitude > {1'b0, eval_return_limit}) : eval_beyond;
  assign eval_run_take = div_valid && eval_run && (sup_run_st_q != RUN_IDLE) && !sup_found_q;
  assign eval_stale = rail_bit(sup_stale_q, {1'b0, eval_rail});
  assign eval_code = eval_negative ? MB_CODE_SUP_LOW : MB_CODE_SUP_HIGH;

  // RUN CONTROL
  assign sup_finish = (sup_run_st_q == RUN_DRAIN) && !sup_conv_q && !sup_pipe_busy;

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      sup_run_st_q       <= RUN_IDLE;
      sup_run_order_q    <= {ORDER_W{1'b0}};
      sup_run_count_q    <= {COUNT_W{1'b0}};
      sup_run_index_q    <= {RAIL_W{1'b0}};
      sup_found_q        <= 1'b0;
      sup_found_status_q <= MB_ST_NOT_RUN;
      sup_found_code_q   <= MB_CODE_NONE;
      sup_found_item_q   <= 8'h00;
      sup_passed_q       <= {NRAIL{1'b0}};
    end else begin
      case (sup_run_st_q)
        RUN_IDLE: begin
          if (sup_start) begin
            sup_run_st_q    <= RUN_WAIT;
            sup_run_order_q <= sup_order;
            sup_run_count_q <= sup_count;
            sup_found_q     <= 1'b0;
            sup_passed_q    <= {NRAIL{1'b0}};
          end
        end
        RUN_WAIT: begin
          if (abort_i || frz) begin
            sup_run_st_q <= RUN_DRAIN;
          end else if (!sup_conv_q) begin
            sup_run_index_q <= {RAIL_W{1'b0}};
            if (sup_order_bad) begin
              sup_run_st_q       <= RUN_DRAIN;
              sup_found_q        <= 1'b1;
              sup_found_status_q <= MB_ST_FAIL;
              sup_found_code_q   <= MB_CODE_SUP_CFG;
              sup_found_item_q   <= ITEM_CONFIG;
            end else begin
              sup_run_st_q <= RUN_SAMPLE;
            end
          end
        end
        RUN_SAMPLE: begin
          if (abort_i || frz || sup_found_q) begin
            sup_run_st_q <= RUN_DRAIN;
          end else if (sup_timeout && sup_conv_run_q) begin
            sup_run_st_q       <= RUN_DRAIN;
            sup_found_q        <= 1'b1;
            sup_found_status_q <= MB_ST_FAIL;
            sup_found_code_q   <= MB_CODE_SUP_ADC_TO;
            sup_found_item_q   <= {{(8 - RAIL_W) {1'b0}}, adc_chan_o};
          end else if (sup_take_run && sup_rail_full) begin
            if (sup_run_last) begin
              sup_run_st_q <= RUN_DRAIN;
            end else begin
              sup_run_index_q <= sup_run_index_q + 1'b1;
            end
          end
        end
        default: begin
          if (sup_finish) begin
            sup_run_st_q <= RUN_IDLE;
          end
        end
      endcase

      // Evaluations come back in order, so an earlier rail's failure replaces a later timeout.
      if (eval_run_take ||
          (div_valid && eval_run && sup_found_q && (sup_found_code_q == MB_CODE_SUP_ADC_TO))) begin
        if (eval_cfg_bad) begin
          sup_found_q        <= 1'b1;
          sup_found_status_q <= MB_ST_FAIL;
          sup_found_code_q   <= MB_CODE_SUP_CFG;
          sup_found_item_q   <= {{(8 - RAIL_W) {1'b0}}, eval_rail};
        end else if (eval_beyond) begin
          sup_found_q        <= 1'b1;
          sup_found_status_q <= MB_ST_FAIL;
          sup_found_code_q   <= eval_code;
          sup_found_item_q   <= {{(8 - RAIL_W) {1'b0}}, eval_rail};
        end else begin
          sup_passed_q <= rail_set(sup_passed_q, eval_rail, 1'b1);
          if (eval_last) begin
            sup_found_q        <= 1'b1;
            sup_found_status_q <= MB_ST_PASS;
            sup_found_code_q   <= MB_CODE_NONE;
            sup_found_item_q   <= 8'h00;
          end
        end
      end
    end
  end

  // ENGINE HANDSHAKE AND RESULT
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      busy_o            <= 1'b0;
      done_o            <= 1'b0;
      result_o          <= {MB_RES_W{1'b0}};
      sup_last_status_q <= MB_ST_NOT_RUN;
      sup_last_code_q   <= MB_CODE_NONE;
      sup_last_item_q   <= 8'h00;
    end else begin
      done_o <= 1'b0;
      if (sup_start) begin
        busy_o            <= 1'b1;
        sup_last_status_q <= MB_ST_NOT_RUN;
        sup_last_code_q   <= MB_CODE_NONE;
        sup_last_item_q   <= 8'h00;
      end else if (done_o) begin
        busy_o <= 1'b0;
      end
      if (sup_finish) begin
        done_o <= 1'b1;
        if (sup_found_q) begin
          result_o <= {sup_found_status_q, MB_UNIT_SUP, sup_found_code_q, sup_found_item_q};
          sup_last_status_q <= sup_found_status_q;
          sup_last_code_q <= sup_found_code_q;
          sup_last_item_q <= sup_found_item_q;
        end else begin
          result_o          <= {MB_ST_ABORTED, MB_UNIT_SUP, MB_CODE_NONE, 8'h00};
          sup_last_status_q <= MB_ST_ABORTED;
        end
      end
    end
  end

  // MONITOR STATE
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      sup_mon_armed_q  <= 1'b0;
      sup_mon_mask_q   <= {NRAIL{1'b0}};
      sup_mon_rail_q   <= {RAIL_W{1'b0}};
      sup_to_pending_q <= 1'b0;
      sup_to_rail_q    <= {RAIL_W{1'b0}};
    end else begin
      if (sup_finish && sup_found_q && (sup_found_status_q == MB_ST_PASS)) begin
        sup_mon_armed_q <= 1'b1;
        sup_mon_mask_q  <= sup_passed_q;
        sup_mon_rail_q  <= next_rail(sup_passed_q, NRAIL[RAIL_W-1:0] - 1'b1);
      end else if ((sup_take_mon && sup_rail_full) || (sup_timeout && !sup_conv_run_q)) begin
        sup_mon_rail_q <= next_rail(sup_mon_mask_q, sup_mon_rail_q);
      end

      if (sup_timeout && !sup_conv_run_q) begin
        sup_to_pending_q <= 1'b1;
        sup_to_rail_q    <= adc_chan_o;
      end else if (sup_to_emit) begin
        sup_to_pending_q <= 1'b0;
      end
    end
  end

  // FAULT EVENTS
  reg [1:0] flt_evt_d;
  reg [7:0] flt_sup_code_d;
  reg [7:0] flt_sup_item_d;
  reg [NRAIL-1:0] sup_out_d;

  // A timed-out rail counts as out until a measurement started after the
  // timeout finds it back. An evaluation still in the pipeline at the
  // timeout is older, so it may not bring the rail back.
  always @(*) begin
    sup_out_d = sup_out_q;
    if (div_valid && !frz) begin
      if (!eval_run) begin
        sup_out_d = rail_set(sup_out_q, eval_rail, eval_mon_out || eval_stale);
      end else if (!eval_cfg_bad) begin
        sup_out_d = rail_set(sup_out_q, eval_rail, eval_beyond || eval_stale);
      end
    end
    if (sup_timeout) begin
      sup_out_d = rail_set(sup_out_d, adc_chan_o, 1'b1);
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      sup_stale_q <= {NRAIL{1'b0}};
    end else if (sup_timeout) begin
      sup_stale_q <= rail_set(sup_stale_q, adc_chan_o, 1'b1);
    end else if (sup_launch_q) begin
      sup_stale_q <= rail_set(sup_stale_q, sup_launch_tag_q[RAIL_W:1], 1'b0);
    end
  end

  always @(*) begin
    flt_evt_d      = 2'b00;
    sup_to_emit    = 1'b0;
    flt_sup_code_d = MB_CODE_NONE;
    flt_sup_item_d = 8'h00;
    if (sup_finish && sup_found_q && (sup_found_status_q == MB_ST_FAIL)) begin
      if (sup_found_code_q == MB_CODE_SUP_CFG) begin
        flt_evt_d[1] = 1'b1;
      end else begin
        flt_evt_d[0]   = 1'b1;
        flt_sup_code_d = sup_found_code_q;
        flt_sup_item_d = sup_found_item_q;
      end
    end else if (div_valid && !eval_run && eval_mon_out && !rail_bit(
            sup_out_q, {1'b0, eval_rail}
        )) begin
      flt_evt_d[0]   = 1'b1;
      flt_sup_code_d = eval_code;
      flt_sup_item_d = {{(8 - RAIL_W) {1'b0}}, eval_rail};
    end else if (sup_to_pending_q) begin
      sup_to_emit    = 1'b1;
      flt_evt_d[0]   = 1'b1;
      flt_sup_code_d = MB_CODE_SUP_ADC_TO;
      flt_sup_item_d = {{(8 - RAIL_W) {1'b0}}, sup_to_rail_q};
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      flt_evt_o  <= 2'b00;
      flt_code_o <= 16'h0000;
      flt_item_o <= 16'h0000;
    end else begin
      flt_evt_o <= flt_evt_d;
      if (flt_evt_d[0]) begin
        flt_code_o[7:0] <= flt_sup_code_d;
        flt_item_o[7:0] <= flt_sup_item_d;
      end
      if (flt_evt_d[1]) begin
        flt_code_o[15:8] <= MB_CODE_SUP_CFG;
        flt_item_o[15:8] <= sup_found_item_q;
      end
    end
  end

  assign flt_cause_o = {flt_evt_o[1], sup_cause_q};

  // RETAINED WINDOW STATE
  // The cause is retained with the flags so that it does not drop while a
  // warm reset holds the rest of the unit.
  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      sup_out_q   <= {NRAIL{1'b0}};
      sup_cause_q <= 1'b0;
    end else begin
      sup_out_q   <= sup_out_d;
      sup_cause_q <= (|sup_out_d) || flt_evt_d[0];
    end
  end

  // REGISTER WINDOW
  mb_sup_regs #(
      .NRAIL     (NRAIL),
      .RAIL_SLOTS(RAIL_SLOTS),
      .RAIL_W    (RAIL_W),
      .SAMPLE_W  (SAMPLE_W),
      .SUM_W     (SUM_W),
      .DEV_W     (DEV_W),
      .WIN_W     (WIN_W),
      .ORDER_W   (ORDER_W),
      .COUNT_W   (COUNT_W),
      .TIMEOUT_W (TIMEOUT_W)
  ) u_regs (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .rb_sel_i     (rb_sel_i),
      .rb_addr_i    (rb_addr_i),
      .rb_wdata_i   (rb_wdata_i),
      .rb_wr_i      (rb_wr_i),
      .rb_rd_i      (rb_rd_i),
      .rb_rdata_o   (rb_rdata_o),
      .rb_err_o     (rb_err_o),
      .busy_i       (busy_o),
      .mon_active_i (sup_mon_go),
      .out_i        (sup_out_q),
      .passed_i     (sup_passed_q),
      .mon_mask_i   (sup_mon_mask_q),
      .last_status_i(sup_last_status_q),
      .last_code_i  (sup_last_code_q),
      .last_item_i  (sup_last_item_q),
      .meas_valid_i (div_valid),
      .meas_rail_i  (eval_rail),
      .meas_sum_i   (eval_sum),
      .meas_dev_i   (div_dev),
      .mon_en_o     (sup_mon_en),
      .order_o      (sup_order),
      .count_o      (sup_count),
      .timeout_o    (sup_timeout_cfg),
      .nom_o        (sup_nom_all),
      .win_o        (sup_win_all),
      .hyst_o       (sup_hyst_all),
      .parent_o     (sup_parent_all),
      .noparent_o   (sup_noparent)
  );

endmodule
