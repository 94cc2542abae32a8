// APB4 slave and JTAG bridge with window decode, run keys and the window-0 registers.
`include "mb_widths.vh"
module mb_reg #(
    parameter integer BUILD   = 0,
    parameter integer HAS_RTS = 1
) (
    input  wire                            clk,
    input  wire                            rst_clk_n,
    input  wire                            rst_ret_clk_n,
    input  wire                            frz,
    // APB4
    input  wire                            psel_i,
    input  wire                            penable_i,
    input  wire                            pwrite_i,
    input  wire [                    15:0] paddr_i,
    input  wire [                    31:0] pwdata_i,
    input  wire [                     3:0] pstrb_i,
    input  wire [                     2:0] pprot_i,
    output wire                            pready_o,
    output wire                            pslverr_o,
    output reg  [                    31:0] prdata_o,
    // JTAG crossing
    input  wire                            jtag_req_tgl_i,
    input  wire [                     1:0] jtag_op_i,
    input  wire [                    13:0] jtag_addr_i,
    input  wire [                    31:0] jtag_wdata_i,
    output wire                            jtag_ack_tgl_o,
    output wire                            jtag_fail_o,
    output wire [                    31:0] jtag_rdata_o,
    input  wire                            trst_n_i,
    input  wire                            jtag_unlock_i,
    // register bus
    output wire [                    10:0] rb_sel_o,
    output wire [                    11:0] rb_addr_o,
    output wire [                    31:0] rb_wdata_o,
    output wire                            rb_wr_o,
    output wire                            rb_rd_o,
    input  wire [                   351:0] rb_rdata_i,
    input  wire [                    10:0] rb_err_i,
    // keys
    output wire                            run_req_o,
    output wire [           `MB_TGT_W-1:0] run_tgt_o,
    output wire [`MB_MODE_W-`MB_OWN_W-1:0] run_mode_o,
    output wire                            run_stop_o,
    output wire                            chk_req_o,
    output wire                            chk_fi_o,
    output wire                            chk_stop_o,
    output wire                            key_port_o,
    // access fault source
    output wire                            flt_evt_o,
    output wire                            flt_cause_o,
    output wire [          `MB_CODE_W-1:0] flt_code_o,
    output wire [          `MB_ITEM_W-1:0] flt_item_o,
    // result bank writes from mb_seq
    input  wire                            post_begin_i,
    input  wire                            rec_wr_i,
    input  wire [           `MB_STG_W-1:0] rec_stage_i,
    input  wire [           `MB_RES_W-1:0] rec_res_i,
    input  wire                            fail_wr_i,
    input  wire [           `MB_STG_W-1:0] fail_stage_i,
    input  wire [           `MB_RES_W-1:0] fail_res_i,
    input  wire                            pend_wr_i,
    input  wire [           `MB_RES_W-1:0] pend_res_i,
    input  wire                            abort_wr_i,
    input  wire [           `MB_STG_W-1:0] abort_stage_i,
    input  wire [          `MB_CODE_W-1:0] abort_code_i,
    input  wire [           `MB_STG_W-1:0] cur_stage_i,
    input  wire                            post_end_i,
    input  wire [                     1:0] post_port_i,
    output wire                            bank_ready_o,
    // run status from mb_seq
    input  wire                            post_done_ev_i,
    input  wire                            post_pass_i,
    input  wire                            sw_done_ev_i,
    input  wire                            sw_pass_i,
    input  wire                            chk_done_ev_i,
    input  wire                            chk_pass_i,
    input  wire                            busy_ev_i,
    input  wire                            post_busy_i,
    input  wire                            sw_busy_i,
    input  wire                            sw_port_i,
    input  wire                            sched_on_i,
    input  wire                            clk_degraded_i,
    output wire                            reg_irq_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // FIELDS
  localparam integer WIN_W = 4;
  localparam integer OFS_W = 12;
  localparam integer DATA_W = 32;
  localparam integer EVT_W = 8;
  localparam [3:0] LAST_WIN_SMALL = MB_WIN_CRC[3:0];
  localparam [3:0] LAST_WIN = (HAS_RTS != 0) ? MB_WIN_RTS[3:0] : LAST_WIN_SMALL;
  localparam [15:0] ID_MAGIC = 16'h4D42;
  localparam [7:0] ID_REV = 8'h01;
  localparam [31:0] ID_VALUE = {ID_MAGIC, ID_REV, BUILD[7:0]};

  // WINDOW 0 WORDS (offset / 4)
  localparam [9:0] WORD_ID = 10'h000;
  localparam [9:0] WORD_RUN_CTRL = 10'h001;
  localparam [9:0] WORD_SELFCHK = 10'h002;
  localparam [9:0] WORD_STATUS = 10'h003;
  localparam [9:0] WORD_IRQ_EN = 10'h004;
  localparam [9:0] WORD_BANK_CLR = 10'h041;
  localparam [3:0] BANK_PAGE = 4'h1;  // offsets 0x100 to 0x1FC

  // STATUS EVENT BITS
  localparam integer EV_POST_DONE = 0;
  localparam integer EV_POST_FAIL = 1;
  localparam integer EV_SW_DONE = 2;
  localparam integer EV_SW_FAIL = 3;
  localparam integer EV_CHK_DONE = 4;
  localparam integer EV_CHK_FAIL = 5;
  localparam integer EV_BUSY = 6;
  localparam integer EV_ACCESS = 7;

  // Address bits [1:0], PPROT[2:1] and the window-0 slot of the read
  // inputs carry nothing this slave uses. PENABLE is not needed because
  // the slave tracks the transfer phases itself.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     penable_unused = penable_i;
  wire    [           1:0] paddr_byte_unused = paddr_i[1:0];
  wire    [           1:0] pprot_high_unused = pprot_i[2:1];
  wire    [      DATA_W:0] win0_in_unused = {rb_rdata_i[DATA_W-1:0], rb_err_i[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // APB STATE
  reg                      busy_q;
  reg                      pready_q;
  reg                      pslverr_q;
  reg                      rd_wait_q;
  reg                      rd_unmapped_q;
  reg     [MB_NUM_WIN-1:0] rd_sel_q;

  // REGISTER BUS
  reg     [MB_NUM_WIN-1:0] rb_sel_q;
  reg     [     OFS_W-1:0] rb_addr_q;
  reg     [    DATA_W-1:0] rb_wdata_q;
  reg                      rb_wr_q;
  reg                      rb_rd_q;
  reg                      rb_jtag_q;  // bus cycle of a JTAG access
  reg     [MB_NUM_WIN-1:0] jtag_rd_sel_q;

  // WINDOW 0
  reg     [           3:0] run_tgt_q;
  reg     [           5:0] run_mode_q;
  reg                      chk_fi_q;
  reg     [     EVT_W-1:0] status_q;
  reg     [     EVT_W-1:0] irq_en_q;
  reg     [    DATA_W-1:0] win0_rdata_q;
  reg                      run_req_q;
  reg                      run_stop_q;
  reg                      chk_req_q;
  reg                      chk_stop_q;
  reg                      key_port_q;
  reg                      flt_evt_q;
  reg     [           7:0] flt_code_q;
  reg     [           7:0] flt_item_q;

  wire    [     WIN_W-1:0] win;
  wire                     mapped;
  wire                     start;
  wire                     wr_start;
  wire                     rd_start;
  wire                     wr_ok;
  wire                     wr_err;
  wire                     access_fault;
  reg     [MB_NUM_WIN-1:0] win_onehot;

  wire                     jtag_take;
  wire                     jtag_wr;
  wire    [          13:0] jtag_addr;
  wire    [    DATA_W-1:0] jtag_wdata;
  reg     [MB_NUM_WIN-1:0] jtag_onehot;
  reg                      jtag_rd_err;
  reg     [    DATA_W-1:0] jtag_rd_mux;

  wire                     win0_wr;
  wire                     win0_rd;
  wire    [           9:0] win0_word;
  wire                     key_start;
  wire                     bank_clr;
  wire    [     EVT_W-1:0] status_set;
  wire    [     EVT_W-1:0] status_d;
  wire    [    DATA_W-1:0] bank_rdata;
  reg     [    DATA_W-1:0] win0_rdata_d;

  reg                      rd_err;
  reg     [    DATA_W-1:0] rd_mux;
  integer                  w;
  integer                  r;

  // DECODE
  // A transfer starts whenever PSEL is high and the slave is idle, so a
  // master left in its access phase across a warm reset is still served.
  assign win = paddr_i[15:12];
  assign mapped = (win <= LAST_WIN) || (win == MB_WIN_REP[WIN_W-1:0]);
  assign start = psel_i & ~busy_q & ~frz;
  assign wr_start = start & pwrite_i;
  assign rd_start = start & ~pwrite_i;
  assign wr_err = ~pprot_i[0] | (pstrb_i != 4'b1111) | ~mapped;
  assign wr_ok = wr_start & ~wr_err;
  assign access_fault = wr_start & ~pprot_i[0];

  always @(*) begin
    for (w = 0; w < MB_NUM_WIN; w = w + 1) begin
      win_onehot[w]  = (win == w[WIN_W-1:0]);
      jtag_onehot[w] = (jtag_addr[13:10] == w[WIN_W-1:0]);
    end
  end

  // JTAG BRIDGE
  // The bridge takes the bus only in a cycle without an APB start, so the
  // APB timing is that of a slave without JTAG.
  mb_tap_bridge #(
      .HAS_RTS(HAS_RTS)
  ) u_bridge (
      .clk           (clk),
      .rst_ret_clk_n (rst_ret_clk_n),
      .frz           (frz),
      .jtag_req_tgl_i(jtag_req_tgl_i),
      .jtag_op_i     (jtag_op_i),
      .jtag_addr_i   (jtag_addr_i),
      .jtag_wdata_i  (jtag_wdata_i),
      .jtag_ack_tgl_o(jtag_ack_tgl_o),
      .jtag_fail_o   (jtag_fail_o),
      .jtag_rdata_o  (jtag_rdata_o),
      .trst_n_i      (trst_n_i),
      .jtag_unlock_i (jtag_unlock_i),
      .apb_start_i   (start),
      .bus_take_o    (jtag_take),
      .bus_wr_o      (jtag_wr),
      .bus_addr_o    (jtag_addr),
      .bus_wdata_o   (jtag_wdata),
      .rd_data_i     (jtag_rd_mux),
      .rd_err_i      (jtag_rd_err)
  );

  // APB HANDSHAKE
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      busy_q        <= 1'b0;
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      rd_wait_q     <= 1'b0;
      rd_unmapped_q <= 1'b0;
      rd_sel_q      <= {MB_NUM_WIN{1'b0}};
    end else begin
      busy_q        <= start | (busy_q & ~pready_q);
      pready_q      <= wr_start | rd_wait_q;
      pslverr_q     <= (wr_start & wr_err) | (rd_wait_q & rd_unmapped_q);
      rd_wait_q     <= rd_start;
      rd_unmapped_q <= rd_start & ~mapped;
      rd_sel_q      <= rd_wait_q ? rb_sel_q : {MB_NUM_WIN{1'b0}};
    end
  end

  // INTERNAL BUS
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rb_sel_q   <= {MB_NUM_WIN{1'b0}};
      rb_addr_q  <= {OFS_W{1'b0}};
      rb_wdata_q <= {DATA_W{1'b0}};
      rb_wr_q    <= 1'b0;
      rb_rd_q    <= 1'b0;
      rb_jtag_q  <= 1'b0;
    end else begin
      if (jtag_take) begin
        rb_sel_q <= jtag_onehot;
      end else begin
        rb_sel_q <= ((wr_ok | rd_start) & mapped) ? win_onehot : {MB_NUM_WIN{1'b0}};
      end
      rb_wr_q   <= wr_ok | (jtag_take & jtag_wr);
      rb_rd_q   <= (rd_start & mapped) | (jtag_take & ~jtag_wr);
      rb_jtag_q <= jtag_take;
      if (start) begin
        rb_addr_q  <= {paddr_i[OFS_W-1:2], 2'b00};
        rb_wdata_q <= pwdata_i;
      end else if (jtag_take) begin
        rb_addr_q  <= {jtag_addr[OFS_W-3:0], 2'b00};
        rb_wdata_q <= jtag_wdata;
      end
    end
  end

  assign rb_sel_o   = rb_sel_q;
  assign rb_addr_o  = rb_addr_q;
  assign rb_wdata_o = rb_wdata_q;
  assign rb_wr_o    = rb_wr_q;
  assign rb_rd_o    = rb_rd_q;

  // READ RETURN
  always @(*) begin
    rd_err = 1'b0;
    rd_mux = win0_rdata_q & {DATA_W{rd_sel_q[MB_WIN_REG]}};
    for (r = 1; r < MB_NUM_WIN; r = r + 1) begin
      rd_err = rd_err | (rd_sel_q[r] & rb_err_i[r]);
      rd_mux = rd_mux | (rb_rdata_i[r*DATA_W+:DATA_W] & {DATA_W{rd_sel_q[r]}});
    end
    prdata_o = rd_err ? {DATA_W{1'b0}} : rd_mux;
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q | rd_err;

  // JTAG READ RETURN
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      jtag_rd_sel_q <= {MB_NUM_WIN{1'b0}};
    end else begin
      jtag_rd_sel_q <= (rb_jtag_q & rb_rd_q) ? rb_sel_q : {MB_NUM_WIN{1'b0}};
    end
  end

  always @(*) begin
    jtag_rd_err = 1'b0;
    jtag_rd_mux = win0_rdata_q & {DATA_W{jtag_rd_sel_q[MB_WIN_REG]}};
    for (r = 1; r < MB_NUM_WIN; r = r + 1) begin
      jtag_rd_err = jtag_rd_err | (jtag_rd_sel_q[r] & rb_err_i[r]);
      jtag_rd_mux = jtag_rd_mux | (rb_rdata_i[r*DATA_W+:DATA_W] & {DATA_W{jtag_rd_sel_q[r]}});
    end
  end

  // WINDOW 0 ACCESS
  assign win0_wr = rb_wr_q & rb_sel_q[MB_WIN_REG];
  assign win0_rd = rb_rd_q & rb_sel_q[MB_WIN_REG];
  assign win0_word = rb_addr_q[OFS_W-1:2];
  assign key_start = (rb_wdata_q[3:0] == MB_KEY_START);
  assign bank_clr = win0_wr & ~frz & (win0_word == WORD_BANK_CLR) & key_start;

  // STATUS
  assign status_set[EV_POST_DONE] = post_done_ev_i;
  assign status_set[EV_POST_FAIL] = post_done_ev_i & ~post_pass_i;
  assign status_set[EV_SW_DONE] = sw_done_ev_i;
  assign status_set[EV_SW_FAIL] = sw_done_ev_i & ~sw_pass_i;
  assign status_set[EV_CHK_DONE] = chk_done_ev_i;
  assign status_set[EV_CHK_FAIL] = chk_done_ev_i & ~chk_pass_i;
  assign status_set[EV_BUSY] = busy_ev_i;
  assign status_set[EV_ACCESS] = access_fault;

  assign status_d = (status_q & ~((win0_wr && (win0_word == WORD_STATUS)) ?
                                  rb_wdata_q[EVT_W-1:0] : {EVT_W{1'b0}})) | status_set;

  // WINDOW 0 REGISTERS
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      run_tgt_q  <= MB_TGT_POST;
      run_mode_q <= 6'd0;
      chk_fi_q   <= 1'b0;
      status_q   <= {EVT_W{1'b0}};
      irq_en_q   <= {EVT_W{1'b0}};
    end else begin
      status_q <= status_d;
      if (win0_wr && (win0_word == WORD_RUN_CTRL)) begin
        run_tgt_q  <= rb_wdata_q[7:4];
        run_mode_q <= rb_wdata_q[13:8];
      end
      if (win0_wr && (win0_word == WORD_SELFCHK)) begin
        chk_fi_q <= rb_wdata_q[4];
      end
      if (win0_wr && (win0_word == WORD_IRQ_EN)) begin
        irq_en_q <= rb_wdata_q[EVT_W-1:0];
      end
    end
  end

  assign reg_irq_o = |(status_q & irq_en_q);

  // KEYS
  // A key write whose access cycle falls in the freeze is dropped, so no
  // run can be requested while the warm reset is being entered.
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      run_req_q  <= 1'b0;
      run_stop_q <= 1'b0;
      chk_req_q  <= 1'b0;
      chk_stop_q <= 1'b0;
      key_port_q <= 1'b0;
    end else begin
      key_port_q <= rb_jtag_q;
      run_req_q  <= win0_wr & ~frz & (win0_word == WORD_RUN_CTRL) & key_start;
      run_stop_q <= win0_wr & ~frz & (win0_word == WORD_RUN_CTRL) & ~key_start;
      chk_req_q  <= win0_wr & ~frz & (win0_word == WORD_SELFCHK) & key_start;
      chk_stop_q <= win0_wr & ~frz & (win0_word == WORD_SELFCHK) & ~key_start;
    end
  end

  assign run_req_o  = run_req_q;
  assign run_tgt_o  = run_tgt_q;
  assign run_mode_o = run_mode_q;
  assign run_stop_o = run_stop_q;
  assign chk_req_o  = chk_req_q;
  assign chk_fi_o   = chk_fi_q;
  assign chk_stop_o = chk_stop_q;
  assign key_port_o = key_port_q;

  // ACCESS FAULT
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      flt_evt_q  <= 1'b0;
      flt_code_q <= MB_CODE_NONE;
      flt_item_q <= 8'h00;
    end else begin
      flt_evt_q <= access_fault;
      if (access_fault) begin
        flt_code_q <= MB_CODE_ACCESS;
        flt_item_q <= {4'h0, win};
      end
    end
  end

  assign flt_evt_o   = flt_evt_q;
  assign flt_cause_o = flt_evt_q;
  assign flt_code_o  = flt_code_q;
  assign flt_item_o  = flt_item_q;

  // RESULT BANK
  mb_reg_bank u_bank (
      .clk          (clk),
      .rst_ret_clk_n(rst_ret_clk_n),
      .frz          (frz),
      .clr_i        (bank_clr),
      .post_begin_i (post_begin_i),
      .rec_wr_i     (rec_wr_i),
      .rec_stage_i  (rec_stage_i),
      .rec_res_i    (rec_res_i),
      .fail_wr_i    (fail_wr_i),
      .fail_stage_i (fail_stage_i),
      .fail_res_i   (fail_res_i),
      .pend_wr_i    (pend_wr_i),
      .pend_res_i   (pend_res_i),
      .abort_wr_i   (abort_wr_i),
      .abort_stage_i(abort_stage_i),
      .abort_code_i (abort_code_i),
      .cur_stage_i  (cur_stage_i),
      .post_end_i   (post_end_i),
      .post_port_i  (post_port_i),
      .rd_word_i    (win0_word[5:0]),
      .rd_data_o    (bank_rdata),
      .bank_ready_o (bank_ready_o)
  );

  // WINDOW 0 READ DATA
  always @(*) begin
    win0_rdata_d = {DATA_W{1'b0}};
    if (rb_addr_q[OFS_W-1:8] == BANK_PAGE) begin
      win0_rdata_d = bank_rdata;
    end else begin
      case (win0_word)
        WORD_ID: begin
          win0_rdata_d = ID_VALUE;
        end
        WORD_RUN_CTRL: begin
          win0_rdata_d[7:4]  = run_tgt_q;
          win0_rdata_d[13:8] = run_mode_q;
        end
        WORD_SELFCHK: begin
          win0_rdata_d[4] = chk_fi_q;
        end
        WORD_STATUS: begin
          win0_rdata_d[EVT_W-1:0] = status_q;
          win0_rdata_d[16]        = post_busy_i;
          win0_rdata_d[17]        = sw_busy_i;
          win0_rdata_d[18]        = sched_on_i;
          win0_rdata_d[19]        = clk_degraded_i;
          win0_rdata_d[20]        = sw_port_i;
        end
        WORD_IRQ_EN: begin
          win0_rdata_d[EVT_W-1:0] = irq_en_q;
        end
        default: begin
          win0_rdata_d = {DATA_W{1'b0}};
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      win0_rdata_q <= {DATA_W{1'b0}};
    end else if (win0_rd) begin
      win0_rdata_q <= win0_rdata_d;
    end
  end

endmodule
