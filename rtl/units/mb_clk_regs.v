// Clock monitor registers, engine handshake and fault events on clk.
`include "mb_widths.vh"
module mb_clk_regs #(
    parameter integer NCLK = 4,
    parameter integer CNT_W = 16,
    parameter integer NREG = 1 + 4 * NCLK,
    parameter [NREG*32-1:0] DEF_WORDS = {(NREG * 32) {1'b0}}
) (
    input  wire                    clk,
    input  wire                    rst_clk_n,
    input  wire                    rst_ret_clk_n,
    input  wire                    frz,
    input  wire                    rst_chan_clk_n,    // warm handshake reset, either side
    input  wire                    rst_rchan_clk_n,   // retained handshake reset
    // register bus
    input  wire                    rb_sel_i,
    input  wire [            11:0] rb_addr_i,
    input  wire [            31:0] rb_wdata_i,
    input  wire                    rb_wr_i,
    input  wire                    rb_rd_i,
    output reg  [            31:0] rb_rdata_o,
    output wire                    rb_err_o,
    // engine handshake
    input  wire                    start_i,
    input  wire [  `MB_MODE_W-1:0] mode_i,
    input  wire                    abort_i,
    output reg                     busy_o,
    output reg                     done_o,
    output reg  [   `MB_RES_W-1:0] result_o,
    input  wire [            23:0] clk_wdog_limit_i,
    // fault sources CLK, CLK_DRIFT, CLK_CFG
    output reg  [             2:0] flt_evt_o,
    output reg  [             2:0] flt_cause_o,
    output reg  [3*`MB_CODE_W-1:0] flt_code_o,
    output reg  [3*`MB_ITEM_W-1:0] flt_item_o,
    input  wire                    flt_clk_clr_i,
    // crossings to and from the core
    output wire                    cmd_valid_o,
    output wire [            24:0] cmd_data_o,
    input  wire                    cmd_ready_i,
    input  wire                    res_valid_i,
    input  wire [   `MB_RES_W-1:0] res_data_i,
    input  wire                    evt_valid_i,
    input  wire [            17:0] evt_data_i,
    input  wire                    sts_valid_i,
    input  wire [            31:0] sts_data_i,
    output wire                    load_valid_o,
    output wire [            37:0] load_data_o,
    input  wire                    load_ready_i,
    output wire                    clr_valid_o,
    input  wire                    clr_ready_i,
    input  wire                    any_fail_i,        // clk_ref level
    input  wire                    any_drift_i        // clk_ref level
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = 2;
  localparam integer REG_IDX_W = 5;
  localparam [31:0] MASK_CTRL = 32'h833F_0FFF;
  localparam [31:0] MASK_CFG = 32'h0000_0037;
  localparam [31:0] MASK_EXP = 32'h0000_7FFF;
  localparam [31:0] MASK_BAND = 32'h0FFF_0FFF;
  localparam [31:0] MASK_TMO = 32'h0FFF_0FFF;
  localparam [NREG*32-1:0] WORD_MASKS = {
    {NCLK{MASK_TMO, MASK_BAND, MASK_EXP, MASK_CFG}}, MASK_CTRL
  };
  localparam [11:0] OFS_CTRL = 12'h000;
  localparam [11:0] OFS_STATUS = 12'h004;
  localparam [11:0] OFS_RESULT = 12'h008;
  localparam [2:0] OFS_STATE = 3'd4;  // slot of STATE inside a clock block
  localparam [1:0] EVT_FAIL = 2'd0;
  localparam [1:0] EVT_DRIFT = 2'd1;
  localparam [1:0] EVT_CFG = 2'd2;
  localparam [2:0] NCLK_N = NCLK[2:0];

  // The mode word carries only the owner, which the monitor does not need.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] reg_mode_unused = mode_i;
  /* verilator lint_on UNUSEDSIGNAL */

  integer k;
  integer r;

  // HANDSHAKE STATE
  wire reg_chan_up;
  wire reg_rchan_up;
  reg reg_chan_up_q;

  mb_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_chan_sync (
      .clk  (clk),
      .rst_n(rst_clk_n),
      .d_i  (rst_chan_clk_n),
      .q_o  (reg_chan_up)
  );

  mb_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_rchan_sync (
      .clk  (clk),
      .rst_n(rst_ret_clk_n),
      .d_i  (rst_rchan_clk_n),
      .q_o  (reg_rchan_up)
  );

  // ADDRESS DECODE
  wire [          2:0] reg_blk;  // 0 global, k+1 clock k
  wire [          2:0] reg_slot;
  wire                 reg_in_clk;
  reg  [REG_IDX_W-1:0] reg_widx;
  reg                  reg_whit;

  assign reg_blk = rb_addr_i[7:5];
  assign reg_slot = rb_addr_i[4:2];
  assign reg_in_clk = (rb_addr_i[11:8] == 4'd0) && (rb_addr_i[1:0] == 2'd0) &&
      (reg_blk != 3'd0) && (reg_blk <= NCLK_N);

  always @(*) begin
    reg_whit = 1'b0;
    reg_widx = {REG_IDX_W{1'b0}};
    if (rb_addr_i == OFS_CTRL) begin
      reg_whit = 1'b1;
    end else if (reg_in_clk && (reg_slot < OFS_STATE)) begin
      reg_whit = 1'b1;
      reg_widx = {reg_blk[2:0] - 3'd1, reg_slot[1:0]} + 5'd1;
    end
  end

  // REGISTERS AND LOAD
  // Writes in a busy cycle are held until done and reg_core_q keeps the
  // older words meanwhile, because the core must not take them into the run.
  reg  [  NREG*32-1:0] reg_word_q;
  reg  [  NREG*32-1:0] reg_word_d;
  reg  [  NREG*32-1:0] reg_core_q;  // words bound for the core
  reg  [     NREG-1:0] reg_dirty_q;
  reg  [     NREG-1:0] reg_held_q;  // written during the run
  reg  [     NREG-1:0] reg_written;
  reg  [     NREG-1:0] reg_dirty_clr;
  reg  [REG_IDX_W-1:0] reg_load_idx;
  reg  [         31:0] reg_load_word;
  wire                 reg_write;
  wire                 reg_hold;
  wire                 reg_load_send;
  wire                 reg_load_last;
  wire                 reg_loading;

  assign reg_write = rb_sel_i && rb_wr_i && reg_whit;
  assign reg_hold  = busy_o && !done_o;

  always @(*) begin
    reg_load_idx  = {REG_IDX_W{1'b0}};
    reg_load_word = 32'd0;
    for (r = NREG - 1; r >= 0; r = r - 1) begin
      if (reg_dirty_q[r]) begin
        reg_load_idx  = r[REG_IDX_W-1:0];
        reg_load_word = reg_core_q[r*32+:32];
      end
    end
    reg_dirty_clr = {NREG{1'b0}};
    reg_written   = {NREG{1'b0}};
    reg_word_d    = reg_word_q;
    for (r = 0; r < NREG; r = r + 1) begin
      reg_dirty_clr[r] = reg_load_send && (reg_load_idx == r[REG_IDX_W-1:0]);
      reg_written[r]   = reg_write && (reg_widx == r[REG_IDX_W-1:0]);
      if (reg_written[r]) begin
        reg_word_d[r*32+:32] = rb_wdata_i & WORD_MASKS[r*32+:32];
      end
    end
  end

  assign reg_load_send = (reg_dirty_q != {NREG{1'b0}}) && load_ready_i && reg_chan_up;
  // CTRL.HOLD keeps the core from committing until software clears it
  assign reg_load_last = ((reg_dirty_q & ~reg_dirty_clr) == {NREG{1'b0}}) && !reg_core_q[31];
  assign load_valid_o = reg_load_send;
  assign load_data_o = {reg_load_last, reg_load_idx, reg_load_word};

  // every register is sent again once the handshake is up after a reset
  assign reg_loading = ((reg_dirty_q | reg_held_q) != {NREG{1'b0}}) || !load_ready_i ||
      !reg_chan_up_q;

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      reg_word_q    <= DEF_WORDS;
      reg_core_q    <= DEF_WORDS;
      reg_dirty_q   <= {NREG{1'b0}};
      reg_held_q    <= {NREG{1'b0}};
      reg_chan_up_q <= 1'b0;
    end else begin
      reg_chan_up_q <= reg_chan_up;
      reg_word_q    <= reg_word_d;
      if (!reg_hold) begin
        reg_core_q <= reg_word_d;
      end

      // held writes join the changed words in the done cycle
      if (reg_hold) begin
        reg_held_q <= reg_held_q | reg_written;
      end else begin
        reg_held_q <= {NREG{1'b0}};
      end

      // either side may have lost its settings, so everything is sent again
      if (reg_chan_up && !reg_chan_up_q) begin
        reg_dirty_q <= {NREG{1'b1}};
      end else if (reg_hold) begin
        reg_dirty_q <= reg_dirty_q & ~reg_dirty_clr;
      end else begin
        reg_dirty_q <= (reg_dirty_q & ~reg_dirty_clr) | reg_written | reg_held_q;
      end
    end
  end

  // ENGINE HANDSHAKE
  reg         eng_start_pend_q;
  reg         eng_sent_q;
  reg         eng_abort_sent_q;
  reg  [23:0] eng_limit_q;
  reg         eng_done_d;
  reg  [22:0] eng_result_d;
  wire        eng_take;
  wire        eng_cancel;
  wire        eng_send_start;
  wire        eng_send_abort;
  wire        eng_lost;

  assign eng_take = start_i && !busy_o;
  assign eng_cancel = eng_start_pend_q && abort_i;
  // A start also waits out the cycle in which the handshake comes up, because
  // the resend of every register is marked only at the end of that cycle.
  assign eng_send_start = eng_start_pend_q && !abort_i && reg_chan_up && reg_chan_up_q &&
      cmd_ready_i && (reg_dirty_q == {NREG{1'b0}}) && load_ready_i;
  assign eng_send_abort = eng_sent_q && abort_i && !eng_abort_sent_q && reg_chan_up && cmd_ready_i;
  assign eng_lost = eng_sent_q && !reg_chan_up;
  assign cmd_valid_o = eng_send_start || eng_send_abort;
  assign cmd_data_o = eng_send_start ? {1'b0, eng_limit_q} : {1'b1, 24'd0};

  always @(*) begin
    eng_done_d   = 1'b0;
    eng_result_d = result_o;
    if (eng_cancel) begin
      eng_done_d   = 1'b1;
      eng_result_d = {MB_ST_ABORTED, MB_UNIT_CLK, MB_CODE_NONE, 8'd0};
    end else if (eng_sent_q && res_valid_i) begin
      eng_done_d   = 1'b1;
      eng_result_d = res_data_i;
    end else if (eng_lost) begin
      eng_done_d   = 1'b1;
      eng_result_d = {MB_ST_ABORTED, MB_UNIT_CLK, MB_CODE_ABORT_RESET, 8'd0};
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      busy_o           <= 1'b0;
      done_o           <= 1'b0;
      result_o         <= 23'd0;
      eng_start_pend_q <= 1'b0;
      eng_sent_q       <= 1'b0;
      eng_abort_sent_q <= 1'b0;
      eng_limit_q      <= 24'd0;
    end else begin
      busy_o   <= eng_take || (busy_o && !done_o);
      done_o   <= eng_done_d;
      result_o <= eng_result_d;
      if (eng_take) begin
        eng_start_pend_q <= 1'b1;
        eng_limit_q      <= clk_wdog_limit_i;
      end else if (eng_send_start || eng_cancel) begin
        eng_start_pend_q <= 1'b0;
      end
      if (eng_done_d) begin
        eng_sent_q       <= 1'b0;
        eng_abort_sent_q <= 1'b0;
      end else begin
        if (eng_send_start) begin
          eng_sent_q <= 1'b1;
        end
        if (eng_send_abort) begin
          eng_abort_sent_q <= 1'b1;
        end
      end
    end
  end

  // FAULT EVENTS
  wire fail_s2;
  wire drift_s2;
  reg [2:0] evt_in;

  mb_sync2 #(
      .WIDTH(2),
      .RESET_VALUE(2'b00)
  ) u_level_sync (
      .clk  (clk),
      .rst_n(rst_clk_n),
      .d_i  ({any_drift_i, any_fail_i}),
      .q_o  ({drift_s2, fail_s2})
  );

  always @(*) begin
    evt_in[0] = evt_valid_i && (evt_data_i[17:16] == EVT_FAIL);
    evt_in[1] = evt_valid_i && (evt_data_i[17:16] == EVT_DRIFT);
    evt_in[2] = evt_valid_i && (evt_data_i[17:16] == EVT_CFG);
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      flt_evt_o   <= 3'b000;
      flt_cause_o <= 3'b000;
      flt_code_o  <= 24'd0;
      flt_item_o  <= 24'd0;
    end else begin
      flt_evt_o   <= evt_in;
      flt_cause_o <= {evt_in[2], drift_s2 || evt_in[1], fail_s2 || evt_in[0]};
      for (k = 0; k < 3; k = k + 1) begin
        if (evt_in[k]) begin
          flt_code_o[k*8+:8] <= evt_data_i[15:8];
          flt_item_o[k*8+:8] <= evt_data_i[7:0];
        end
      end
    end
  end

  // STATUS COPIES
  reg  [    NCLK*3-1:0] sts_state_q;
  reg  [      NCLK-1:0] sts_drift_q;
  reg  [    NCLK*8-1:0] sts_code_q;
  reg  [NCLK*CNT_W-1:0] sts_count_q;
  reg                   sts_fallback_q;
  reg                   sts_fatal_q;
  wire [     IDX_W-1:0] sts_idx;

  assign sts_idx = sts_data_i[29:28];

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      sts_state_q    <= {(NCLK * 3) {1'b0}};
      sts_drift_q    <= {NCLK{1'b0}};
      sts_code_q     <= {(NCLK * 8) {1'b0}};
      sts_count_q    <= {(NCLK * CNT_W) {1'b0}};
      sts_fallback_q <= 1'b1;
      sts_fatal_q    <= 1'b0;
    end else if (sts_valid_i) begin
      sts_fallback_q <= sts_data_i[31];
      sts_fatal_q    <= sts_data_i[30];
      for (k = 0; k < NCLK; k = k + 1) begin
        if (sts_idx == k[IDX_W-1:0]) begin
          sts_state_q[k*3+:3]         <= sts_data_i[27:25];
          sts_drift_q[k]              <= sts_data_i[24];
          sts_code_q[k*8+:8]          <= sts_data_i[23:16];
          sts_count_q[k*CNT_W+:CNT_W] <= sts_data_i[CNT_W-1:0];
        end
      end
    end
  end

  // FATAL CLEAR
  // The clear path is retained, so nothing changes it while the freeze is high.
  reg clr_pend_q;

  assign clr_valid_o = clr_pend_q && clr_ready_i && reg_rchan_up && !frz;

  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      clr_pend_q <= 1'b0;
    end else if (!frz) begin
      if (flt_clk_clr_i) begin
        clr_pend_q <= 1'b1;
      end else if (clr_valid_o) begin
        clr_pend_q <= 1'b0;
      end
    end
  end

  // READ DATA
  reg [31:0] rd_data;
  reg [NCLK-1:0] rd_passed;
  reg [NCLK-1:0] rd_failed;

  always @(*) begin
    for (k = 0; k < NCLK; k = k + 1) begin
      rd_passed[k] = (sts_state_q[k*3+:3] == 3'd3);
      rd_failed[k] = (sts_state_q[k*3+:3] == 3'd4);
    end
    rd_data = 32'd0;
    if (rb_addr_i == OFS_CTRL) begin
      rd_data = reg_word_q[31:0];
    end else if (rb_addr_i == OFS_STATUS) begin
      rd_data[0]        = busy_o;
      rd_data[1]        = reg_loading;
      rd_data[2]        = sts_fallback_q;
      rd_data[3]        = sts_fatal_q;
      rd_data[8+:NCLK]  = rd_passed;
      rd_data[12+:NCLK] = rd_failed;
      rd_data[16+:NCLK] = sts_drift_q;
    end else if (rb_addr_i == OFS_RESULT) begin
      rd_data[22:0] = result_o;
    end else if (reg_in_clk) begin
      for (k = 0; k < NCLK; k = k + 1) begin
        if (reg_blk == k[2:0] + 3'd1) begin
          if (reg_slot == OFS_STATE) begin
            rd_data[2:0]   = sts_state_q[k*3+:3];
            rd_data[3]     = sts_drift_q[k];
            rd_data[15:8]  = sts_code_q[k*8+:8];
            rd_data[31:16] = sts_count_q[k*CNT_W+:16];
          end
        end
      end
      if (reg_whit) begin
        for (r = 1; r < NREG; r = r + 1) begin
          if (reg_widx == r[REG_IDX_W-1:0]) begin
            rd_data = reg_word_q[r*32+:32];
          end
        end
      end
    end
  end

  assign rb_err_o = 1'b0;

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rb_rdata_o <= 32'd0;
    end else if (rb_sel_i && rb_rd_i) begin
      rb_rdata_o <= rd_data;
    end
  end

endmodule
