// Clock monitor: clk-side registers, clk_ref core and the crossings between them.
`include "mb_widths.vh"
module mb_clk #(
    parameter integer NCLK = 4
) (
    input  wire                    clk,
    input  wire                    rst_clk_n,
    input  wire                    rst_ret_clk_n,
    input  wire                    frz,
    input  wire                    clk_ref,
    input  wire                    rst_ref_n,
    input  wire                    rst_ret_ref_n,
    // monitored clocks
    input  wire [        NCLK-1:0] mclk_i,
    input  wire [        NCLK-1:0] mclk_lock_i,
    // register bus
    input  wire                    rb_sel_i,
    input  wire [            11:0] rb_addr_i,
    input  wire [            31:0] rb_wdata_i,
    input  wire                    rb_wr_i,
    input  wire                    rb_rd_i,
    output wire [            31:0] rb_rdata_o,
    output wire                    rb_err_o,
    // engine handshake
    input  wire                    start_i,
    input  wire [  `MB_MODE_W-1:0] mode_i,
    input  wire                    abort_i,
    output wire                    busy_o,
    output wire                    done_o,
    output wire [   `MB_RES_W-1:0] result_o,
    input  wire [            23:0] clk_wdog_limit_i,
    // fault sources CLK, CLK_DRIFT, CLK_CFG
    output wire [             2:0] flt_evt_o,
    output wire [             2:0] flt_cause_o,
    output wire [3*`MB_CODE_W-1:0] flt_code_o,
    output wire [3*`MB_ITEM_W-1:0] flt_item_o,
    input  wire                    flt_clk_clr_i,
    // clk_ref outputs
    output wire                    clk_fatal_ref_o,
    output wire                    fallback_req_o
);

  localparam integer CNT_W = 16;
  localparam integer NREG = 1 + 4 * NCLK;

  // RESET VALUES
  localparam [31:0] DEF_CTRL = 32'h0020_0080;  // window 128, loss 32, source 0
  localparam [127:0] DEF_CLK0 = {32'h0400_0600, 32'h000F_0026, 32'h0000_0300, 32'h0000_0003};
  localparam [127:0] DEF_CLK1 = {32'h0000_0200, 32'h0007_0013, 32'h0000_0180, 32'h0000_0005};
  localparam [127:0] DEF_CLK2 = {32'h0400_0600, 32'h0020_0050, 32'h0000_0640, 32'h0000_0007};
  localparam [127:0] DEF_CLK3 = {32'h0000_0800, 32'h0006_0010, 32'h0000_0140, 32'h0000_0001};
  localparam [543:0] DEF_ALL = {DEF_CLK3, DEF_CLK2, DEF_CLK1, DEF_CLK0, DEF_CTRL};
  localparam [NREG*32-1:0] DEF_WORDS = DEF_ALL[NREG*32-1:0];

  // HANDSHAKE RESETS
  // Each side of a crossing is reset whenever either domain is, so a lone
  // reset can never leave a toggle edge behind.
  wire rst_chan_clk_n;
  wire rst_chan_ref_n;
  wire rst_rchan_clk_n;
  wire rst_rchan_ref_n;
  wire rst_both_n;
  wire rst_ret_both_n;

  assign rst_both_n     = rst_clk_n & rst_ref_n;
  assign rst_ret_both_n = rst_ret_clk_n & rst_ret_ref_n;

  mb_rst_sync u_chan_rst_clk (
      .clk         (clk),
      .rst_n       (rst_both_n),
      .rst_sync_n_o(rst_chan_clk_n)
  );

  mb_rst_sync u_chan_rst_ref (
      .clk         (clk_ref),
      .rst_n       (rst_both_n),
      .rst_sync_n_o(rst_chan_ref_n)
  );

  mb_rst_sync u_rchan_rst_clk (
      .clk         (clk),
      .rst_n       (rst_ret_both_n),
      .rst_sync_n_o(rst_rchan_clk_n)
  );

  mb_rst_sync u_rchan_rst_ref (
      .clk         (clk_ref),
      .rst_n       (rst_ret_both_n),
      .rst_sync_n_o(rst_rchan_ref_n)
  );

  // GRAY COUNTERS
  wire [NCLK*CNT_W-1:0] cnt_gray;

  genvar g;
  generate
    for (g = 0; g < NCLK; g = g + 1) begin : g_cnt
      mb_clk_cnt #(
          .WIDTH(CNT_W)
      ) u_cnt (
          .mclk  (mclk_i[g]),
          .rst_n (rst_ref_n),
          .gray_o(cnt_gray[g*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // CROSSINGS
  wire        cmd_valid_clk;
  wire [24:0] cmd_data_clk;
  wire        cmd_ready_clk;
  wire        cmd_valid_ref;
  wire [24:0] cmd_data_ref;
  wire        res_valid_ref;
  wire [22:0] res_data_ref;
  wire        res_ready_ref;
  wire        res_valid_clk;
  wire [22:0] res_data_clk;
  wire        evt_valid_ref;
  wire [17:0] evt_data_ref;
  wire        evt_ready_ref;
  wire        evt_ack_ref;
  wire        evt_valid_clk;
  wire [17:0] evt_data_clk;
  wire        sts_valid_ref;
  wire [31:0] sts_data_ref;
  wire        sts_ready_ref;
  wire        sts_valid_clk;
  wire [31:0] sts_data_clk;
  wire        load_valid_clk;
  wire [37:0] load_data_clk;
  wire        load_ready_clk;
  wire        load_valid_ref;
  wire [37:0] load_data_ref;
  wire        clr_valid_clk;
  wire        clr_ready_clk;
  wire        clr_valid_ref;
  wire        any_fail_ref;
  wire        any_drift_ref;

  // Only the event path needs its acknowledge, and the clear carries no data.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        cmd_ack_unused;
  wire        res_ack_unused;
  wire        sts_ack_unused;
  wire        load_ack_unused;
  wire        clr_ack_unused;
  wire        clr_data_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  mb_clk_xing #(
      .WIDTH(25)
  ) u_cmd_xing (
      .src_clk    (clk),
      .src_rst_n  (rst_chan_clk_n),
      .src_valid_i(cmd_valid_clk),
      .src_data_i (cmd_data_clk),
      .src_ready_o(cmd_ready_clk),
      .src_ack_o  (cmd_ack_unused),
      .dst_clk    (clk_ref),
      .dst_rst_n  (rst_chan_ref_n),
      .dst_valid_o(cmd_valid_ref),
      .dst_data_o (cmd_data_ref)
  );

  mb_clk_xing #(
      .WIDTH(23)
  ) u_res_xing (
      .src_clk    (clk_ref),
      .src_rst_n  (rst_chan_ref_n),
      .src_valid_i(res_valid_ref),
      .src_data_i (res_data_ref),
      .src_ready_o(res_ready_ref),
      .src_ack_o  (res_ack_unused),
      .dst_clk    (clk),
      .dst_rst_n  (rst_chan_clk_n),
      .dst_valid_o(res_valid_clk),
      .dst_data_o (res_data_clk)
  );

  mb_clk_xing #(
      .WIDTH(18)
  ) u_evt_xing (
      .src_clk    (clk_ref),
      .src_rst_n  (rst_chan_ref_n),
      .src_valid_i(evt_valid_ref),
      .src_data_i (evt_data_ref),
      .src_ready_o(evt_ready_ref),
      .src_ack_o  (evt_ack_ref),
      .dst_clk    (clk),
      .dst_rst_n  (rst_chan_clk_n),
      .dst_valid_o(evt_valid_clk),
      .dst_data_o (evt_data_clk)
  );

  mb_clk_xing #(
      .WIDTH(32)
  ) u_sts_xing (
      .src_clk    (clk_ref),
      .src_rst_n  (rst_chan_ref_n),
      .src_valid_i(sts_valid_ref),
      .src_data_i (sts_data_ref),
      .src_ready_o(sts_ready_ref),
      .src_ack_o  (sts_ack_unused),
      .dst_clk    (clk),
      .dst_rst_n  (rst_chan_clk_n),
      .dst_valid_o(sts_valid_clk),
      .dst_data_o (sts_data_clk)
  );

  mb_clk_xing #(
      .WIDTH(38)
  ) u_load_xing (
      .src_clk    (clk),
      .src_rst_n  (rst_chan_clk_n),
      .src_valid_i(load_valid_clk),
      .src_data_i (load_data_clk),
      .src_ready_o(load_ready_clk),
      .src_ack_o  (load_ack_unused),
      .dst_clk    (clk_ref),
      .dst_rst_n  (rst_chan_ref_n),
      .dst_valid_o(load_valid_ref),
      .dst_data_o (load_data_ref)
  );

  mb_clk_xing #(
      .WIDTH(1)
  ) u_clr_xing (
      .src_clk    (clk),
      .src_rst_n  (rst_rchan_clk_n),
      .src_valid_i(clr_valid_clk),
      .src_data_i (1'b1),
      .src_ready_o(clr_ready_clk),
      .src_ack_o  (clr_ack_unused),
      .dst_clk    (clk_ref),
      .dst_rst_n  (rst_rchan_ref_n),
      .dst_valid_o(clr_valid_ref),
      .dst_data_o (clr_data_unused)
  );

  // CLK SIDE
  mb_clk_regs #(
      .NCLK     (NCLK),
      .CNT_W    (CNT_W),
      .NREG     (NREG),
      .DEF_WORDS(DEF_WORDS)
  ) u_regs (
      .clk             (clk),
      .rst_clk_n       (rst_clk_n),
      .rst_ret_clk_n   (rst_ret_clk_n),
      .frz             (frz),
      .rst_chan_clk_n  (rst_chan_clk_n),
      .rst_rchan_clk_n (rst_rchan_clk_n),
      .rb_sel_i        (rb_sel_i),
      .rb_addr_i       (rb_addr_i),
      .rb_wdata_i      (rb_wdata_i),
      .rb_wr_i         (rb_wr_i),
      .rb_rd_i         (rb_rd_i),
      .rb_rdata_o      (rb_rdata_o),
      .rb_err_o        (rb_err_o),
      .start_i         (start_i),
      .mode_i          (mode_i),
      .abort_i         (abort_i),
      .busy_o          (busy_o),
      .done_o          (done_o),
      .result_o        (result_o),
      .clk_wdog_limit_i(clk_wdog_limit_i),
      .flt_evt_o       (flt_evt_o),
      .flt_cause_o     (flt_cause_o),
      .flt_code_o      (flt_code_o),
      .flt_item_o      (flt_item_o),
      .flt_clk_clr_i   (flt_clk_clr_i),
      .cmd_valid_o     (cmd_valid_clk),
      .cmd_data_o      (cmd_data_clk),
      .cmd_ready_i     (cmd_ready_clk),
      .res_valid_i     (res_valid_clk),
      .res_data_i      (res_data_clk),
      .evt_valid_i     (evt_valid_clk),
      .evt_data_i      (evt_data_clk),
      .sts_valid_i     (sts_valid_clk),
      .sts_data_i      (sts_data_clk),
      .load_valid_o    (load_valid_clk),
      .load_data_o     (load_data_clk),
      .load_ready_i    (load_ready_clk),
      .clr_valid_o     (clr_valid_clk),
      .clr_ready_i     (clr_ready_clk),
      .any_fail_i      (any_fail_ref),
      .any_drift_i     (any_drift_ref)
  );

  // CLK_REF CORE
  mb_clk_core #(
      .NCLK     (NCLK),
      .CNT_W    (CNT_W),
      .NREG     (NREG),
      .DEF_WORDS(DEF_WORDS)
  ) u_core (
      .clk_ref        (clk_ref),
      .rst_ref_n      (rst_ref_n),
      .rst_ret_ref_n  (rst_ret_ref_n),
      .rst_chan_ref_n (rst_chan_ref_n),
      .gray_i         (cnt_gray),
      .lock_i         (mclk_lock_i),
      .cmd_valid_i    (cmd_valid_ref),
      .cmd_data_i     (cmd_data_ref),
      .res_valid_o    (res_valid_ref),
      .res_data_o     (res_data_ref),
      .res_ready_i    (res_ready_ref),
      .evt_valid_o    (evt_valid_ref),
      .evt_data_o     (evt_data_ref),
      .evt_ready_i    (evt_ready_ref),
      .evt_ack_i      (evt_ack_ref),
      .sts_valid_o    (sts_valid_ref),
      .sts_data_o     (sts_data_ref),
      .sts_ready_i    (sts_ready_ref),
      .load_valid_i   (load_valid_ref),
      .load_data_i    (load_data_ref),
      .clr_valid_i    (clr_valid_ref),
      .any_fail_o     (any_fail_ref),
      .any_drift_o    (any_drift_ref),
      .fallback_req_o (fallback_req_o),
      .clk_fatal_ref_o(clk_fatal_ref_o)
  );

endmodule
