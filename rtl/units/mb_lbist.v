// Logic self-test engine: run control, start check, scan timeline, isolation and patterns.
`include "mb_widths.vh"
module mb_lbist #(
    parameter integer NDOM   = 4,
    parameter integer NCHAIN = 64
) (
    input  wire                    clk,
    input  wire                    rst_clk_n,
    input  wire                    rst_ret_clk_n,
    input  wire                    frz,
    // register windows 6 and 7
    input  wire [             1:0] rb_sel_i,
    input  wire [            11:0] rb_addr_i,
    input  wire [            31:0] rb_wdata_i,
    input  wire                    rb_wr_i,
    input  wire                    rb_rd_i,
    output wire [            31:0] lb_rb_rdata_o,
    output wire                    lb_rb_err_o,
    output wire [            31:0] pm_rb_rdata_o,
    output wire                    pm_rb_err_o,
    // engine handshake
    input  wire                    start_i,
    input  wire [  `MB_MODE_W-1:0] mode_i,
    input  wire                    abort_i,
    output wire                    busy_o,
    output wire                    done_o,
    output wire [   `MB_RES_W-1:0] result_o,
    // slices
    input  wire [             1:0] slice_dom_i,
    input  wire [             1:0] slice_seg_i,
    output wire [     10*NDOM-1:0] lane_state_o,
    output wire [             3:0] svc_mask_o,
    // fault sources LOGIC, LOGIC_CFG, SELFCHK
    output wire [             2:0] flt_evt_o,
    output wire [             2:0] flt_cause_o,
    output wire [3*`MB_CODE_W-1:0] flt_code_o,
    output wire [3*`MB_ITEM_W-1:0] flt_item_o,
    // scan and isolation
    output wire [ NDOM*NCHAIN-1:0] scan_in_o,
    input  wire [ NDOM*NCHAIN-1:0] scan_out_i,
    output wire [        NDOM-1:0] scan_en_o,
    output wire [      2*NDOM-1:0] cg_en_o,
    output wire [        NDOM-1:0] test_mode_o,
    output wire [        NDOM-1:0] iso_req_o,
    input  wire [        NDOM-1:0] iso_ack_i,
    output wire [        NDOM-1:0] clamp_o,
    output wire [        NDOM-1:0] dom_rst_n_o
);

  // Shared includes carry more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  `include "mb_lbist_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RECORDS = 64;
  localparam integer REC_AW = 6;
  localparam integer REC_W = 26;

  // The generated table keeps 32-bit entries, and only the record fields are stored.
  function [RECORDS*REC_W-1:0] record_fields;
    input [RECORDS*32-1:0] table_words;
    integer r;
    begin
      for (r = 0; r < RECORDS; r = r + 1) begin
        record_fields[r*REC_W+:REC_W] = table_words[r*32+:REC_W];
      end
    end
  endfunction

  localparam [RECORDS*REC_W-1:0] REC_INIT = record_fields(MB_LB_RECORD_INIT);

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

  // RUN CONTROL
  wire              lb_busy;
  wire              lb_done;
  wire              lb_run_start;
  wire [      22:0] lb_result;
  wire [       2:0] lb_res_status;
  wire [       7:0] lb_res_code;
  wire [       7:0] lb_res_item;
  wire [       1:0] lb_owner;
  wire [       1:0] lb_run_mode;
  wire              lb_diag;
  wire              lb_self;
  wire [       1:0] lb_slice_dom;
  wire [       1:0] lb_slice_seg;
  wire [2*NDOM-1:0] lb_lane_seg;
  wire [6*NDOM-1:0] lb_lane_off;
  wire [2*NDOM-1:0] lb_lane_own;
  wire [  NDOM-1:0] lb_dom_run;
  wire [       1:0] lb_seg;
  wire [       1:0] lb_xsel;
  wire [       3:0] lb_entry;
  wire              lb_flip;
  wire              lb_compact;
  wire [  NDOM-1:0] lb_restore;
  wire [  NDOM-1:0] lb_save;

  // CONFIGURATION CHECK
  wire [       7:0] lb_chk_code;
  wire [       7:0] lb_chk_item;
  wire [  NDOM-1:0] lb_chk_doms;
  wire [       3:0] lb_chk_mask;
  wire [       1:0] lb_chk_seg;
  wire [       5:0] lb_chk_off;

  // SCAN TIMELINE
  wire              lb_in_scan;
  wire              lb_in_shift;
  wire              lb_in_cap;
  wire [       7:0] lb_count;
  wire [       7:0] lb_lmax_m1;
  wire [       7:0] lb_lmax_m1_run;
  wire              lb_pass;
  wire              lb_lp;
  wire              lb_loc;
  wire [       2:0] lb_pre;
  wire [       2:0] lb_post;
  wire [       4:0] lb_cap_count;
  wire              lb_shift_end;
  wire              lb_cap_end;
  wire [2*NDOM-1:0] lb_shift;

  // ISOLATION
  wire [  NDOM-1:0] lb_iso_run;
  wire [  NDOM-1:0] lb_iso_ready;
  wire [  NDOM-1:0] lb_iso_idle;
  wire [  NDOM-1:0] lb_iso_err;

  // PATTERN SOURCE
  wire              pm_req;
  wire [       2:0] pm_op;
  wire              pm_ack;
  wire              pm_fail;
  wire [       1:0] pm_fail_dom;
  wire [      15:0] pm_seed_zero;

  assign svc_mask_o = lb_seg_mask_q[7:4];

  // CONTROL MEMORY
  wire [REC_W-1:0] lb_rec_rdata;
  wire             lb_rec_issue;
  wire [      5:0] lb_rec_addr;

  mb_ram_rf #(
      .WIDTH (REC_W),
      .DEPTH (RECORDS),
      .ADDR_W(REC_AW),
      .INIT  (REC_INIT)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_clk_n),
      .we_i   (lb_rec_we),
      .waddr_i(lb_rec_waddr),
      .wdata_i(rb_wdata_i[REC_W-1:0]),
      .re_i   (lb_rec_rd || lb_rec_issue),
      .raddr_i(lb_rec_rd ? lb_rec_waddr : lb_rec_addr),
      .rdata_o(lb_rec_rdata)
  );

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
      .busy_i       (lb_busy),
      .run_start_i  (lb_run_start),
      .done_i       (lb_done),
      .res_status_i (lb_res_status),
      .res_code_i   (lb_res_code),
      .res_item_i   (lb_res_item),
      .result_i     (lb_result),
      .fail_seg_i   (lb_seg),
      .lane_state_i (lane_state_o),
      .rec_rdata_i  ({{(32 - REC_W) {1'b0}}, lb_rec_rdata}),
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

  // CONFIGURATION CHECK
  mb_lbist_cfg #(
      .NDOM(NDOM)
  ) u_cfg (
      .owner_i    (lb_owner),
      .run_mode_i (lb_run_mode),
      .diag_i     (lb_diag),
      .self_i     (lb_self),
      .slice_dom_i(lb_slice_dom),
      .slice_seg_i(lb_slice_seg),
      .seg_mask_i (lb_seg_mask_q),
      .run_cfg_i  (lb_run_cfg_q),
      .lane_seg_i (lb_lane_seg),
      .lane_off_i (lb_lane_off),
      .lane_own_i (lb_lane_own),
      .seed_zero_i(pm_seed_zero),
      .code_o     (lb_chk_code),
      .item_o     (lb_chk_item),
      .doms_o     (lb_chk_doms),
      .mask_o     (lb_chk_mask),
      .seg_o      (lb_chk_seg),
      .off_o      (lb_chk_off)
  );

  // RUN CONTROL
  mb_lbist_ctrl #(
      .NDOM(NDOM)
  ) u_ctrl (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .start_i      (start_i),
      .mode_i       (mode_i),
      .abort_i      (abort_i),
      .slice_dom_i  (slice_dom_i),
      .slice_seg_i  (slice_seg_i),
      .busy_o       (lb_busy),
      .done_o       (lb_done),
      .run_start_o  (lb_run_start),
      .result_o     (lb_result),
      .res_status_o (lb_res_status),
      .res_code_o   (lb_res_code),
      .res_item_o   (lb_res_item),
      .intervals_i  (lb_run_cfg_q[11:4]),
      .timeout_i    (lb_timeout_q),
      .seg_desc_i   (lb_seg_desc_q),
      .owner_o      (lb_owner),
      .run_mode_o   (lb_run_mode),
      .diag_o       (lb_diag),
      .self_o       (lb_self),
      .slice_dom_o  (lb_slice_dom),
      .slice_seg_o  (lb_slice_seg),
      .chk_code_i   (lb_chk_code),
      .chk_item_i   (lb_chk_item),
      .chk_doms_i   (lb_chk_doms),
      .chk_mask_i   (lb_chk_mask),
      .chk_seg_i    (lb_chk_seg),
      .chk_off_i    (lb_chk_off),
      .lane_seg_o   (lb_lane_seg),
      .lane_off_o   (lb_lane_off),
      .lane_own_o   (lb_lane_own),
      .rec_rd_i     (lb_rec_rd),
      .rec_rdata_i  (lb_rec_rdata),
      .rec_issue_o  (lb_rec_issue),
      .rec_addr_o   (lb_rec_addr),
      .dom_run_o    (lb_dom_run),
      .in_scan_o    (lb_in_scan),
      .in_shift_o   (lb_in_shift),
      .in_cap_o     (lb_in_cap),
      .count_o      (lb_count),
      .lmax_m1_o    (lb_lmax_m1),
      .pass_o       (lb_pass),
      .lp_o         (lb_lp),
      .loc_o        (lb_loc),
      .pre_o        (lb_pre),
      .post_o       (lb_post),
      .cap_count_o  (lb_cap_count),
      .lmax_m1_i    (lb_lmax_m1_run),
      .shift_end_i  (lb_shift_end),
      .cap_end_i    (lb_cap_end),
      .iso_run_o    (lb_iso_run),
      .iso_ready_i  (lb_iso_ready),
      .iso_idle_i   (lb_iso_idle),
      .iso_err_i    (lb_iso_err),
      .pm_req_o     (pm_req),
      .pm_op_o      (pm_op),
      .seg_o        (lb_seg),
      .xsel_o       (lb_xsel),
      .entry_o      (lb_entry),
      .flip_o       (lb_flip),
      .compact_o    (lb_compact),
      .restore_o    (lb_restore),
      .save_o       (lb_save),
      .pm_ack_i     (pm_ack),
      .pm_fail_i    (pm_fail),
      .pm_fail_dom_i(pm_fail_dom),
      .evt_o        (flt_evt_o),
      .evt_code_o   (flt_code_o),
      .evt_item_o   (flt_item_o)
  );

  // SCAN TIMELINE
  mb_lbist_scan #(
      .NDOM(NDOM)
  ) u_scan (
      .clk        (clk),
      .rst_clk_n  (rst_clk_n),
      .dom_run_i  (lb_dom_run),
      .chain_len_i(lb_chain_len_q),
      .in_scan_i  (lb_in_scan),
      .in_shift_i (lb_in_shift),
      .in_cap_i   (lb_in_cap),
      .count_i    (lb_count),
      .lmax_m1_i  (lb_lmax_m1),
      .pass_i     (lb_pass),
      .lp_i       (lb_lp),
      .loc_i      (lb_loc),
      .pre_i      (lb_pre),
      .post_i     (lb_post),
      .cap_count_i(lb_cap_count),
      .lmax_m1_o  (lb_lmax_m1_run),
      .shift_end_o(lb_shift_end),
      .cap_end_o  (lb_cap_end),
      .shift_o    (lb_shift),
      .scan_en_o  (scan_en_o),
      .cg_en_o    (cg_en_o)
  );

  // ISOLATION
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
      .busy_i        (lb_busy),
      .sig_ok_i      (lb_st_done),
      .req_i         (pm_req),
      .op_i          (pm_op),
      .seg_i         (lb_seg),
      .xsel_i        (lb_xsel),
      .entry_i       (lb_entry),
      .diag_i        (lb_diag),
      .flip_i        (lb_flip),
      .dom_i         (lb_self ? lb_run_cfg_q[NDOM-1:0] : lb_dom_run),
      .ack_o         (pm_ack),
      .fail_o        (pm_fail),
      .fail_dom_o    (pm_fail_dom),
      .seed_zero_o   (pm_seed_zero),
      .lane_restore_i(lb_restore),
      .lane_save_i   (lb_save),
      .lane_shift_i  (lb_shift),
      .lane_compact_i(lb_compact),
      .scan_in_o     (scan_in_o),
      .scan_out_i    (scan_out_i)
  );

  // OUTPUTS
  generate
    for (d = 0; d < NDOM; d = d + 1) begin : g_lane_state
      assign lane_state_o[10*d+:10] = {
        lb_lane_own[2*d+:2], lb_lane_off[6*d+:6], lb_lane_seg[2*d+:2]
      };
    end
  endgenerate

  assign busy_o = lb_busy;
  assign done_o = lb_done;
  assign result_o = lb_result;
  assign flt_cause_o = flt_evt_o;

endmodule
