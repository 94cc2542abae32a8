// Logic self-test engine: interval records, segments, run modes and exit path.
module mb_lbist #(
    parameter integer NDOM   = 4,
    parameter integer NCHAIN = 64
) (
    input  wire                   clk,
    input  wire                   rst_clk_n,
    input  wire                   rst_ret_clk_n,
    input  wire                   frz,
    // register windows 6 and 7
    input  wire [            1:0] rb_sel_i,
    input  wire [           11:0] rb_addr_i,
    input  wire [           31:0] rb_wdata_i,
    input  wire                   rb_wr_i,
    input  wire                   rb_rd_i,
    output wire [           31:0] lb_rb_rdata_o,
    output wire                   lb_rb_err_o,
    output wire [           31:0] pm_rb_rdata_o,
    output wire                   pm_rb_err_o,
    // engine handshake
    input  wire                   start_i,
    input  wire [            7:0] mode_i,
    input  wire                   abort_i,
    output wire                   busy_o,
    output wire                   done_o,
    output wire [           22:0] result_o,
    // slices
    input  wire [            1:0] slice_dom_i,
    input  wire [            1:0] slice_seg_i,
    output wire [    10*NDOM-1:0] lane_state_o,
    output wire [            3:0] svc_mask_o,
    // fault sources LOGIC, LOGIC_CFG, SELFCHK
    output wire [            2:0] flt_evt_o,
    output wire [            2:0] flt_cause_o,
    output wire [           23:0] flt_code_o,
    output wire [           23:0] flt_item_o,
    // scan and isolation
    output wire [NDOM*NCHAIN-1:0] scan_in_o,
    input  wire [NDOM*NCHAIN-1:0] scan_out_i,
    output wire [       NDOM-1:0] scan_en_o,
    output wire [     2*NDOM-1:0] cg_en_o,
    output wire [       NDOM-1:0] test_mode_o,
    output wire [       NDOM-1:0] iso_req_o,
    input  wire [       NDOM-1:0] iso_ack_i,
    output wire [       NDOM-1:0] clamp_o,
    output wire [       NDOM-1:0] dom_rst_n_o
);

  // Shared includes carry more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  `include "mb_lbist_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STATES
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_CLEAN = 5'd1;
  localparam [4:0] S_CHECK = 5'd2;
  localparam [4:0] S_SELF = 5'd3;
  localparam [4:0] S_SELF_WAIT = 5'd4;
  localparam [4:0] S_ISO = 5'd5;
  localparam [4:0] S_SEG = 5'd6;
  localparam [4:0] S_SEG_WAIT = 5'd7;
  localparam [4:0] S_FETCH = 5'd8;
  localparam [4:0] S_REC = 5'd9;
  localparam [4:0] S_MASK_WAIT = 5'd10;
  localparam [4:0] S_SHIFT = 5'd11;
  localparam [4:0] S_CAP = 5'd12;
  localparam [4:0] S_DRAIN = 5'd13;
  localparam [4:0] S_CMP_WAIT = 5'd14;
  localparam [4:0] S_COMMIT = 5'd15;
  localparam [4:0] S_EXIT = 5'd16;
  localparam [4:0] S_EXIT_WAIT = 5'd17;
  localparam [4:0] S_DONE = 5'd18;

  // RUN MODES
  localparam [1:0] RUN_RESTART = 2'd0;
  localparam [1:0] RUN_CONTINUE = 2'd1;
  localparam [1:0] RUN_PRELOAD = 2'd2;

  // PM OPERATIONS
  localparam [2:0] OP_SEED = 3'd1;
  localparam [2:0] OP_MASK = 3'd2;
  localparam [2:0] OP_CMP = 3'd3;
  localparam [2:0] OP_SELF = 3'd4;
  localparam [2:0] OP_RESUME = 3'd5;

  localparam integer RECORDS = 64;
  localparam integer REC_AW = 6;
  localparam integer DRAIN_CYCLES = 3;
  localparam integer PAIRS = (NDOM + 1) / 2;

  // REGISTERS
  wire [      11:0] lb_seg_mask_q;
  wire [      13:0] lb_run_cfg_q;
  wire [      31:0] lb_timeout_q;
  wire [      15:0] lb_iso_timeout_q;
  wire [       4:0] lb_dom_rst_q;
  wire [8*NDOM-1:0] lb_chain_len_q;
  wire [      63:0] lb_seg_desc_q;
  wire              lb_st_done;
  wire              lb_rec_we;
  wire              lb_rec_rd;
  wire [       5:0] lb_rec_waddr;

  wire [       3:0] lb_mask_post = lb_seg_mask_q[3:0];
  wire [       3:0] lb_mask_service = lb_seg_mask_q[7:4];
  wire [       3:0] lb_mask_sw = lb_seg_mask_q[11:8];

  assign svc_mask_o = lb_mask_service;
  wire [       3:0] lb_cfg_domains = lb_run_cfg_q[3:0];
  wire [       7:0] lb_cfg_intervals = lb_run_cfg_q[11:4];
  wire [       1:0] lb_cfg_preload = lb_run_cfg_q[13:12];

  // RUN STATE
  reg  [       4:0] lb_state_q;
  reg  [       1:0] lb_owner_q;
  reg  [       1:0] lb_run_mode_q;
  reg               lb_diag_q;
  reg               lb_flip_q;
  reg               lb_self_q;
  reg  [       1:0] lb_slice_dom_q;
  reg  [       1:0] lb_slice_seg_q;
  reg  [  NDOM-1:0] lb_dom_run_q;
  reg               lb_pair_q;
  reg  [       3:0] lb_mask_q;
  reg  [       1:0] lb_seg_q;
  reg  [       5:0] lb_off_q;
  reg  [       5:0] lb_seg_start_q;
  reg  [       6:0] lb_seg_count_q;
  reg  [       7:0] lb_int_run_q;
  reg  [       7:0] lb_int_limit_q;
  reg  [      15:0] lb_patterns_q;
  reg  [      15:0] lb_pat_done_q;
  reg  [       2:0] lb_pre_q;
  reg  [       2:0] lb_post_q;
  reg               lb_loc_q;
  reg               lb_lp_q;
  reg  [       1:0] lb_xsel_q;
  reg               lb_load_q;
  reg               lb_pass_q;
  reg  [       7:0] lb_count_q;
  reg  [       4:0] lb_cap_q;
  reg  [       7:0] lb_lmax_m1_q;
  reg  [      31:0] lb_tmo_q;
  reg               lb_exit_next_q;
  reg               lb_busy_q;
  reg               lb_done_q;
  reg  [       2:0] lb_res_status_q;
  reg  [       7:0] lb_res_code_q;
  reg  [       7:0] lb_res_item_q;
  reg  [      22:0] lb_result_q;
  reg  [       2:0] lb_evt_q;
  reg  [      23:0] lb_evt_code_q;
  reg  [      23:0] lb_evt_item_q;

  // LANE RESUME STATE
  reg  [2*NDOM-1:0] lb_lane_seg_q;
  reg  [6*NDOM-1:0] lb_lane_off_q;
  reg  [2*NDOM-1:0] lb_lane_own_q;

  // PM INTERFACE
  reg               pm_req_q;
  reg  [       2:0] pm_op_q;
  reg  [  NDOM-1:0] lb_restore_q;
  reg  [  NDOM-1:0] lb_save_q;
  wire              pm_ack;
  wire              pm_fail;
  wire [       1:0] pm_fail_dom;
  wire [      15:0] pm_seed_zero;

  // TIMELINE OUTPUTS
  reg  [  NDOM-1:0] lb_scan_en_q;
  reg  [2*NDOM-1:0] lb_cg_en_q;
  reg  [2*NDOM-1:0] lb_shift_d;
  reg  [  NDOM-1:0] lb_scan_en_d;
  reg  [2*NDOM-1:0] lb_cg_en_d;

  // ISOLATION
  wire [  NDOM-1:0] lb_iso_ready;
  wire [  NDOM-1:0] lb_iso_idle;
  wire [  NDOM-1:0] lb_iso_err;
  wire [  NDOM-1:0] lb_iso_run;

  // CONTROL MEMORY
  wire [      31:0] lb_rec_rdata;
  wire              lb_rec_issue = (lb_state_q == S_FETCH) && !lb_rec_rd;
  wire [       5:0] lb_rec_addr = lb_seg_start_q + lb_off_q;
  wire              lb_mode_unused = mode_i[7];  // reserved mode bit

  mb_ram_rf #(
      .WIDTH (32),
      .DEPTH (RECORDS),
      .ADDR_W(REC_AW),
      .INIT  (MB_LB_RECORD_INIT)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_clk_n),
      .we_i   (lb_rec_we),
      .waddr_i(lb_rec_waddr),
      .wdata_i(rb_wdata_i),
      .re_i   (lb_rec_rd || lb_rec_issue),
      .raddr_i(lb_rec_rd ? lb_rec_waddr : lb_rec_addr),
      .rdata_o(lb_rec_rdata)
  );

  // RECORD FIELDS
  wire [15:0] lb_rec_patterns = lb_rec_rdata[15:0];
  wire [ 2:0] lb_rec_pre = lb_rec_rdata[18:16];
  wire [ 2:0] lb_rec_post = lb_rec_rdata[21:19];
  wire        lb_rec_loc = lb_rec_rdata[24];
  wire        lb_rec_lp = lb_rec_rdata[25];
  wire [ 1:0] lb_rec_xsel = lb_rec_rdata[23:22];

  // DOMAIN AND SEGMENT HELPERS
  function automatic [1:0] first_seg;
    input [3:0] mask;
    begin
      casez (mask)
        4'b???1: first_seg = 2'd0;
        4'b??10: first_seg = 2'd1;
        4'b?100: first_seg = 2'd2;
        default: first_seg = 2'd3;
      endcase
    end
  endfunction

  function automatic [2:0] count_ones;
    input [3:0] bits;
    begin
      count_ones = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
    end
  endfunction

  reg [3:0] lb_next_pair;
  reg [3:0] lb_valid_dom;
  reg [3:0] lb_slice_onehot;
  reg [3:0] lb_above_seg;
  integer k;

  always @(*) begin
    lb_valid_dom = 4'd0;
    lb_valid_dom[NDOM-1:0] = {NDOM{1'b1}};
    lb_next_pair = 4'b1100 & lb_valid_dom;
    lb_slice_onehot = 4'd1 << lb_slice_dom_q;
    for (k = 0; k < 4; k = k + 1) begin
      lb_above_seg[k] = lb_mask_q[k] && (k > lb_seg_q);
    end
  end

  wire [     1:0] lb_first_dom = first_seg(lb_cfg_domains);  // lowest domain of the set
  wire [     1:0] lb_next_seg = first_seg(lb_above_seg);
  wire            lb_mask_end = (lb_above_seg == 4'd0);
  wire [     1:0] lb_wrap_seg = (lb_mask_q == 4'd0) ? lb_seg_q : first_seg(lb_mask_q);

  // CONFIGURATION CHECK
  reg  [     7:0] lb_chk_code;
  reg  [NDOM-1:0] lb_chk_doms;
  reg  [     3:0] lb_chk_mask;
  reg  [     1:0] lb_chk_seg;
  reg  [     5:0] lb_chk_off;
  reg  [     1:0] lb_lane_seg_a;
  reg  [     5:0] lb_lane_off_a;
  reg  [     1:0] lb_lane_own_a;
  reg  [     1:0] lb_lane_seg_b;
  reg  [     5:0] lb_lane_off_b;
  reg  [     1:0] lb_lane_own_b;
  reg  [     1:0] lb_second_dom;
  reg  [     3:0] lb_dom_set;
  reg  [     7:0] lb_chk_item;
  reg  [     3:0] lb_chk_loads;  // segments that start from their seed
  reg  [     3:0] lb_seed_doms;
  reg  [     3:0] lb_seed_bad;
  wire            lb_dom_unused = |{lb_next_pair, lb_dom_set};  // upper domains of the small build

  always @(*) begin
    lb_dom_set = 4'd0;
    lb_second_dom = lb_first_dom;
    for (k = 0; k < 4; k = k + 1) begin
      if (lb_cfg_domains[k] && (k[1:0] != lb_first_dom)) begin
        lb_second_dom = k[1:0];
      end
    end
    lb_lane_seg_a = lb_lane_seg_q[2*lb_first_dom+:2];
    lb_lane_off_a = lb_lane_off_q[6*lb_first_dom+:6];
    lb_lane_own_a = lb_lane_own_q[2*lb_first_dom+:2];
    lb_lane_seg_b = lb_lane_seg_q[2*lb_second_dom+:2];
    lb_lane_off_b = lb_lane_off_q[6*lb_second_dom+:6];
    lb_lane_own_b = lb_lane_own_q[2*lb_second_dom+:2];

    lb_chk_code = MB_CODE_NONE;
    lb_chk_mask = lb_mask_sw;
    lb_chk_seg = first_seg(lb_mask_sw);
    lb_chk_off = 6'd0;
    lb_dom_set = lb_cfg_domains;
    if (lb_owner_q == MB_OWN_POST) begin
      lb_dom_set  = 4'b0011 & lb_valid_dom;
      lb_chk_mask = lb_mask_post;
      lb_chk_seg  = first_seg(lb_mask_post);
      if (lb_mask_post == 4'd0) begin
        lb_chk_code = MB_CODE_LB_CFG;
      end
    end else if (lb_owner_q == MB_OWN_SLICE) begin
      lb_dom_set  = lb_slice_onehot;
      lb_chk_mask = 4'd1 << lb_slice_seg_q;
      lb_chk_seg  = lb_slice_seg_q;
      if ((lb_slice_onehot & ~lb_valid_dom) != 4'd0) begin
        lb_chk_code = MB_CODE_LB_CFG_DOM;
      end else if (!lb_mask_service[lb_slice_seg_q]) begin
        lb_chk_code = MB_CODE_LB_CFG;
      end else if ((lb_run_mode_q == RUN_CONTINUE) &&
                   (lb_lane_own_q[2*lb_slice_dom_q+:2] == MB_OWN_SLICE) &&
                   (lb_lane_seg_q[2*lb_slice_dom_q+:2] == lb_slice_seg_q)) begin
        lb_chk_off = lb_lane_off_q[6*lb_slice_dom_q+:6];
      end
    end else begin
      if ((lb_cfg_domains == 4'd0) || (count_ones(
              lb_cfg_domains
          ) > 3'd2) || ((lb_cfg_domains & ~lb_valid_dom) != 4'd0)) begin
        lb_chk_code = MB_CODE_LB_CFG_DOM;
      end else if (lb_self_q) begin
        lb_chk_code = MB_CODE_NONE;
      end else if (lb_diag_q && ((count_ones(
              lb_cfg_domains
          ) != 3'd1) || (lb_cfg_intervals == 8'd0) || (lb_cfg_intervals > 8'd16))) begin
        lb_chk_code = MB_CODE_LB_CFG_DIAG;
      end else if (lb_run_mode_q == RUN_CONTINUE) begin
        lb_chk_seg = lb_lane_seg_a;
        lb_chk_off = lb_lane_off_a;
        if ((lb_lane_own_a != MB_OWN_SW) || (lb_lane_own_b != MB_OWN_SW)) begin
          lb_chk_code = MB_CODE_LB_CFG_OWNER;
        end else if ((lb_lane_seg_a != lb_lane_seg_b) || (lb_lane_off_a != lb_lane_off_b)) begin
          lb_chk_code = MB_CODE_LB_CFG;
        end
      end else if (lb_run_mode_q == RUN_PRELOAD) begin
        lb_chk_seg = lb_cfg_preload;
      end else if ((lb_run_mode_q != RUN_RESTART) || (lb_mask_sw == 4'd0)) begin
        lb_chk_code = MB_CODE_LB_CFG;
      end
    end

    // ZERO SEEDS
    // The start segment counts unless the run resumes inside it, and so does
    // every later segment of the mask. POST checks both pairs here.
    for (k = 0; k < 4; k = k + 1) begin
      lb_chk_loads[k] = lb_chk_mask[k] && (k > lb_chk_seg);
    end
    if (lb_chk_off == 6'd0) begin
      lb_chk_loads = lb_chk_loads | (4'd1 << lb_chk_seg);
    end
    lb_seed_doms = (lb_owner_q == MB_OWN_POST) ? lb_valid_dom : lb_dom_set;
    for (k = 0; k < 4; k = k + 1) begin
      lb_seed_bad[k] = lb_seed_doms[k] && |(lb_chk_loads & {
        pm_seed_zero[12+k], pm_seed_zero[8+k], pm_seed_zero[4+k], pm_seed_zero[k]
      });
    end
    lb_chk_item = 8'd0;
    if ((lb_chk_code == MB_CODE_NONE) && !lb_self_q && (lb_seed_bad != 4'd0)) begin
      lb_chk_code = MB_CODE_LB_CFG_SEED;
      lb_chk_item = {6'd0, first_seg(lb_seed_bad)};
    end
    lb_chk_doms = lb_dom_set[NDOM-1:0];
  end

  // LONGEST CHAIN OF THE RUN
  reg [7:0] lb_lmax_m1_d;
  always @(*) begin
    lb_lmax_m1_d = 8'd0;
    for (k = 0; k < NDOM; k = k + 1) begin
      if (lb_dom_run_q[k] && (lb_chain_len_q[8*k+:8] > lb_lmax_m1_d)) begin
        lb_lmax_m1_d = lb_chain_len_q[8*k+:8];
      end
    end
  end

  // TIMELINE
  wire [4:0] lb_cap_first = 5'd1 + {2'b00, lb_pre_q};
  wire [4:0] lb_cap_end = lb_cap_first + (lb_loc_q ? 5'd2 : 5'd1);
  wire [4:0] lb_cap_last = lb_cap_end + {2'b00, lb_post_q};
  wire lb_cap_pulse = (lb_cap_q >= lb_cap_first) && (lb_cap_q < lb_cap_end);
  wire lb_shift_end = (lb_count_q == lb_lmax_m1_q) && (!lb_lp_q || lb_pass_q);
  wire       lb_in_scan = (lb_state_q == S_SEG) || (lb_state_q == S_SEG_WAIT) ||
      (lb_state_q == S_FETCH) || (lb_state_q == S_REC) || (lb_state_q == S_MASK_WAIT) ||
      (lb_state_q == S_SHIFT) || (lb_state_q == S_DRAIN) || (lb_state_q == S_CMP_WAIT) ||
      (lb_state_q == S_COMMIT) || (lb_state_q == S_CAP);
  wire lb_in_run = lb_in_scan || (lb_state_q == S_ISO);

  always @(*) begin
    lb_shift_d   = {2 * NDOM{1'b0}};
    lb_scan_en_d = {NDOM{1'b0}};
    lb_cg_en_d   = {2 * NDOM{1'b0}};
    for (k = 0; k < NDOM; k = k + 1) begin
      if (lb_dom_run_q[k] && lb_in_scan) begin
        lb_scan_en_d[k] = (lb_state_q != S_CAP) || (lb_cap_q == lb_cap_last);
        if ((lb_state_q == S_SHIFT) && (lb_count_q <= lb_chain_len_q[8*k+:8])) begin
          lb_shift_d[2*k+:2] = !lb_lp_q ? 2'b11 : (lb_pass_q ? 2'b10 : 2'b01);
        end
        if ((lb_state_q == S_CAP) && lb_cap_pulse) begin
          lb_cg_en_d[2*k+:2] = 2'b11;
        end else begin
          lb_cg_en_d[2*k+:2] = lb_shift_d[2*k+:2];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      lb_scan_en_q <= {NDOM{1'b0}};
      lb_cg_en_q   <= {2 * NDOM{1'b0}};
    end else begin
      lb_scan_en_q <= lb_scan_en_d;
      lb_cg_en_q   <= lb_cg_en_d;
    end
  end

  // RUN CONTROL
  wire lb_stop = abort_i || ((lb_timeout_q != 32'd0) && (lb_tmo_q == 32'd1));
  wire lb_iso_fail = |(lb_iso_err & lb_dom_run_q);
  reg [1:0] lb_iso_err_dom;
  always @(*) begin
    lb_iso_err_dom = 2'd0;
    for (k = NDOM - 1; k >= 0; k = k - 1) begin
      if (lb_iso_err[k] && lb_dom_run_q[k]) begin
        lb_iso_err_dom = k[1:0];
      end
    end
  end

  wire lb_seg_last = ({1'b0, lb_off_q} + 7'd1) == lb_seg_count_q;
  wire lb_limit_end = (lb_int_limit_q != 8'd0) && ((lb_int_run_q + 1'b1) == lb_int_limit_q);
  wire lb_finishing = ((lb_state_q == S_COMMIT) && ((lb_seg_last && lb_mask_end) || lb_limit_end)) ||
      ((lb_state_q == S_CMP_WAIT) && pm_ack && pm_fail);
  wire [6:0] lb_seg_desc_count = lb_seg_desc_q[16*lb_seg_q+8+:7];
  wire [5:0] lb_seg_desc_start = lb_seg_desc_q[16*lb_seg_q+:6];
  wire       lb_seg_desc_bad = (lb_seg_desc_count == 7'd0) ||
      (({1'b0, lb_seg_desc_start} + lb_seg_desc_count) > 7'd64);

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      lb_state_q <= S_IDLE;
      lb_owner_q <= MB_OWN_NONE;
      lb_run_mode_q <= RUN_RESTART;
      lb_diag_q <= 1'b0;
      lb_flip_q <= 1'b0;
      lb_self_q <= 1'b0;
      lb_slice_dom_q <= 2'd0;
      lb_slice_seg_q <= 2'd0;
      lb_dom_run_q <= {NDOM{1'b0}};
      lb_pair_q <= 1'b0;
      lb_mask_q <= 4'd0;
      lb_seg_q <= 2'd0;
      lb_off_q <= 6'd0;
      lb_seg_start_q <= 6'd0;
      lb_seg_count_q <= 7'd0;
      lb_int_run_q <= 8'd0;
      lb_int_limit_q <= 8'd0;
      lb_patterns_q <= 16'd0;
      lb_pat_done_q <= 16'd0;
      lb_pre_q <= 3'd0;
      lb_post_q <= 3'd0;
      lb_loc_q <= 1'b0;
      lb_lp_q <= 1'b0;
      lb_xsel_q <= 2'd0;
      lb_load_q <= 1'b0;
      lb_pass_q <= 1'b0;
      lb_count_q <= 8'd0;
      lb_cap_q <= 5'd0;
      lb_lmax_m1_q <= 8'd0;
      lb_tmo_q <= 32'd0;
      lb_exit_next_q <= 1'b0;
      lb_busy_q <= 1'b0;
      lb_done_q <= 1'b0;
      lb_res_status_q <= MB_ST_PASS;
      lb_res_code_q <= MB_CODE_NONE;
      lb_res_item_q <= 8'd0;
      lb_result_q <= 23'd0;
      lb_evt_q <= 3'd0;
      lb_evt_code_q <= 24'd0;
      lb_evt_item_q <= 24'd0;
      lb_lane_seg_q <= {2 * NDOM{1'b0}};
      lb_lane_off_q <= {6 * NDOM{1'b0}};
      lb_lane_own_q <= {2 * NDOM{1'b0}};
      pm_req_q <= 1'b0;
      pm_op_q <= 3'd0;
      lb_restore_q <= {NDOM{1'b0}};
      lb_save_q <= {NDOM{1'b0}};
    end else begin
      lb_done_q <= 1'b0;
      lb_evt_q <= 3'd0;
      pm_req_q <= 1'b0;
      lb_restore_q <= {NDOM{1'b0}};
      lb_save_q <= {NDOM{1'b0}};
      if (lb_in_run && (lb_tmo_q != 32'd0)) begin
        lb_tmo_q <= lb_tmo_q - 1'b1;
      end

      case (lb_state_q)
        S_IDLE: begin
          lb_busy_q <= start_i;
          if (start_i) begin
            lb_owner_q <= mode_i[1:0];
            lb_run_mode_q <= (mode_i[1:0] == MB_OWN_POST) ? RUN_RESTART : mode_i[3:2];
            lb_diag_q <= mode_i[4] && (mode_i[1:0] == MB_OWN_SW);
            lb_flip_q <= mode_i[5] && (mode_i[1:0] == MB_OWN_SW);
            lb_self_q <= mode_i[6] && (mode_i[1:0] == MB_OWN_SW);
            lb_slice_dom_q <= slice_dom_i;
            lb_slice_seg_q <= slice_seg_i;
            lb_pair_q <= 1'b0;
            lb_int_run_q <= 8'd0;
            lb_exit_next_q <= 1'b0;
            lb_res_status_q <= MB_ST_PASS;
            lb_res_code_q <= MB_CODE_NONE;
            lb_res_item_q <= 8'd0;
            lb_state_q <= S_CLEAN;
          end
        end

        // Runs wait here while a domain left isolated by a warm reset is released.
        S_CLEAN: begin
          if (abort_i) begin
            lb_res_status_q <= MB_ST_ABORTED;
            lb_state_q <= S_DONE;
          end else if (&lb_iso_idle) begin
            lb_state_q <= S_CHECK;
          end
        end

        S_CHECK: begin
          lb_dom_run_q <= lb_chk_doms;
          lb_mask_q <= lb_chk_mask;
          lb_seg_q <= lb_chk_seg;
          lb_off_q <= lb_chk_off;
          lb_int_limit_q <= (lb_owner_q == MB_OWN_SW) ? lb_cfg_intervals : 8'd0;
          lb_tmo_q <= lb_timeout_q;
          if (lb_chk_code != MB_CODE_NONE) begin
            lb_res_status_q <= MB_ST_FAIL;
            lb_res_code_q <= lb_chk_code;
            lb_res_item_q <= lb_chk_item;
            lb_evt_q[1] <= 1'b1;
            lb_evt_code_q[15:8] <= lb_chk_code;
            lb_evt_item_q[15:8] <= lb_chk_item;
            lb_state_q <= S_DONE;
          end else if (lb_self_q) begin
            lb_state_q <= S_SELF;
          end else begin
            lb_state_q <= S_ISO;
          end
        end

        S_SELF: begin
          pm_req_q <= 1'b1;
          pm_op_q <= OP_SELF;
          lb_state_q <= S_SELF_WAIT;
        end

        S_SELF_WAIT: begin
          if (pm_ack) begin
            if (pm_fail) begin
              lb_res_status_q <= MB_ST_FAIL;
              lb_res_code_q <= MB_CODE_SELFCHK;
              lb_res_item_q <= {6'd0, pm_fail_dom};
              lb_evt_q[2] <= 1'b1;
              lb_evt_code_q[23:16] <= MB_CODE_SELFCHK;
              lb_evt_item_q[23:16] <= {6'd0, pm_fail_dom};
            end
            lb_state_q <= S_DONE;
          end
        end

        S_ISO: begin
          lb_lmax_m1_q <= lb_lmax_m1_d;
          if (lb_iso_fail) begin
            lb_res_status_q <= MB_ST_FAIL;
            lb_res_code_q <= MB_CODE_LB_ISO_TO;
            lb_res_item_q <= {6'd0, lb_iso_err_dom};
            lb_evt_q[0] <= 1'b1;
            lb_evt_code_q[7:0] <= MB_CODE_LB_ISO_TO;
            lb_evt_item_q[7:0] <= {6'd0, lb_iso_err_dom};
            lb_state_q <= S_EXIT;
          end else if ((lb_iso_ready & lb_dom_run_q) == lb_dom_run_q) begin
            lb_state_q <= S_SEG;
          end
        end

        S_SEG: begin
          lb_seg_start_q <= lb_seg_desc_start;
          lb_seg_count_q <= lb_seg_desc_count;
          for (k = 0; k < NDOM; k = k + 1) begin
            if (lb_dom_run_q[k]) begin
              lb_lane_own_q[2*k+:2] <= lb_owner_q;
              lb_lane_seg_q[2*k+:2] <= lb_seg_q;
              lb_lane_off_q[6*k+:6] <= lb_off_q;
            end
          end
          if (lb_seg_desc_bad) begin
            lb_res_status_q <= MB_ST_FAIL;
            lb_res_code_q <= MB_CODE_LB_CFG;
            lb_evt_q[1] <= 1'b1;
            lb_evt_code_q[15:8] <= MB_CODE_LB_CFG;
            lb_evt_item_q[15:8] <= 8'd0;
            lb_state_q <= S_EXIT;
          end else begin
            // A resume from the shadow takes the reseed's time, so the scan
            // enable settles as long before the first load shift.
            pm_req_q <= 1'b1;
            pm_op_q <= (lb_off_q == 6'd0) ? OP_SEED : OP_RESUME;
            lb_state_q <= S_SEG_WAIT;
          end
        end

        S_SEG_WAIT: begin
          if (pm_ack) begin
            if (lb_off_q == 6'd0) begin
              lb_save_q <= lb_dom_run_q;
            end else begin
              lb_restore_q <= lb_dom_run_q;
            end
            lb_state_q <= S_FETCH;
          end
        end

        S_FETCH: begin
          if (lb_rec_issue) begin
            lb_state_q <= S_REC;
          end
        end

        S_REC: begin
          lb_patterns_q <= lb_rec_patterns;
          lb_pre_q <= lb_rec_pre;
          lb_post_q <= lb_rec_post;
          lb_loc_q <= lb_rec_loc;
          lb_lp_q <= lb_rec_lp;
          lb_xsel_q <= lb_rec_xsel;
          if (lb_rec_patterns == 16'd0) begin
            lb_res_status_q <= MB_ST_FAIL;
            lb_res_code_q <= MB_CODE_LB_CFG;
            lb_evt_q[1] <= 1'b1;
            lb_evt_code_q[15:8] <= MB_CODE_LB_CFG;
            lb_evt_item_q[15:8] <= 8'd0;
            lb_state_q <= S_EXIT;
          end else begin
            pm_req_q <= 1'b1;
            pm_op_q <= OP_MASK;
            lb_state_q <= S_MASK_WAIT;
          end
        end

        S_MASK_WAIT: begin
          lb_load_q <= 1'b1;
          lb_pass_q <= 1'b0;
          lb_count_q <= 8'd0;
          lb_pat_done_q <= 16'd0;
          if (pm_ack) begin
            lb_state_q <= S_SHIFT;
          end
        end

        S_SHIFT: begin
          if (lb_shift_end) begin
            lb_count_q <= 8'd0;
            lb_pass_q  <= 1'b0;
            lb_cap_q   <= 5'd0;
            lb_load_q  <= 1'b0;
            if (!lb_load_q) begin
              lb_pat_done_q <= lb_pat_done_q + 1'b1;
            end
            if (!lb_load_q && ((lb_pat_done_q + 1'b1) == lb_patterns_q)) begin
              lb_state_q <= S_DRAIN;
            end else begin
              lb_state_q <= S_CAP;
            end
          end else if (lb_count_q == lb_lmax_m1_q) begin
            lb_count_q <= 8'd0;
            lb_pass_q  <= 1'b1;
          end else begin
            lb_count_q <= lb_count_q + 1'b1;
          end
        end

        S_CAP: begin
          if (lb_cap_q == lb_cap_last) begin
            lb_state_q <= S_SHIFT;
          end else begin
            lb_cap_q <= lb_cap_q + 1'b1;
          end
        end

        S_DRAIN: begin
          lb_cap_q <= lb_cap_q + 1'b1;
          if (lb_cap_q == DRAIN_CYCLES[4:0] - 5'd1) begin
            if (lb_diag_q || lb_seg_last) begin
              pm_req_q <= 1'b1;
              pm_op_q <= OP_CMP;
              lb_state_q <= S_CMP_WAIT;
            end else begin
              lb_state_q <= S_COMMIT;
            end
          end
        end

        S_CMP_WAIT: begin
          if (pm_ack) begin
            lb_flip_q <= 1'b0;
            if (pm_fail) begin
              lb_res_status_q <= MB_ST_FAIL;
              lb_res_code_q <= MB_CODE_LB_MISR;
              lb_res_item_q <= lb_diag_q ? {lb_int_run_q[3:0], 2'b00, pm_fail_dom} :
                  {6'd0, pm_fail_dom};
              lb_evt_q[0] <= 1'b1;
              lb_evt_code_q[7:0] <= MB_CODE_LB_MISR;
              lb_evt_item_q[7:0] <= lb_diag_q ? {lb_int_run_q[3:0], 2'b00, pm_fail_dom} :
                  {6'd0, pm_fail_dom};
              lb_state_q <= S_EXIT;
            end else begin
              lb_state_q <= S_COMMIT;
            end
          end
        end

        S_COMMIT: begin
          lb_save_q <= lb_dom_run_q;
          lb_int_run_q <= lb_int_run_q + 1'b1;
          for (k = 0; k < NDOM; k = k + 1) begin
            if (lb_dom_run_q[k]) begin
              lb_lane_seg_q[2*k+:2] <= !lb_seg_last ? lb_seg_q :
                  (lb_mask_end ? lb_wrap_seg : lb_next_seg);
              lb_lane_off_q[6*k+:6] <= lb_seg_last ? 6'd0 : lb_off_q + 1'b1;
            end
          end
          if (lb_seg_last && lb_mask_end) begin
            lb_exit_next_q <= (lb_owner_q == MB_OWN_POST) && !lb_pair_q && (PAIRS > 1);
            lb_state_q <= S_EXIT;
          end else if (lb_limit_end) begin
            lb_state_q <= S_EXIT;
          end else if (lb_seg_last) begin
            lb_seg_q   <= lb_next_seg;
            lb_off_q   <= 6'd0;
            lb_state_q <= S_SEG;
          end else begin
            lb_off_q   <= lb_off_q + 1'b1;
            lb_state_q <= S_FETCH;
          end
        end

        S_EXIT: begin
          lb_state_q <= S_EXIT_WAIT;
        end

        S_EXIT_WAIT: begin
          if (abort_i) begin
            lb_exit_next_q <= 1'b0;
            if (lb_exit_next_q) begin
              lb_res_status_q <= MB_ST_ABORTED;
            end
          end
          if ((lb_iso_idle & lb_dom_run_q) == lb_dom_run_q) begin
            if (lb_exit_next_q && !abort_i) begin
              lb_exit_next_q <= 1'b0;
              lb_pair_q <= 1'b1;
              lb_dom_run_q <= lb_next_pair[NDOM-1:0];
              lb_seg_q <= first_seg(lb_mask_q);
              lb_off_q <= 6'd0;
              lb_state_q <= S_ISO;
            end else begin
              lb_state_q <= S_DONE;
            end
          end
        end

        S_DONE: begin
          lb_done_q   <= 1'b1;
          lb_result_q <= {lb_res_status_q, MB_UNIT_LBIST, lb_res_code_q, lb_res_item_q};
          lb_state_q  <= S_IDLE;
        end

        default: lb_state_q <= S_IDLE;
      endcase

      // Abort and run timeout leave from any cycle of a run through the exit path.
      // A run that ends in this same cycle keeps its own result.
      if (lb_in_run && lb_stop && (lb_res_status_q == MB_ST_PASS) && !lb_finishing) begin
        lb_state_q <= S_EXIT;
        if (abort_i) begin
          lb_res_status_q <= MB_ST_ABORTED;
        end else begin
          lb_res_status_q <= MB_ST_FAIL;
          lb_res_code_q <= MB_CODE_LB_TIMEOUT;
          lb_evt_q[0] <= 1'b1;
          lb_evt_code_q[7:0] <= MB_CODE_LB_TIMEOUT;
          lb_evt_item_q[7:0] <= 8'd0;
        end
      end
    end
  end

  // REGISTER WINDOW
  mb_lbist_regs #(
      .NDOM(NDOM)
  ) u_regs (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .rb_sel_i     (rb_sel_i[0]),
      .rb_addr_i    (rb_addr_i),
      .rb_wdata_i   (rb_wdata_i),
      .rb_wr_i      (rb_wr_i),
      .rb_rd_i      (rb_rd_i),
      .rb_rdata_o   (lb_rb_rdata_o),
      .rb_err_o     (lb_rb_err_o),
      .busy_i       (lb_busy_q),
      .run_start_i  (start_i && (lb_state_q == S_IDLE)),
      .done_i       (lb_done_q),
      .res_status_i (lb_res_status_q),
      .res_code_i   (lb_res_code_q),
      .res_item_i   (lb_res_item_q),
      .result_i     (lb_result_q),
      .fail_seg_i   (lb_seg_q),
      .lane_state_i (lane_state_o),
      .rec_rdata_i  (lb_rec_rdata),
      .seg_mask_o   (lb_seg_mask_q),
      .run_cfg_o    (lb_run_cfg_q),
      .timeout_o    (lb_timeout_q),
      .iso_timeout_o(lb_iso_timeout_q),
      .dom_rst_o    (lb_dom_rst_q),
      .chain_len_o  (lb_chain_len_q),
      .seg_desc_o   (lb_seg_desc_q),
      .st_done_o    (lb_st_done),
      .rec_we_o     (lb_rec_we),
      .rec_rd_o     (lb_rec_rd),
      .rec_addr_o   (lb_rec_waddr)
  );

  // ISOLATION
  assign lb_iso_run = lb_dom_run_q & {NDOM{lb_in_run}};

  genvar d;
  generate
    for (d = 0; d < NDOM; d = d + 1) begin : g_iso
      mb_lbist_iso u_iso (
          .clk          (clk),
          .rst_clk_n    (rst_clk_n),
          .rst_ret_clk_n(rst_ret_clk_n),
          .frz          (frz),
          .run_i        (lb_iso_run[d]),
          .rst_len_m1_i (lb_dom_rst_q),
          .timeout_i    (lb_iso_timeout_q),
          .iso_ack_i    (iso_ack_i[d]),
          .iso_req_o    (iso_req_o[d]),
          .clamp_o      (clamp_o[d]),
          .test_mode_o  (test_mode_o[d]),
          .dom_rst_n_o  (dom_rst_n_o[d]),
          .ready_o      (lb_iso_ready[d]),
          .idle_o       (lb_iso_idle[d]),
          .err_o        (lb_iso_err[d])
      );
    end
  endgenerate

  // PATTERN SOURCE AND COMPACTOR
  mb_pm #(
      .NDOM  (NDOM),
      .NCHAIN(NCHAIN)
  ) u_pm (
      .clk           (clk),
      .rst_clk_n     (rst_clk_n),
      .rb_sel_i      (rb_sel_i[1]),
      .rb_addr_i     (rb_addr_i),
      .rb_wdata_i    (rb_wdata_i),
      .rb_wr_i       (rb_wr_i),
      .rb_rd_i       (rb_rd_i),
      .rb_rdata_o    (pm_rb_rdata_o),
      .rb_err_o      (pm_rb_err_o),
      .busy_i        (lb_busy_q),
      .sig_ok_i      (lb_st_done),
      .req_i         (pm_req_q),
      .op_i          (pm_op_q),
      .seg_i         (lb_seg_q),
      .xsel_i        (lb_xsel_q),
      .entry_i       (lb_int_run_q[3:0]),
      .diag_i        (lb_diag_q),
      .flip_i        (lb_flip_q),
      .dom_i         (lb_self_q ? lb_cfg_domains[NDOM-1:0] : lb_dom_run_q),
      .ack_o         (pm_ack),
      .fail_o        (pm_fail),
      .fail_dom_o    (pm_fail_dom),
      .seed_zero_o   (pm_seed_zero),
      .lane_restore_i(lb_restore_q),
      .lane_save_i   (lb_save_q),
      .lane_shift_i  (lb_shift_d),
      .lane_compact_i(!lb_load_q),
      .scan_in_o     (scan_in_o),
      .scan_out_i    (scan_out_i)
  );

  // OUTPUTS
  generate
    for (d = 0; d < NDOM; d = d + 1) begin : g_lane_state
      assign lane_state_o[10*d+:10] = {
        lb_lane_own_q[2*d+:2], lb_lane_off_q[6*d+:6], lb_lane_seg_q[2*d+:2]
      };
    end
  endgenerate

  assign busy_o = lb_busy_q;
  assign done_o = lb_done_q;
  assign result_o = lb_result_q;
  assign flt_evt_o = lb_evt_q;
  assign flt_cause_o = lb_evt_q;
  assign flt_code_o = lb_evt_code_q;
  assign flt_item_o = lb_evt_item_q;
  assign scan_en_o = lb_scan_en_q;
  assign cg_en_o = lb_cg_en_q;

endmodule
