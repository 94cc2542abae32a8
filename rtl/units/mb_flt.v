// Fault collector driving the safety error output and the interrupt.
`include "mb_widths.vh"
module mb_flt (
    input  wire                              clk,
    input  wire                              rst_clk_n,
    input  wire                              rst_ret_clk_n,
    input  wire                              frz,
    // register bus
    input  wire                              rb_sel_i,
    input  wire [                      11:0] rb_addr_i,
    input  wire [                      31:0] rb_wdata_i,
    input  wire                              rb_wr_i,
    input  wire                              rb_rd_i,
    output wire [                      31:0] rb_rdata_o,
    output wire                              rb_err_o,
    // fault sources
    input  wire [                      15:0] flt_evt_i,
    input  wire [                      15:0] flt_cause_i,
    input  wire [`MB_NUM_SRC*`MB_CODE_W-1:0] flt_code_i,
    input  wire [`MB_NUM_SRC*`MB_ITEM_W-1:0] flt_item_i,
    input  wire                              reg_irq_i,
    // outputs
    output wire                              flt_err_n_o,
    output wire                              irq_o,
    output wire                              flt_clk_clr_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // FIELDS
  localparam integer SRC_W = MB_NUM_SRC;
  localparam integer SRC_IDX_W = 4;
  localparam integer CNT_W = 8;
  localparam integer TIME_W = 32;
  localparam integer MIN_ACT_W = 16;
  localparam [MIN_ACT_W-1:0] MIN_ACT_RESET = 16'd1024;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [SRC_W-1:0] FATAL = MB_SRC_FATAL;

  // WORDS (offset / 4)
  localparam [9:0] WORD_STATUS = 10'h000;
  localparam [9:0] WORD_CAUSE = 10'h001;
  localparam [9:0] WORD_IRQ_EN = 10'h002;
  localparam [9:0] WORD_CTRL = 10'h003;
  localparam [9:0] WORD_MIN_ACT = 10'h004;
  localparam [9:0] WORD_ERR = 10'h005;
  localparam [9:0] WORD_FIRST = 10'h008;
  localparam [9:0] WORD_FIRST_TIME = 10'h009;
  localparam [9:0] WORD_COUNT0 = 10'h010;
  localparam [9:0] WORD_COUNT3 = 10'h013;

  // The byte offset bits are always zero on the register bus, and no
  // register of this window uses write data bits [30:16].
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [            1:0] addr_byte_unused = rb_addr_i[1:0];
  wire    [           14:0] wdata_high_unused = rb_wdata_i[30:16];
  /* verilator lint_on UNUSEDSIGNAL */

  // STATE
  reg     [      SRC_W-1:0] status_ret_q;  // fatal bits
  reg     [      SRC_W-1:0] status_clk_q;  // non-fatal bits
  reg     [      SRC_W-1:0] irq_en_q;
  reg     [SRC_W*CNT_W-1:0] count_q;
  reg     [  MIN_ACT_W-1:0] min_act_q;
  reg                       first_valid_q;
  reg     [  SRC_IDX_W-1:0] first_src_q;
  reg     [            7:0] first_code_q;
  reg     [            7:0] first_item_q;
  reg     [     TIME_W-1:0] first_time_q;
  reg     [     TIME_W-1:0] cycle_q;
  reg                       err_n_q;
  reg     [  MIN_ACT_W-1:0] timer_q;
  reg                       irq_q;
  reg                       clk_clr_q;
  reg     [           31:0] rdata_q;

  wire                      wr;
  wire                      rd;
  wire    [            9:0] word;
  wire    [      SRC_W-1:0] w1c;
  wire    [      SRC_W-1:0] clear_ok;
  wire    [      SRC_W-1:0] status;
  wire    [      SRC_W-1:0] status_d;
  wire                      count_clr;
  wire                      first_clr;
  wire                      first_load;
  wire                      fatal_set;
  wire                      fatal_evt;
  wire                      timer_done;
  reg     [SRC_W*CNT_W-1:0] count_d;
  reg     [  SRC_IDX_W-1:0] evt_src;
  reg     [           31:0] rdata_d;
  integer                   s;
  integer                   p;

  // REGISTER ACCESS
  assign wr        = rb_sel_i & rb_wr_i;
  assign rd        = rb_sel_i & rb_rd_i;
  assign word      = rb_addr_i[11:2];
  assign count_clr = wr & (word == WORD_CTRL) & rb_wdata_i[0];
  assign first_clr = wr & (word == WORD_FIRST) & rb_wdata_i[31];

  // STATUS
  // A clear is refused while the cause persists or a new event arrives,
  // so a live fault can never be cleared by software.
  assign w1c       = (wr && (word == WORD_STATUS)) ? rb_wdata_i[SRC_W-1:0] : {SRC_W{1'b0}};
  assign clear_ok  = w1c & ~flt_cause_i & ~flt_evt_i;
  assign status    = (status_ret_q & FATAL) | (status_clk_q & ~FATAL);
  assign status_d  = (status & ~clear_ok) | flt_evt_i;

  // In the freeze a fatal event still sets its bit, up to the internal
  // reset, but nothing is cleared. A set comes from clk flops that the
  // internal reset clears at an edge, while a clear comes from the bus.
  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      status_ret_q <= {SRC_W{1'b0}};
    end else if (frz) begin
      status_ret_q <= (status_ret_q | flt_evt_i) & FATAL;
    end else begin
      status_ret_q <= status_d & FATAL;
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      status_clk_q <= {SRC_W{1'b0}};
    end else begin
      status_clk_q <= status_d & ~FATAL;
    end
  end

  // COUNTS
  always @(*) begin
    count_d = count_clr ? {(SRC_W * CNT_W) {1'b0}} : count_q;
    for (s = 0; s < SRC_W; s = s + 1) begin
      if (flt_evt_i[s] && (count_d[s*CNT_W+:CNT_W] != CNT_MAX)) begin
        count_d[s*CNT_W+:CNT_W] = count_d[s*CNT_W+:CNT_W] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      count_q <= {(SRC_W * CNT_W) {1'b0}};
    end else begin
      count_q <= count_d;
    end
  end

  // FIRST FAULT
  always @(*) begin
    evt_src = {SRC_IDX_W{1'b0}};
    for (p = SRC_W - 1; p >= 0; p = p - 1) begin
      if (flt_evt_i[p]) begin
        evt_src = p[SRC_IDX_W-1:0];
      end
    end
  end

  assign first_load = (|flt_evt_i) & ~(first_valid_q & ~first_clr);

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      cycle_q       <= {TIME_W{1'b0}};
      first_valid_q <= 1'b0;
      first_src_q   <= {SRC_IDX_W{1'b0}};
      first_code_q  <= MB_CODE_NONE;
      first_item_q  <= 8'h00;
      first_time_q  <= {TIME_W{1'b0}};
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (first_load) begin
        first_valid_q <= 1'b1;
        first_src_q   <= evt_src;
        first_code_q  <= flt_code_i[evt_src*8+:8];
        first_item_q  <= flt_item_i[evt_src*8+:8];
        first_time_q  <= cycle_q;
      end else if (first_clr) begin
        first_valid_q <= 1'b0;
      end
    end
  end

  // CONFIGURATION
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      irq_en_q  <= {SRC_W{1'b0}};
      min_act_q <= MIN_ACT_RESET;
    end else begin
      if (wr && (word == WORD_IRQ_EN)) begin
        irq_en_q <= rb_wdata_i[SRC_W-1:0];
      end
      if (wr && (word == WORD_MIN_ACT)) begin
        min_act_q <= rb_wdata_i[MIN_ACT_W-1:0];
      end
    end
  end

  // ERROR OUTPUT
  // The flop asserts from the registered status, one edge after the
  // status bit, also in the freeze. It stays low while a fatal event is
  // arriving so that it never pulses high between two faults. The timer
  // and the release wait for the freeze to fall.
  assign fatal_set  = |(status_ret_q & FATAL);
  assign fatal_evt  = |(flt_evt_i & FATAL);
  assign timer_done = (timer_q[MIN_ACT_W-1:1] == {(MIN_ACT_W - 1) {1'b0}});

  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      err_n_q <= 1'b0;
      timer_q <= {MIN_ACT_W{1'b0}};
    end else if (err_n_q) begin
      if (fatal_set) begin
        err_n_q <= 1'b0;
        timer_q <= min_act_q;
      end
    end else if (!frz) begin
      if (timer_q != {MIN_ACT_W{1'b0}}) begin
        timer_q <= timer_q - 1'b1;
      end
      if (timer_done && !fatal_set && !fatal_evt) begin
        err_n_q <= 1'b1;
      end
    end
  end

  assign flt_err_n_o = err_n_q;

  // INTERRUPT AND CLOCK-MONITOR CLEAR
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      irq_q     <= 1'b0;
      clk_clr_q <= 1'b0;
    end else begin
      irq_q     <= (|(status & irq_en_q)) | reg_irq_i;
      clk_clr_q <= clear_ok[MB_SRC_CLK] & ~frz;
    end
  end

  assign irq_o         = irq_q;
  assign flt_clk_clr_o = clk_clr_q;

  // READ DATA
  always @(*) begin
    rdata_d = 32'h0000_0000;
    case (word)
      WORD_STATUS: begin
        rdata_d[SRC_W-1:0] = status;
      end
      WORD_CAUSE: begin
        rdata_d[SRC_W-1:0] = flt_cause_i;
      end
      WORD_IRQ_EN: begin
        rdata_d[SRC_W-1:0] = irq_en_q;
      end
      WORD_MIN_ACT: begin
        rdata_d[MIN_ACT_W-1:0] = min_act_q;
      end
      WORD_ERR: begin
        rdata_d[0] = err_n_q;
      end
      WORD_FIRST: begin
        rdata_d[SRC_IDX_W-1:0] = first_src_q;
        rdata_d[15:8]          = first_code_q;
        rdata_d[23:16]         = first_item_q;
        rdata_d[31]            = first_valid_q;
      end
      WORD_FIRST_TIME: begin
        rdata_d = first_time_q;
      end
      default: begin
        if ((word >= WORD_COUNT0) && (word <= WORD_COUNT3)) begin
          rdata_d = count_q[word[1:0]*32+:32];
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rdata_q <= 32'h0000_0000;
    end else if (rd) begin
      rdata_q <= rdata_d;
    end
  end

  assign rb_rdata_o = rdata_q;
  assign rb_err_o   = 1'b0;

endmodule
