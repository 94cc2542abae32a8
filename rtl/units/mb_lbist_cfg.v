// Start-time configuration check of a logic self-test run and its start point.
`include "mb_widths.vh"
module mb_lbist_cfg #(
    parameter integer NDOM = 4
) (
    input  wire [     `MB_OWN_W-1:0] owner_i,
    input  wire [               1:0] run_mode_i,
    input  wire                      diag_i,
    input  wire                      self_i,
    input  wire [               1:0] slice_dom_i,
    input  wire [               1:0] slice_seg_i,
    input  wire [              11:0] seg_mask_i,
    input  wire [              13:0] run_cfg_i,
    input  wire [        2*NDOM-1:0] lane_seg_i,
    input  wire [        6*NDOM-1:0] lane_off_i,
    input  wire [NDOM*`MB_OWN_W-1:0] lane_own_i,
    input  wire [              15:0] seed_zero_i,  // entry e = 4*segment + domain
    output wire [    `MB_CODE_W-1:0] code_o,
    output wire [    `MB_ITEM_W-1:0] item_o,
    output wire [          NDOM-1:0] doms_o,
    output wire [               3:0] mask_o,
    output wire [               1:0] seg_o,
    output wire [               5:0] off_o
);

  // Shared includes carry more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RUN MODES
  localparam [1:0] RUN_RESTART = 2'd0;
  localparam [1:0] RUN_CONTINUE = 2'd1;
  localparam [1:0] RUN_PRELOAD = 2'd2;

  wire [3:0] lb_mask_post = seg_mask_i[3:0];
  wire [3:0] lb_mask_service = seg_mask_i[7:4];
  wire [3:0] lb_mask_sw = seg_mask_i[11:8];
  wire [3:0] lb_cfg_domains = run_cfg_i[3:0];
  wire [7:0] lb_cfg_intervals = run_cfg_i[11:4];
  wire [1:0] lb_cfg_preload = run_cfg_i[13:12];

  // DOMAIN AND SEGMENT HELPERS
  `include "mb_lbist_fn.vh"

  function automatic [2:0] count_ones;
    input [3:0] bits;
    begin
      count_ones = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
    end
  endfunction

  reg  [3:0] lb_valid_dom;
  reg  [3:0] lb_slice_onehot;
  wire [1:0] lb_first_dom = first_seg(lb_cfg_domains);  // lowest domain of the set

  // CONFIGURATION CHECK
  reg  [7:0] lb_chk_code;
  reg  [7:0] lb_chk_item;
  reg  [3:0] lb_chk_mask;
  reg  [1:0] lb_chk_seg;
  reg  [5:0] lb_chk_off;
  reg  [1:0] lb_lane_seg_a;
  reg  [5:0] lb_lane_off_a;
  reg  [1:0] lb_lane_own_a;
  reg  [1:0] lb_lane_seg_b;
  reg  [5:0] lb_lane_off_b;
  reg  [1:0] lb_lane_own_b;
  reg  [1:0] lb_second_dom;
  reg  [3:0] lb_dom_set;
  reg  [3:0] lb_chk_loads;  // segments that start from their seed
  reg  [3:0] lb_seed_doms;
  reg  [3:0] lb_seed_bad;
  reg  [7:0] lb_lane_seg_all;  // lane state padded to four domains
  reg  [23:0] lb_lane_off_all;
  reg  [7:0] lb_lane_own_all;
  integer    k;

  always @(*) begin
    lb_valid_dom = 4'd0;
    lb_valid_dom[NDOM-1:0] = {NDOM{1'b1}};
    lb_slice_onehot = 4'd1 << slice_dom_i;
    lb_dom_set = 4'd0;
    lb_second_dom = lb_first_dom;
    for (k = 0; k < 4; k = k + 1) begin
      if (lb_cfg_domains[k] && (k[1:0] != lb_first_dom)) begin
        lb_second_dom = k[1:0];
      end
    end
    // The domain numbers are two bits wide in every build, so the lane
    // state is read from a copy with four entries, zero above NDOM.
    lb_lane_seg_all = 8'd0;
    lb_lane_off_all = 24'd0;
    lb_lane_own_all = 8'd0;
    lb_lane_seg_all[2*NDOM-1:0] = lane_seg_i;
    lb_lane_off_all[6*NDOM-1:0] = lane_off_i;
    lb_lane_own_all[2*NDOM-1:0] = lane_own_i;
    lb_lane_seg_a = lb_lane_seg_all[2*lb_first_dom+:2];
    lb_lane_off_a = lb_lane_off_all[6*lb_first_dom+:6];
    lb_lane_own_a = lb_lane_own_all[2*lb_first_dom+:2];
    lb_lane_seg_b = lb_lane_seg_all[2*lb_second_dom+:2];
    lb_lane_off_b = lb_lane_off_all[6*lb_second_dom+:6];
    lb_lane_own_b = lb_lane_own_all[2*lb_second_dom+:2];

    lb_chk_code = MB_CODE_NONE;
    lb_chk_mask = lb_mask_sw;
    lb_chk_seg = first_seg(lb_mask_sw);
    lb_chk_off = 6'd0;
    lb_dom_set = lb_cfg_domains;
    if (owner_i == MB_OWN_POST) begin
      lb_dom_set  = 4'b0011 & lb_valid_dom;
      lb_chk_mask = lb_mask_post;
      lb_chk_seg  = first_seg(lb_mask_post);
      if (lb_mask_post == 4'd0) begin
        lb_chk_code = MB_CODE_LB_CFG;
      end
    end else if (owner_i == MB_OWN_SLICE) begin
      lb_dom_set  = lb_slice_onehot;
      lb_chk_mask = 4'd1 << slice_seg_i;
      lb_chk_seg  = slice_seg_i;
      if ((lb_slice_onehot & ~lb_valid_dom) != 4'd0) begin
        lb_chk_code = MB_CODE_LB_CFG_DOM;
      end else if (!lb_mask_service[slice_seg_i]) begin
        lb_chk_code = MB_CODE_LB_CFG;
      end else if ((run_mode_i == RUN_CONTINUE) &&
                   (lb_lane_own_all[2*slice_dom_i+:2] == MB_OWN_SLICE) &&
                   (lb_lane_seg_all[2*slice_dom_i+:2] == slice_seg_i)) begin
        lb_chk_off = lb_lane_off_all[6*slice_dom_i+:6];
      end
    end else begin
      if ((lb_cfg_domains == 4'd0) || (count_ones(
              lb_cfg_domains
          ) > 3'd2) || ((lb_cfg_domains & ~lb_valid_dom) != 4'd0)) begin
        lb_chk_code = MB_CODE_LB_CFG_DOM;
      end else if (self_i) begin
        lb_chk_code = MB_CODE_NONE;
      end else if (diag_i && ((count_ones(
              lb_cfg_domains
          ) != 3'd1) || (lb_cfg_intervals == 8'd0) || (lb_cfg_intervals > 8'd16))) begin
        lb_chk_code = MB_CODE_LB_CFG_DIAG;
      end else if (run_mode_i == RUN_CONTINUE) begin
        lb_chk_seg = lb_lane_seg_a;
        lb_chk_off = lb_lane_off_a;
        if ((lb_lane_own_a != MB_OWN_SW) || (lb_lane_own_b != MB_OWN_SW)) begin
          lb_chk_code = MB_CODE_LB_CFG_OWNER;
        end else if ((lb_lane_seg_a != lb_lane_seg_b) || (lb_lane_off_a != lb_lane_off_b)) begin
          lb_chk_code = MB_CODE_LB_CFG;
        end
      end else if (run_mode_i == RUN_PRELOAD) begin
        lb_chk_seg = lb_cfg_preload;
      end else if ((run_mode_i != RUN_RESTART) || (lb_mask_sw == 4'd0)) begin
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
    lb_seed_doms = (owner_i == MB_OWN_POST) ? lb_valid_dom : lb_dom_set;
    for (k = 0; k < 4; k = k + 1) begin
      lb_seed_bad[k] = lb_seed_doms[k] && |(lb_chk_loads & {
        seed_zero_i[12+k], seed_zero_i[8+k], seed_zero_i[4+k], seed_zero_i[k]
      });
    end
    lb_chk_item = 8'd0;
    if ((lb_chk_code == MB_CODE_NONE) && !self_i && (lb_seed_bad != 4'd0)) begin
      lb_chk_code = MB_CODE_LB_CFG_SEED;
      lb_chk_item = {6'd0, first_seg(lb_seed_bad)};
    end
  end

  assign code_o = lb_chk_code;
  assign item_o = lb_chk_item;
  assign doms_o = lb_dom_set[NDOM-1:0];
  assign mask_o = lb_chk_mask;
  assign seg_o  = lb_chk_seg;
  assign off_o  = lb_chk_off;

endmodule
