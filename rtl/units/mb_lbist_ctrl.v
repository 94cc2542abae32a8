// Run control of the logic self-test: interval records, segments, run modes and exit path.
`include "mb_widths.vh"
module mb_lbist_ctrl #(
    parameter integer NDOM = 4
) (
    input  wire                      clk,
    input  wire                      rst_clk_n,
    // engine handshake
    input  wire                      start_i,
    input  wire [    `MB_MODE_W-1:0] mode_i,
    input  wire                      abort_i,
    input  wire [               1:0] slice_dom_i,
    input  wire [               1:0] slice_seg_i,
    output wire                      busy_o,
    output wire                      done_o,
    output wire                      run_start_o,
    output wire [     `MB_RES_W-1:0] result_o,
    output wire [      `MB_ST_W-1:0] res_status_o,
    output wire [    `MB_CODE_W-1:0] res_code_o,
    output wire [    `MB_ITEM_W-1:0] res_item_o,
    // configuration and its start-time check
    input  wire [               7:0] intervals_i,
    input  wire [              31:0] timeout_i,
    input  wire [              63:0] seg_desc_i,
    output wire [     `MB_OWN_W-1:0] owner_o,
    output wire [               1:0] run_mode_o,
    output wire                      diag_o,
    output wire                      self_o,
    output wire [               1:0] slice_dom_o,
    output wire [               1:0] slice_seg_o,
    input  wire [    `MB_CODE_W-1:0] chk_code_i,
    input  wire [    `MB_ITEM_W-1:0] chk_item_i,
    input  wire [          NDOM-1:0] chk_doms_i,
    input  wire [               3:0] chk_mask_i,
    input  wire [               1:0] chk_seg_i,
    input  wire [               5:0] chk_off_i,
    // lane resume points
    output wire [        2*NDOM-1:0] lane_seg_o,
    output wire [        6*NDOM-1:0] lane_off_o,
    output wire [NDOM*`MB_OWN_W-1:0] lane_own_o,
    // control memory
    input  wire                      rec_rd_i,
    input  wire [              25:0] rec_rdata_i,
    output wire                      rec_issue_o,
    output wire [               5:0] rec_addr_o,
    // scan timeline
    output wire [          NDOM-1:0] dom_run_o,
    output wire                      in_scan_o,
    output wire                      in_shift_o,
    output wire                      in_cap_o,
    output wire [               7:0] count_o,
    output wire [               7:0] lmax_m1_o,
    output wire                      pass_o,
    output wire                      lp_o,
    output wire                      loc_o,
    output wire [               2:0] pre_o,
    output wire [               2:0] post_o,
    output wire [               4:0] cap_count_o,
    input  wire [               7:0] lmax_m1_i,
    input  wire                      shift_end_i,
    input  wire                      cap_end_i,
    // isolation
    output wire [          NDOM-1:0] iso_run_o,
    input  wire [          NDOM-1:0] iso_ready_i,
    input  wire [          NDOM-1:0] iso_idle_i,
    input  wire [          NDOM-1:0] iso_err_i,
    // pattern source
    output wire                      pm_req_o,
    output wire [               2:0] pm_op_o,
    output wire [               1:0] seg_o,
    output wire [               1:0] xsel_o,
    output wire [               3:0] entry_o,
    output wire                      flip_o,
    output wire                      compact_o,
    output wire [          NDOM-1:0] restore_o,
    output wire [          NDOM-1:0] save_o,
    input  wire                      pm_ack_i,
    input  wire                      pm_fail_i,
    input  wire [               1:0] pm_fail_dom_i,
    // fault events
    output wire [               2:0] evt_o,
    output wire [  3*`MB_CODE_W-1:0] evt_code_o,
    output wire [  3*`MB_ITEM_W-1:0] evt_item_o
);

  // Shared includes carry more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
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

  // EVENT SLOTS
  localparam [1:0] EVT_LOGIC = 2'd0;
  localparam [1:0] EVT_CFG = 2'd1;
  localparam [1:0] EVT_SELFCHK = 2'd2;

  // PM OPERATIONS
  localparam [2:0] OP_SEED = 3'd1;
  localparam [2:0] OP_MASK = 3'd2;
  localparam [2:0] OP_CMP = 3'd3;
  localparam [2:0] OP_SELF = 3'd4;
  localparam [2:0] OP_RESUME = 3'd5;

  localparam integer DRAIN_CYCLES = 3;
  localparam integer PAIRS = (NDOM + 1) / 2;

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
  reg  [       7:0] lb_chk_code_q;  // start-time check, taken in S_CLEAN
  reg  [       7:0] lb_chk_item_q;

  // LANE RESUME STATE
  reg  [2*NDOM-1:0] lb_lane_seg_q;
  reg  [6*NDOM-1:0] lb_lane_off_q;
  reg  [2*NDOM-1:0] lb_lane_own_q;

  // PM INTERFACE
  reg               pm_req_q;
  reg  [       2:0] pm_op_q;
  reg  [  NDOM-1:0] lb_restore_q;
  reg  [  NDOM-1:0] lb_save_q;

  // CONTROL MEMORY
  wire              lb_rec_issue = (lb_state_q == S_FETCH) && !rec_rd_i;
  wire              lb_mode_unused = mode_i[7];  // reserved mode bit

  // RECORD FIELDS
  wire [      15:0] lb_rec_patterns = rec_rdata_i[15:0];
  wire [       2:0] lb_rec_pre = rec_rdata_i[18:16];
  wire [       2:0] lb_rec_post = rec_rdata_i[21:19];
  wire              lb_rec_loc = rec_rdata_i[24];
  wire              lb_rec_lp = rec_rdata_i[25];
  wire [       1:0] lb_rec_xsel = rec_rdata_i[23:22];

  // DOMAIN AND SEGMENT HELPERS
  `include "mb_lbist_fn.vh"

  reg [3:0] lb_next_pair;
  reg [3:0] lb_valid_dom;
  reg [3:0] lb_above_seg;
  integer k;

  always @(*) begin
    lb_valid_dom = 4'd0;
    lb_valid_dom[NDOM-1:0] = {NDOM{1'b1}};
    lb_next_pair = 4'b1100 & lb_valid_dom;
    for (k = 0; k < 4; k = k + 1) begin
      lb_above_seg[k] = lb_mask_q[k] && (k > lb_seg_q);
    end
  end

  wire [1:0] lb_next_seg = first_seg(lb_above_seg);
  wire lb_mask_end = (lb_above_seg == 4'd0);
  wire [1:0] lb_wrap_seg = (lb_mask_q == 4'd0) ? lb_seg_q : first_seg(lb_mask_q);
  wire lb_pair_unused = |lb_next_pair;  // upper domains of the small build

  // RUN PHASES
  wire       lb_in_scan = (lb_state_q == S_SEG) || (lb_state_q == S_SEG_WAIT) ||
      (lb_state_q == S_FETCH) || (lb_state_q == S_REC) || (lb_state_q == S_MASK_WAIT) ||
      (lb_state_q == S_SHIFT) || (lb_state_q == S_DRAIN) || (lb_state_q == S_CMP_WAIT) ||
      (lb_state_q == S_COMMIT) || (lb_state_q == S_CAP);
  wire lb_in_run = lb_in_scan || (lb_state_q == S_ISO);

  // RUN CONTROL
  // The timeout counts down in two halves, the upper one borrowing when the
  // lower one is zero, to halve the borrow chain.
  wire [31:0] lb_tmo_next = {
    lb_tmo_q[31:16] - {15'd0, lb_tmo_q[15:0] == 16'd0}, lb_tmo_q[15:0] - 16'd1
  };
  wire lb_stop = abort_i || ((timeout_i != 32'd0) && (lb_tmo_q == 32'd1));
  wire lb_iso_fail = |(iso_err_i & lb_dom_run_q);
  reg [1:0] lb_iso_err_dom;
  always @(*) begin
    lb_iso_err_dom = 2'd0;
    for (k = NDOM - 1; k >= 0; k = k - 1) begin
      if (iso_err_i[k] && lb_dom_run_q[k]) begin
        lb_iso_err_dom = k[1:0];
      end
    end
  end

  // An abort seen after the run has left, up to the cycle before done, still
  // gives ABORTED. A failure found earlier and a self-check keep their result.
  wire lb_late_abort = abort_i && !lb_self_q && (lb_res_status_q == MB_ST_PASS);
  wire [2:0] lb_done_status = lb_late_abort ? MB_ST_ABORTED : lb_res_status_q;

  wire lb_seg_last = ({1'b0, lb_off_q} + 7'd1) == lb_seg_count_q;
  wire lb_limit_end = (lb_int_limit_q != 8'd0) && ((lb_int_run_q + 1'b1) == lb_int_limit_q);
  // The commit that ends the first pair of a POST does not end the run.
  wire lb_pair_next = (lb_owner_q == MB_OWN_POST) && !lb_pair_q && (PAIRS > 1);
  wire lb_finishing = (lb_state_q == S_COMMIT) &&
      ((lb_seg_last && lb_mask_end && !lb_pair_next) || lb_limit_end);
  wire [6:0] lb_seg_desc_count = seg_desc_i[16*lb_seg_q+8+:7];
  wire [5:0] lb_seg_desc_start = seg_desc_i[16*lb_seg_q+:6];
  wire       lb_seg_desc_bad = (lb_seg_desc_count == 7'd0) ||
      (({1'b0, lb_seg_desc_start} + lb_seg_desc_count) > 7'd64);

  // FAILURE RECORDS
  // Each event slot has a code and item of its own. A record shared by the
  // slots hides the event bits that stay constant, and synthesis keeps them.
  reg [2:0] lb_fail_set;
  reg [23:0] lb_fail_code;
  reg [23:0] lb_fail_item;
  wire lb_fail = |lb_fail_set;
  wire lb_pm_fail = pm_ack_i && pm_fail_i;
  wire [7:0] lb_misr_item = lb_diag_q ? {lb_int_run_q[3:0], 2'b00, pm_fail_dom_i} :
      {6'd0, pm_fail_dom_i};

  // Segment and record faults leave the result item as it is.
  wire lb_fail_has_item = (lb_state_q != S_SEG) && (lb_state_q != S_REC);

  always @(*) begin
    lb_fail_set  = 3'b000;
    lb_fail_code = {MB_CODE_SELFCHK, MB_CODE_LB_CFG, MB_CODE_LB_MISR};
    lb_fail_item = {6'd0, pm_fail_dom_i, 8'd0, lb_misr_item};
    case (lb_state_q)
      S_CHECK: begin
        lb_fail_set[EVT_CFG] = (lb_chk_code_q != MB_CODE_NONE);
        lb_fail_code[15:8]   = lb_chk_code_q;
        lb_fail_item[15:8]   = lb_chk_item_q;
      end
      S_SELF_WAIT: lb_fail_set[EVT_SELFCHK] = lb_pm_fail;
      S_ISO: begin
        lb_fail_set[EVT_LOGIC] = lb_iso_fail;
        lb_fail_code[7:0] = MB_CODE_LB_ISO_TO;
        lb_fail_item[7:0] = {6'd0, lb_iso_err_dom};
      end
      S_SEG: lb_fail_set[EVT_CFG] = lb_seg_desc_bad;
      S_REC: lb_fail_set[EVT_CFG] = (lb_rec_patterns == 16'd0);
      S_CMP_WAIT: lb_fail_set[EVT_LOGIC] = lb_pm_fail;
      default: ;
    endcase
  end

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
      lb_chk_code_q <= MB_CODE_NONE;
      lb_chk_item_q <= 8'd0;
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
      // The count goes on while the first pair of a POST exits.
      if ((lb_in_run || lb_exit_next_q) && (lb_tmo_q != 32'd0)) begin
        lb_tmo_q <= lb_tmo_next;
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
        // The configuration check is registered here and read in S_CHECK, one
        // cycle later, to keep it off the state register's path. Its inputs
        // cannot move in between, because register writes are refused
        // while busy and the run and lane fields stay as they are.
        S_CLEAN: begin
          lb_chk_code_q <= chk_code_i;
          lb_chk_item_q <= chk_item_i;
          if (abort_i) begin
            lb_res_status_q <= MB_ST_ABORTED;
            lb_state_q <= S_DONE;
          end else if (&iso_idle_i) begin
            lb_state_q <= S_CHECK;
          end
        end

        S_CHECK: begin
          lb_dom_run_q <= chk_doms_i;
          lb_mask_q <= chk_mask_i;
          lb_seg_q <= chk_seg_i;
          lb_off_q <= chk_off_i;
          lb_int_limit_q <= (lb_owner_q == MB_OWN_SW) ? intervals_i : 8'd0;
          lb_tmo_q <= timeout_i;
          if (lb_fail) begin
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
          if (pm_ack_i) begin
            lb_state_q <= S_DONE;
          end
        end

        S_ISO: begin
          lb_lmax_m1_q <= lmax_m1_i;
          if (lb_fail) begin
            lb_state_q <= S_EXIT;
          end else if ((iso_ready_i & lb_dom_run_q) == lb_dom_run_q) begin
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
          if (lb_fail) begin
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
          if (pm_ack_i) begin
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
          if (lb_fail) begin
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
          if (pm_ack_i) begin
            lb_state_q <= S_SHIFT;
          end
        end

        S_SHIFT: begin
          if (shift_end_i) begin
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
          if (cap_end_i) begin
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
          if (pm_ack_i) begin
            lb_flip_q <= 1'b0;
            if (lb_fail) begin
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
            lb_exit_next_q <= lb_pair_next;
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
          if ((iso_idle_i & lb_dom_run_q) == lb_dom_run_q) begin
            if (lb_exit_next_q && !lb_stop) begin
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
          lb_result_q <= {lb_done_status, MB_UNIT_LBIST, lb_res_code_q, lb_res_item_q};
          lb_state_q  <= S_IDLE;
        end

        default: lb_state_q <= S_IDLE;
      endcase

      // Failed check result and event
      for (k = 0; k < 3; k = k + 1) begin
        if (lb_fail_set[k]) begin
          lb_res_status_q <= MB_ST_FAIL;
          lb_res_code_q   <= lb_fail_code[8*k+:8];
          if (lb_fail_has_item) begin
            lb_res_item_q <= lb_fail_item[8*k+:8];
          end
          lb_evt_q[k] <= 1'b1;
          lb_evt_code_q[8*k+:8] <= lb_fail_code[8*k+:8];
          lb_evt_item_q[8*k+:8] <= lb_fail_item[8*k+:8];
        end
      end

      // Abort and run timeout leave from any cycle of a run through the exit path.
      // A run that ends or finds a failure in this same cycle keeps its own result.
      // A timeout while the first pair of a POST exits keeps the second pair
      // from starting, and an abort there is taken in S_EXIT_WAIT.
      if (lb_stop && (lb_res_status_q == MB_ST_PASS) && !lb_fail &&
          ((lb_in_run && !lb_finishing) || (lb_exit_next_q && !abort_i))) begin
        if (lb_in_run) begin
          lb_state_q <= S_EXIT;
        end
        lb_exit_next_q <= 1'b0;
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

  // OUTPUTS
  assign busy_o = lb_busy_q;
  assign done_o = lb_done_q;
  assign run_start_o = start_i && (lb_state_q == S_IDLE);
  assign result_o = lb_result_q;
  assign res_status_o = lb_res_status_q;
  assign res_code_o = lb_res_code_q;
  assign res_item_o = lb_res_item_q;
  assign owner_o = lb_owner_q;
  assign run_mode_o = lb_run_mode_q;
  assign diag_o = lb_diag_q;
  assign self_o = lb_self_q;
  assign slice_dom_o = lb_slice_dom_q;
  assign slice_seg_o = lb_slice_seg_q;
  assign lane_seg_o = lb_lane_seg_q;
  assign lane_off_o = lb_lane_off_q;
  assign lane_own_o = lb_lane_own_q;
  assign rec_issue_o = lb_rec_issue;
  assign rec_addr_o = lb_seg_start_q + lb_off_q;
  assign dom_run_o = lb_dom_run_q;
  assign in_scan_o = lb_in_scan;
  assign in_shift_o = (lb_state_q == S_SHIFT);
  assign in_cap_o = (lb_state_q == S_CAP);
  assign count_o = lb_count_q;
  assign lmax_m1_o = lb_lmax_m1_q;
  assign pass_o = lb_pass_q;
  assign lp_o = lb_lp_q;
  assign loc_o = lb_loc_q;
  assign pre_o = lb_pre_q;
  assign post_o = lb_post_q;
  assign cap_count_o = lb_cap_q;
  assign iso_run_o = lb_dom_run_q & {NDOM{lb_in_run}};
  assign pm_req_o = pm_req_q;
  assign pm_op_o = pm_op_q;
  assign seg_o = lb_seg_q;
  assign xsel_o = lb_xsel_q;
  assign entry_o = lb_int_run_q[3:0];
  assign flip_o = lb_flip_q;
  assign compact_o = !lb_load_q;
  assign restore_o = lb_restore_q;
  assign save_o = lb_save_q;
  assign evt_o = lb_evt_q;
  assign evt_code_o = lb_evt_code_q;
  assign evt_item_o = lb_evt_item_q;

endmodule
