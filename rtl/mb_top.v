// Top level of the Macon-BIST self-test subsystem.
module mb_top (
    clk,
    clk_ref,
    rst_n,
    rst_ret_n,
    post_en_i,
    psel_i,
    penable_i,
    pwrite_i,
    paddr_i,
    pwdata_i,
    pstrb_i,
    pprot_i,
    pready_o,
    pslverr_o,
    prdata_o,
    haddr_o,
    htrans_o,
    hburst_o,
    hsize_o,
    hwrite_o,
    hmastlock_o,
    hprot_o,
    hwdata_o,
    hready_i,
    hresp_i,
    hrdata_i,
    adc_chan_o,
    adc_start_o,
    adc_done_i,
    adc_data_i,
    mclk_i,
    mclk_lock_i,
    fallback_req_o,
    scan_in_o,
    scan_out_i,
    scan_en_o,
    cg_en_o,
    test_mode_o,
    iso_req_o,
    iso_ack_i,
    clamp_o,
    dom_rst_n_o,
    fn_valid_i,
    fn_ready_o,
    fn_we_i,
    fn_addr_i,
    fn_wdata_i,
    fn_wmask_i,
    fn_rvalid_o,
    fn_rdata_o,
    ram_cs_o,
    ram_we_o,
    ram_addr_o,
    ram_wdata_o,
    ram_wmask_o,
    ram_rdata_i,
    rep_shift_o,
    rep_sdo_o,
    rep_sdi_i,
    rep_upd_o,
    rts_win_i,
    rts_busy_o,
    post_done_o,
    post_pass_o,
    clk_degraded_o,
    err_n_o,
    irq_o,
    tck_i,
    trst_n_i,
    tms_i,
    tdi_i,
    tdo_o,
    tdo_en_o,
    jtag_unlock_i
);

  parameter integer BUILD = 0;
  parameter [31:0] JTAG_IDCODE = 32'h14D42001;

  // The shared tables are included whole and the top uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_build.vh"
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NSCAN = MB_NDOM * MB_NCHAIN;
  localparam integer RES_W = MB_RES_W;

  // CLOCKS AND RESETS
  input wire clk;
  input wire clk_ref;
  input wire rst_n;
  input wire rst_ret_n;
  input wire post_en_i;

  // APB4
  input wire psel_i;
  input wire penable_i;
  input wire pwrite_i;
  input wire [15:0] paddr_i;
  input wire [31:0] pwdata_i;
  input wire [3:0] pstrb_i;
  input wire [2:0] pprot_i;
  output wire pready_o;
  output wire pslverr_o;
  output wire [31:0] prdata_o;

  // AHB-LITE IMAGE READ
  output wire [31:0] haddr_o;
  output wire [1:0] htrans_o;
  output wire [2:0] hburst_o;
  output wire [2:0] hsize_o;
  output wire hwrite_o;
  output wire hmastlock_o;
  output wire [3:0] hprot_o;
  output wire [31:0] hwdata_o;
  input wire hready_i;
  input wire hresp_i;
  input wire [31:0] hrdata_i;

  // ADC
  output wire [2:0] adc_chan_o;
  output wire adc_start_o;
  input wire adc_done_i;
  input wire [11:0] adc_data_i;

  // MONITORED CLOCKS
  input wire [MB_NCLK-1:0] mclk_i;
  input wire [MB_NCLK-1:0] mclk_lock_i;
  output wire fallback_req_o;

  // SCAN AND DOMAIN CONTROL
  output wire [NSCAN-1:0] scan_in_o;
  input wire [NSCAN-1:0] scan_out_i;
  output wire [MB_NDOM-1:0] scan_en_o;
  output wire [2*MB_NDOM-1:0] cg_en_o;
  output wire [MB_NDOM-1:0] test_mode_o;
  output wire [MB_NDOM-1:0] iso_req_o;
  input wire [MB_NDOM-1:0] iso_ack_i;
  output wire [MB_NDOM-1:0] clamp_o;
  output wire [MB_NDOM-1:0] dom_rst_n_o;

  // FUNCTIONAL MEMORY PORTS
  input wire [MB_NMEM-1:0] fn_valid_i;
  output wire [MB_NMEM-1:0] fn_ready_o;
  input wire [MB_NMEM-1:0] fn_we_i;
  input wire [MB_NMEM*MB_MEM_AW-1:0] fn_addr_i;
  input wire [MB_NMEM*MB_MEM_DW-1:0] fn_wdata_i;
  input wire [MB_NMEM*MB_MEM_DW-1:0] fn_wmask_i;
  output wire [MB_NMEM-1:0] fn_rvalid_o;
  output wire [MB_NMEM*MB_MEM_DW-1:0] fn_rdata_o;

  // MEMORY MACROS
  output wire [MB_NMEM-1:0] ram_cs_o;
  output wire [MB_NMEM-1:0] ram_we_o;
  output wire [MB_NMEM*MB_MEM_AW-1:0] ram_addr_o;
  output wire [MB_NMEM*MB_MEM_DW-1:0] ram_wdata_o;
  output wire [MB_NMEM*MB_MEM_DW-1:0] ram_wmask_o;
  input wire [MB_NMEM*MB_MEM_DW-1:0] ram_rdata_i;

  // REPAIR CHAIN
  output wire rep_shift_o;
  output wire rep_sdo_o;
  input wire rep_sdi_i;
  output wire rep_upd_o;

  // RADAR WINDOW AND RESULTS
  input wire rts_win_i;
  output wire rts_busy_o;
  output wire post_done_o;
  output wire post_pass_o;
  output wire clk_degraded_o;
  output wire err_n_o;
  output wire irq_o;

  // JTAG
  input wire tck_i;
  input wire trst_n_i;
  input wire tms_i;
  input wire tdi_i;
  output wire tdo_o;
  output wire tdo_en_o;
  input wire jtag_unlock_i;

  // RESETS
  wire rst_clk_n;
  wire rst_ret_clk_n;
  wire frz;
  wire rst_ref_n;
  wire rst_ret_ref_n;

  mb_rst_ctrl u_rst_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_ret_n      (rst_ret_n),
      .rst_clk_n_o    (rst_clk_n),
      .rst_ret_clk_n_o(rst_ret_clk_n),
      .frz_o          (frz)
  );

  // The clk_ref warm reset is taken from the internal warm reset, not from
  // rst_n, so that it asserts together with the clk domain and never clears
  // the clock monitor's handshake under its running clk-side registers.
  mb_rst_sync u_rst_sync_ref (
      .clk         (clk_ref),
      .rst_n       (rst_clk_n),
      .rst_sync_n_o(rst_ref_n)
  );

  mb_rst_sync u_rst_sync_ret_ref (
      .clk         (clk_ref),
      .rst_n       (rst_ret_n),
      .rst_sync_n_o(rst_ret_ref_n)
  );

  // REGISTER BUS
  wire [MB_NUM_WIN-1:0] rb_sel;
  wire [11:0] rb_addr;
  wire [31:0] rb_wdata;
  wire rb_wr;
  wire rb_rd;
  wire [MB_NUM_WIN*32-1:0] rb_rdata;
  wire [MB_NUM_WIN-1:0] rb_err;

  // mb_reg serves its own window internally.
  assign rb_rdata[MB_WIN_REG*32+:32] = 32'd0;
  assign rb_err[MB_WIN_REG] = 1'b0;

  // ENGINE HANDSHAKE
  wire [MB_NUM_ENG-1:0] eng_start;
  wire [MB_NUM_ENG*MB_MODE_W-1:0] eng_mode;
  wire [MB_NUM_ENG-1:0] eng_abort;
  wire [MB_NUM_ENG-1:0] eng_busy;
  wire [MB_NUM_ENG-1:0] eng_done;
  wire [MB_NUM_ENG*RES_W-1:0] eng_result;

  // FAULT SOURCES
  wire [MB_NUM_SRC-1:0] flt_evt;
  wire [MB_NUM_SRC-1:0] flt_cause;
  wire [MB_NUM_SRC*8-1:0] flt_code;
  wire [MB_NUM_SRC*8-1:0] flt_item;

  // KEYS AND BANK
  wire run_req;
  wire [3:0] run_tgt;
  wire [5:0] run_mode;
  wire run_stop;
  wire chk_req;
  wire chk_fi;
  wire chk_stop;
  wire bank_ready;
  wire post_begin;
  wire rec_wr;
  wire [2:0] rec_stage;
  wire [RES_W-1:0] rec_res;
  wire fail_wr;
  wire [2:0] fail_stage;
  wire [RES_W-1:0] fail_res;
  wire pend_wr;
  wire [RES_W-1:0] pend_res;
  wire abort_wr;
  wire [2:0] abort_stage;
  wire [7:0] abort_code;
  wire [2:0] cur_stage;
  wire post_end;
  wire post_done_ev;
  wire sw_done_ev;
  wire sw_pass;
  wire chk_done_ev;
  wire chk_pass;
  wire busy_ev;
  wire post_busy;
  wire sw_busy;
  wire reg_irq;
  wire rep_irq;

  // SCHEDULER SIDE OF THE ARBITER
  wire sched_en;
  wire rts_req;
  wire rts_eng;
  wire [5:0] rts_mode;
  wire rts_gnt;
  wire rts_done;
  wire [RES_W-1:0] rts_result;

  // JTAG CROSSING AND PORTS
  wire jtag_req_tgl;
  wire [1:0] jtag_op;
  wire [13:0] jtag_addr;
  wire [31:0] jtag_wdata;
  wire jtag_ack_tgl;
  wire jtag_fail;
  wire [31:0] jtag_rdata;
  wire key_port;
  wire sw_port;
  wire [1:0] post_port;

  // CLOCK MONITOR LINKS
  wire [23:0] clk_wdog_limit;
  wire flt_clk_clr;
  wire flt_err_n;

  // REGISTER BLOCK
  mb_reg #(
      .BUILD  (BUILD),
      .HAS_RTS(MB_HAS_RTS)
  ) u_reg (
      .clk           (clk),
      .rst_clk_n     (rst_clk_n),
      .rst_ret_clk_n (rst_ret_clk_n),
      .frz           (frz),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .prdata_o      (prdata_o),
      .jtag_req_tgl_i(jtag_req_tgl),
      .jtag_op_i     (jtag_op),
      .jtag_addr_i   (jtag_addr),
      .jtag_wdata_i  (jtag_wdata),
      .jtag_ack_tgl_o(jtag_ack_tgl),
      .jtag_fail_o   (jtag_fail),
      .jtag_rdata_o  (jtag_rdata),
      .trst_n_i      (trst_n_i),
      .jtag_unlock_i (jtag_unlock_i),
      .rb_sel_o      (rb_sel),
      .rb_addr_o     (rb_addr),
      .rb_wdata_o    (rb_wdata),
      .rb_wr_o       (rb_wr),
      .rb_rd_o       (rb_rd),
      .rb_rdata_i    (rb_rdata),
      .rb_err_i      (rb_err),
      .run_req_o     (run_req),
      .run_tgt_o     (run_tgt),
      .run_mode_o    (run_mode),
      .run_stop_o    (run_stop),
      .chk_req_o     (chk_req),
      .chk_fi_o      (chk_fi),
      .chk_stop_o    (chk_stop),
      .key_port_o    (key_port),
      .flt_evt_o     (flt_evt[MB_SRC_ACCESS]),
      .flt_cause_o   (flt_cause[MB_SRC_ACCESS]),
      .flt_code_o    (flt_code[MB_SRC_ACCESS*8+:8]),
      .flt_item_o    (flt_item[MB_SRC_ACCESS*8+:8]),
      .post_begin_i  (post_begin),
      .rec_wr_i      (rec_wr),
      .rec_stage_i   (rec_stage),
      .rec_res_i     (rec_res),
      .fail_wr_i     (fail_wr),
      .fail_stage_i  (fail_stage),
      .fail_res_i    (fail_res),
      .pend_wr_i     (pend_wr),
      .pend_res_i    (pend_res),
      .abort_wr_i    (abort_wr),
      .abort_stage_i (abort_stage),
      .abort_code_i  (abort_code),
      .cur_stage_i   (cur_stage),
      .post_end_i    (post_end),
      .post_port_i   (post_port),
      .bank_ready_o  (bank_ready),
      .post_done_ev_i(post_done_ev),
      .post_pass_i   (post_pass_o),
      .sw_done_ev_i  (sw_done_ev),
      .sw_pass_i     (sw_pass),
      .chk_done_ev_i (chk_done_ev),
      .chk_pass_i    (chk_pass),
      .busy_ev_i     (busy_ev),
      .post_busy_i   (post_busy),
      .sw_busy_i     (sw_busy),
      .sw_port_i     (sw_port),
      .sched_on_i    (sched_en),
      .clk_degraded_i(clk_degraded_o),
      .reg_irq_o     (reg_irq)
  );

  // JTAG TAP
  // The TAP takes the power-on reset as it comes from the pin and releases
  // it into tck_i itself.
  mb_tap #(
      .JTAG_IDCODE(JTAG_IDCODE)
  ) u_tap (
      .tck_i         (tck_i),
      .trst_n_i      (trst_n_i),
      .tms_i         (tms_i),
      .tdi_i         (tdi_i),
      .tdo_o         (tdo_o),
      .tdo_en_o      (tdo_en_o),
      .rst_ret_n     (rst_ret_n),
      .jtag_req_tgl_o(jtag_req_tgl),
      .jtag_op_o     (jtag_op),
      .jtag_addr_o   (jtag_addr),
      .jtag_wdata_o  (jtag_wdata),
      .jtag_ack_tgl_i(jtag_ack_tgl),
      .jtag_fail_i   (jtag_fail),
      .jtag_rdata_i  (jtag_rdata)
  );

  // SEQUENCER
  mb_seq #(
      .HAS_RTS(MB_HAS_RTS)
  ) u_seq (
      .clk             (clk),
      .rst_clk_n       (rst_clk_n),
      .frz             (frz),
      .rb_sel_i        (rb_sel[MB_WIN_SEQ]),
      .rb_addr_i       (rb_addr),
      .rb_wdata_i      (rb_wdata),
      .rb_wr_i         (rb_wr),
      .rb_rd_i         (rb_rd),
      .rb_rdata_o      (rb_rdata[MB_WIN_SEQ*32+:32]),
      .rb_err_o        (rb_err[MB_WIN_SEQ]),
      .post_en_i       (post_en_i),
      .bank_ready_i    (bank_ready),
      .run_req_i       (run_req),
      .run_tgt_i       (run_tgt),
      .run_mode_i      (run_mode),
      .run_stop_i      (run_stop),
      .chk_req_i       (chk_req),
      .chk_fi_i        (chk_fi),
      .chk_stop_i      (chk_stop),
      .req_port_i      (key_port),
      .post_begin_o    (post_begin),
      .rec_wr_o        (rec_wr),
      .rec_stage_o     (rec_stage),
      .rec_res_o       (rec_res),
      .fail_wr_o       (fail_wr),
      .fail_stage_o    (fail_stage),
      .fail_res_o      (fail_res),
      .pend_wr_o       (pend_wr),
      .pend_res_o      (pend_res),
      .abort_wr_o      (abort_wr),
      .abort_stage_o   (abort_stage),
      .abort_code_o    (abort_code),
      .cur_stage_o     (cur_stage),
      .post_end_o      (post_end),
      .post_port_o     (post_port),
      .post_done_ev_o  (post_done_ev),
      .sw_done_ev_o    (sw_done_ev),
      .sw_pass_o       (sw_pass),
      .chk_done_ev_o   (chk_done_ev),
      .chk_pass_o      (chk_pass),
      .busy_ev_o       (busy_ev),
      .post_busy_o     (post_busy),
      .sw_busy_o       (sw_busy),
      .sw_port_o       (sw_port),
      .eng_start_o     (eng_start),
      .eng_mode_o      (eng_mode),
      .eng_abort_o     (eng_abort),
      .eng_busy_i      (eng_busy),
      .eng_done_i      (eng_done),
      .eng_result_i    (eng_result),
      .flt_evt_i       (flt_evt),
      .busy_evt_o      (flt_evt[MB_SRC_BUSY]),
      .busy_cause_o    (flt_cause[MB_SRC_BUSY]),
      .busy_code_o     (flt_code[MB_SRC_BUSY*8+:8]),
      .busy_item_o     (flt_item[MB_SRC_BUSY*8+:8]),
      .wdog_evt_o      (flt_evt[MB_SRC_WDOG]),
      .wdog_cause_o    (flt_cause[MB_SRC_WDOG]),
      .wdog_code_o     (flt_code[MB_SRC_WDOG*8+:8]),
      .wdog_item_o     (flt_item[MB_SRC_WDOG*8+:8]),
      .sched_en_o      (sched_en),
      .rts_req_i       (rts_req),
      .rts_eng_i       (rts_eng),
      .rts_mode_i      (rts_mode),
      .rts_gnt_o       (rts_gnt),
      .rts_done_o      (rts_done),
      .rts_result_o    (rts_result),
      .clk_wdog_limit_o(clk_wdog_limit),
      .post_done_o     (post_done_o),
      .post_pass_o     (post_pass_o),
      .clk_degraded_o  (clk_degraded_o)
  );

  // FAULT COLLECTOR
  mb_flt u_flt (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .rst_ret_clk_n(rst_ret_clk_n),
      .frz          (frz),
      .rb_sel_i     (rb_sel[MB_WIN_FLT]),
      .rb_addr_i    (rb_addr),
      .rb_wdata_i   (rb_wdata),
      .rb_wr_i      (rb_wr),
      .rb_rd_i      (rb_rd),
      .rb_rdata_o   (rb_rdata[MB_WIN_FLT*32+:32]),
      .rb_err_o     (rb_err[MB_WIN_FLT]),
      .flt_evt_i    (flt_evt),
      .flt_cause_i  (flt_cause),
      .flt_code_i   (flt_code),
      .flt_item_i   (flt_item),
      .reg_irq_i    (reg_irq | rep_irq),
      .flt_err_n_o  (flt_err_n),
      .irq_o        (irq_o),
      .flt_clk_clr_o(flt_clk_clr)
  );


  // SUPPLY DIGEST
  mb_sup #(
      .NRAIL(MB_NRAIL)
  ) u_sup (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .rst_ret_clk_n(rst_ret_clk_n),
      .frz          (frz),
      .rb_sel_i     (rb_sel[MB_WIN_SUP]),
      .rb_addr_i    (rb_addr),
      .rb_wdata_i   (rb_wdata),
      .rb_wr_i      (rb_wr),
      .rb_rd_i      (rb_rd),
      .rb_rdata_o   (rb_rdata[MB_WIN_SUP*32+:32]),
      .rb_err_o     (rb_err[MB_WIN_SUP]),
      .start_i      (eng_start[MB_ENG_SUP]),
      .mode_i       (eng_mode[MB_ENG_SUP*MB_MODE_W+:MB_MODE_W]),
      .abort_i      (eng_abort[MB_ENG_SUP]),
      .busy_o       (eng_busy[MB_ENG_SUP]),
      .done_o       (eng_done[MB_ENG_SUP]),
      .result_o     (eng_result[MB_ENG_SUP*RES_W+:RES_W]),
      .flt_evt_o    (flt_evt[MB_SRC_SUP+:2]),
      .flt_cause_o  (flt_cause[MB_SRC_SUP+:2]),
      .flt_code_o   (flt_code[MB_SRC_SUP*8+:16]),
      .flt_item_o   (flt_item[MB_SRC_SUP*8+:16]),
      .adc_chan_o   (adc_chan_o),
      .adc_start_o  (adc_start_o),
      .adc_done_i   (adc_done_i),
      .adc_data_i   (adc_data_i)
  );

  // CLOCK MONITOR
  wire clk_fatal_ref;

  mb_clk #(
      .NCLK(MB_NCLK)
  ) u_clk (
      .clk             (clk),
      .rst_clk_n       (rst_clk_n),
      .rst_ret_clk_n   (rst_ret_clk_n),
      .frz             (frz),
      .clk_ref         (clk_ref),
      .rst_ref_n       (rst_ref_n),
      .rst_ret_ref_n   (rst_ret_ref_n),
      .mclk_i          (mclk_i),
      .mclk_lock_i     (mclk_lock_i),
      .rb_sel_i        (rb_sel[MB_WIN_CLK]),
      .rb_addr_i       (rb_addr),
      .rb_wdata_i      (rb_wdata),
      .rb_wr_i         (rb_wr),
      .rb_rd_i         (rb_rd),
      .rb_rdata_o      (rb_rdata[MB_WIN_CLK*32+:32]),
      .rb_err_o        (rb_err[MB_WIN_CLK]),
      .start_i         (eng_start[MB_ENG_CLK]),
      .mode_i          (eng_mode[MB_ENG_CLK*MB_MODE_W+:MB_MODE_W]),
      .abort_i         (eng_abort[MB_ENG_CLK]),
      .busy_o          (eng_busy[MB_ENG_CLK]),
      .done_o          (eng_done[MB_ENG_CLK]),
      .result_o        (eng_result[MB_ENG_CLK*RES_W+:RES_W]),
      .clk_wdog_limit_i(clk_wdog_limit),
      .flt_evt_o       (flt_evt[MB_SRC_CLK+:3]),
      .flt_cause_o     (flt_cause[MB_SRC_CLK+:3]),
      .flt_code_o      (flt_code[MB_SRC_CLK*8+:24]),
      .flt_item_o      (flt_item[MB_SRC_CLK*8+:24]),
      .flt_clk_clr_i   (flt_clk_clr),
      .clk_fatal_ref_o (clk_fatal_ref),
      .fallback_req_o  (fallback_req_o)
  );

  assign err_n_o = flt_err_n & ~clk_fatal_ref;

  // MEMORY TEST AND COLLARS
  wire [          3:0] slice_mem;
  wire [         12:0] slice_words;
  wire [MB_MEM_AW-1:0] slice_addr;
  wire [MB_MEM_AW-1:0] slice_next_addr;

  mb_mbist #(
      .NMEM      (MB_NMEM),
      .NGRP      (MB_NGRP),
      .HAS_TRANSP(MB_HAS_TRANSP),
      .MEM_AW    (MB_MEM_AW),
      .MEM_DW    (MB_MEM_DW),
      .MEM_CW    (MB_MEM_CW)
  ) u_mbist (
      .clk              (clk),
      .rst_clk_n        (rst_clk_n),
      .rst_ret_clk_n    (rst_ret_clk_n),
      .frz              (frz),
      .rb_sel_i         (rb_sel[MB_WIN_MBIST]),
      .rb_addr_i        (rb_addr),
      .rb_wdata_i       (rb_wdata),
      .rb_wr_i          (rb_wr),
      .rb_rd_i          (rb_rd),
      .rb_rdata_o       (rb_rdata[MB_WIN_MBIST*32+:32]),
      .rb_err_o         (rb_err[MB_WIN_MBIST]),
      .rep_rb_sel_i     (rb_sel[MB_WIN_REP]),
      .rep_rb_rdata_o   (rb_rdata[MB_WIN_REP*32+:32]),
      .rep_rb_err_o     (rb_err[MB_WIN_REP]),
      .start_i          (eng_start[MB_ENG_MBIST]),
      .mode_i           (eng_mode[MB_ENG_MBIST*MB_MODE_W+:MB_MODE_W]),
      .abort_i          (eng_abort[MB_ENG_MBIST]),
      .busy_o           (eng_busy[MB_ENG_MBIST]),
      .done_o           (eng_done[MB_ENG_MBIST]),
      .result_o         (eng_result[MB_ENG_MBIST*RES_W+:RES_W]),
      .slice_mem_i      (slice_mem),
      .slice_words_i    (slice_words),
      .slice_addr_i     (slice_addr),
      .slice_next_addr_o(slice_next_addr),
      .mem_flt_evt_o    (flt_evt[MB_SRC_MEM]),
      .mem_flt_cause_o  (flt_cause[MB_SRC_MEM]),
      .mem_flt_code_o   (flt_code[MB_SRC_MEM*8+:8]),
      .mem_flt_item_o   (flt_item[MB_SRC_MEM*8+:8]),
      .cfg_flt_evt_o    (flt_evt[MB_SRC_MEM_CFG]),
      .cfg_flt_cause_o  (flt_cause[MB_SRC_MEM_CFG]),
      .cfg_flt_code_o   (flt_code[MB_SRC_MEM_CFG*8+:8]),
      .cfg_flt_item_o   (flt_item[MB_SRC_MEM_CFG*8+:8]),
      .fn_valid_i       (fn_valid_i),
      .fn_ready_o       (fn_ready_o),
      .fn_we_i          (fn_we_i),
      .fn_addr_i        (fn_addr_i),
      .fn_wdata_i       (fn_wdata_i),
      .fn_wmask_i       (fn_wmask_i),
      .fn_rvalid_o      (fn_rvalid_o),
      .fn_rdata_o       (fn_rdata_o),
      .ram_cs_o         (ram_cs_o),
      .ram_we_o         (ram_we_o),
      .ram_addr_o       (ram_addr_o),
      .ram_wdata_o      (ram_wdata_o),
      .ram_wmask_o      (ram_wmask_o),
      .ram_rdata_i      (ram_rdata_i),
      .rep_shift_o      (rep_shift_o),
      .rep_sdo_o        (rep_sdo_o),
      .rep_sdi_i        (rep_sdi_i),
      .rep_upd_o        (rep_upd_o),
      .rep_irq_o        (rep_irq)
  );

  // LOGIC TEST AND PATTERN SOURCE
  wire [           1:0] slice_dom;
  wire [           1:0] slice_seg;
  wire [           3:0] svc_mask;
  wire [10*MB_NDOM-1:0] lane_state;

  mb_lbist #(
      .NDOM  (MB_NDOM),
      .NCHAIN(MB_NCHAIN)
  ) u_lbist (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .rst_ret_clk_n(rst_ret_clk_n),
      .frz          (frz),
      .rb_sel_i     ({rb_sel[MB_WIN_PM], rb_sel[MB_WIN_LBIST]}),
      .rb_addr_i    (rb_addr),
      .rb_wdata_i   (rb_wdata),
      .rb_wr_i      (rb_wr),
      .rb_rd_i      (rb_rd),
      .lb_rb_rdata_o(rb_rdata[MB_WIN_LBIST*32+:32]),
      .lb_rb_err_o  (rb_err[MB_WIN_LBIST]),
      .pm_rb_rdata_o(rb_rdata[MB_WIN_PM*32+:32]),
      .pm_rb_err_o  (rb_err[MB_WIN_PM]),
      .start_i      (eng_start[MB_ENG_LBIST]),
      .mode_i       (eng_mode[MB_ENG_LBIST*MB_MODE_W+:MB_MODE_W]),
      .abort_i      (eng_abort[MB_ENG_LBIST]),
      .busy_o       (eng_busy[MB_ENG_LBIST]),
      .done_o       (eng_done[MB_ENG_LBIST]),
      .result_o     (eng_result[MB_ENG_LBIST*RES_W+:RES_W]),
      .slice_dom_i  (slice_dom),
      .slice_seg_i  (slice_seg),
      .lane_state_o (lane_state),
      .svc_mask_o   (svc_mask),
      .flt_evt_o    (flt_evt[MB_SRC_LOGIC+:3]),
      .flt_cause_o  (flt_cause[MB_SRC_LOGIC+:3]),
      .flt_code_o   (flt_code[MB_SRC_LOGIC*8+:24]),
      .flt_item_o   (flt_item[MB_SRC_LOGIC*8+:24]),
      .scan_in_o    (scan_in_o),
      .scan_out_i   (scan_out_i),
      .scan_en_o    (scan_en_o),
      .cg_en_o      (cg_en_o),
      .test_mode_o  (test_mode_o),
      .iso_req_o    (iso_req_o),
      .iso_ack_i    (iso_ack_i),
      .clamp_o      (clamp_o),
      .dom_rst_n_o  (dom_rst_n_o)
  );

  // IMAGE CHECK
  mb_crc u_crc (
      .clk        (clk),
      .rst_clk_n  (rst_clk_n),
      .frz        (frz),
      .rb_sel_i   (rb_sel[MB_WIN_CRC]),
      .rb_addr_i  (rb_addr),
      .rb_wdata_i (rb_wdata),
      .rb_wr_i    (rb_wr),
      .rb_rd_i    (rb_rd),
      .rb_rdata_o (rb_rdata[MB_WIN_CRC*32+:32]),
      .rb_err_o   (rb_err[MB_WIN_CRC]),
      .start_i    (eng_start[MB_ENG_CRC]),
      .mode_i     (eng_mode[MB_ENG_CRC*MB_MODE_W+:MB_MODE_W]),
      .abort_i    (eng_abort[MB_ENG_CRC]),
      .busy_o     (eng_busy[MB_ENG_CRC]),
      .done_o     (eng_done[MB_ENG_CRC]),
      .result_o   (eng_result[MB_ENG_CRC*RES_W+:RES_W]),
      .flt_evt_o  (flt_evt[MB_SRC_IMG+:2]),
      .flt_cause_o(flt_cause[MB_SRC_IMG+:2]),
      .flt_code_o (flt_code[MB_SRC_IMG*8+:16]),
      .flt_item_o (flt_item[MB_SRC_IMG*8+:16]),
      .haddr_o    (haddr_o),
      .htrans_o   (htrans_o),
      .hburst_o   (hburst_o),
      .hsize_o    (hsize_o),
      .hwrite_o   (hwrite_o),
      .hprot_o    (hprot_o),
      .hmastlock_o(hmastlock_o),
      .hwdata_o   (hwdata_o),
      .hready_i   (hready_i),
      .hresp_i    (hresp_i),
      .hrdata_i   (hrdata_i)
  );

  // RUN-TIME SCHEDULER (large build only)
  generate
    if (MB_HAS_RTS != 0) begin : g_rts
      mb_rts #(
          .NDOM  (MB_NDOM),
          .NMEM  (MB_NMEM),
          .MEM_AW(MB_MEM_AW)
      ) u_rts (
          .clk              (clk),
          .rst_clk_n        (rst_clk_n),
          .frz              (frz),
          .rb_sel_i         (rb_sel[MB_WIN_RTS]),
          .rb_addr_i        (rb_addr),
          .rb_wdata_i       (rb_wdata),
          .rb_wr_i          (rb_wr),
          .rb_rd_i          (rb_rd),
          .rb_rdata_o       (rb_rdata[MB_WIN_RTS*32+:32]),
          .rb_err_o         (rb_err[MB_WIN_RTS]),
          .rts_win_i        (rts_win_i),
          .rts_busy_o       (rts_busy_o),
          .sched_en_i       (sched_en),
          .rts_req_o        (rts_req),
          .rts_eng_o        (rts_eng),
          .rts_mode_o       (rts_mode),
          .rts_gnt_i        (rts_gnt),
          .rts_done_i       (rts_done),
          .rts_result_i     (rts_result),
          .slice_dom_o      (slice_dom),
          .slice_seg_o      (slice_seg),
          .svc_mask_i       (svc_mask),
          .lane_state_i     (lane_state),
          .slice_mem_o      (slice_mem),
          .slice_words_o    (slice_words),
          .slice_addr_o     (slice_addr),
          .slice_next_addr_i(slice_next_addr),
          .flt_evt_o        (flt_evt[MB_SRC_RTS_PERIOD]),
          .flt_cause_o      (flt_cause[MB_SRC_RTS_PERIOD]),
          .flt_code_o       (flt_code[MB_SRC_RTS_PERIOD*8+:8]),
          .flt_item_o       (flt_item[MB_SRC_RTS_PERIOD*8+:8])
      );
    end else begin : g_no_rts
      assign rts_req = 1'b0;
      assign rts_eng = 1'b0;
      assign rts_mode = 6'd0;
      assign flt_evt[MB_SRC_RTS_PERIOD] = 1'b0;
      assign flt_cause[MB_SRC_RTS_PERIOD] = 1'b0;
      assign flt_code[MB_SRC_RTS_PERIOD*8+:8] = 8'd0;
      assign flt_item[MB_SRC_RTS_PERIOD*8+:8] = 8'd0;
      assign rb_rdata[MB_WIN_RTS*32+:32] = 32'd0;
      assign rb_err[MB_WIN_RTS] = 1'b0;
      assign rts_busy_o = 1'b0;
      assign slice_dom = 2'd0;
      assign slice_seg = 2'd0;
      assign slice_mem = 4'd0;
      assign slice_words = 13'd0;
      assign slice_addr = {MB_MEM_AW{1'b0}};
      wire unused_rts = ^{
        rb_sel[MB_WIN_RTS],
        sched_en,
        rts_gnt,
        rts_done,
        rts_result,
        rts_win_i,
        slice_next_addr,
        svc_mask,
        lane_state
      };
    end
  endgenerate

endmodule
