// Register window of the memory-test engine: configuration, log clear and read mux.
`include "mb_widths.vh"
module mb_mbist_regs #(
    parameter integer NMEM = 16,
    parameter integer MEM_AW = 12,
    parameter integer MEM_DW = 64,
    parameter integer MEM_W = 4,
    parameter integer NUC = 8,
    parameter integer UC_W = 18,
    parameter integer ELEM_W = 3,
    parameter integer OP_W = 3,
    parameter integer PAUSE_W = 24,
    parameter integer WORD_W = 13,
    parameter integer WT_W = 4,
    parameter integer BUD_W = 8,
    parameter integer OVF_W = 16,
    parameter integer LOG_W = MEM_W + MEM_AW + ELEM_W + OP_W + MEM_DW
) (
    input  wire                  clk,
    input  wire                  rst_clk_n,
    // register bus
    input  wire                  rb_sel_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Offsets are word aligned, so bits [1:0] are always zero.
    input  wire [          11:0] rb_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          31:0] rb_wdata_i,
    input  wire                  rb_wr_i,
    input  wire                  rb_rd_i,
    output wire [          31:0] rb_rdata_o,
    output wire                  rb_err_o,
    // run state
    input  wire                  busy_i,
    input  wire [`MB_RES_W-1:0] result_i,
    input  wire [      NMEM-1:0] fail_map_i,
    input  wire [      NMEM-1:0] skip_map_i,
    input  wire [    MEM_AW-1:0] tr_next_i,
    // configuration
    output wire [           6:0] ctrl_o,
    output wire [      NMEM-1:0] mem_en_o,
    output wire [     BUD_W-1:0] budget_o,
    output wire [ NMEM*WT_W-1:0] weight_o,
    output wire [   PAUSE_W-1:0] pause_o,
    output wire [     MEM_W-1:0] tr_mem_o,
    output wire [    MEM_AW-1:0] tr_addr_o,
    output wire [    WORD_W-1:0] tr_words_o,
    output wire [  NUC*UC_W-1:0] ucode_o,
    // failure log
    output wire                  log_clr_o,
    output wire                  log_rd_o,
    input  wire [     LOG_W-1:0] log_entry_i,
    input  wire [           4:0] log_count_i,
    input  wire [     OVF_W-1:0] log_overflow_i
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BITS_W = 96;
  localparam [UC_W-1:0] UC_FIELDS = 18'h37FFF;  // bit 15 is not a field

  // REGISTER OFFSETS (word index)
  localparam [9:0] REG_CTRL = 10'h000;
  localparam [9:0] REG_STATUS = 10'h001;
  localparam [9:0] REG_RESULT = 10'h002;
  localparam [9:0] REG_FAIL_MAP = 10'h003;
  localparam [9:0] REG_MEM_EN = 10'h004;
  localparam [9:0] REG_BUDGET = 10'h005;
  localparam [9:0] REG_WEIGHT0 = 10'h006;
  localparam [9:0] REG_WEIGHT1 = 10'h007;
  localparam [9:0] REG_PAUSE = 10'h008;
  localparam [9:0] REG_TR_MEM = 10'h009;
  localparam [9:0] REG_TR_ADDR = 10'h00A;
  localparam [9:0] REG_TR_WORDS = 10'h00B;
  localparam [9:0] REG_TR_NEXT = 10'h00C;
  localparam [9:0] REG_UCODE = 10'h010;
  localparam [9:0] REG_LOG_STAT = 10'h020;
  localparam [9:0] REG_LOG = 10'h040;

  localparam integer LOG_CLR = 8;

  // RESET VALUES
  localparam [6:0] CTRL_RESET = 7'h50;
  localparam [BUD_W-1:0] BUDGET_RESET = 8'd4;
  localparam [PAUSE_W-1:0] PAUSE_RESET = 24'h000400;
  localparam [WORD_W-1:0] WORDS_RESET = 13'h1000;
  localparam [NUC*UC_W-1:0] MARCH_C = {
    18'h00000, 18'h00000, 18'h21000, 18'h12009, 18'h1200C, 18'h02009, 18'h0200C, 18'h21002
  };

  integer                 e;

  // CONFIGURATION REGISTERS
  reg     [          6:0] ctrl_q;
  reg     [     NMEM-1:0] mem_en_q;
  reg     [    BUD_W-1:0] budget_q;
  reg     [NMEM*WT_W-1:0] weight_q;
  reg     [  PAUSE_W-1:0] pause_q;
  reg     [    MEM_W-1:0] tr_mem_q;
  reg     [   MEM_AW-1:0] tr_addr_q;
  reg     [   WORD_W-1:0] tr_words_q;
  reg     [ NUC*UC_W-1:0] ucode_q;

  wire                    wr_en;
  wire    [          9:0] wr_word;
  wire                    cfg_wr;
  reg                     log_clr_q;

  assign wr_en   = rb_sel_i && rb_wr_i;
  assign wr_word = rb_addr_i[11:2];
  assign cfg_wr  = wr_en && !busy_i;
  // The clear is registered to keep the register-bus decode off the log's
  // entry paths; software sees it before its next transfer can read the log.
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      log_clr_q <= 1'b0;
    end else begin
      log_clr_q <= wr_en && (wr_word == REG_LOG_STAT) && rb_wdata_i[LOG_CLR];
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      ctrl_q     <= CTRL_RESET;
      mem_en_q   <= {NMEM{1'b1}};
      budget_q   <= BUDGET_RESET;
      weight_q   <= {NMEM{4'h1}};
      pause_q    <= PAUSE_RESET;
      tr_mem_q   <= {MEM_W{1'b0}};
      tr_addr_q  <= {MEM_AW{1'b0}};
      tr_words_q <= WORDS_RESET;
      ucode_q    <= MARCH_C;
    end else if (cfg_wr) begin
      case (wr_word)
        REG_CTRL: ctrl_q <= rb_wdata_i[6:0];
        REG_MEM_EN: mem_en_q <= rb_wdata_i[NMEM-1:0];
        REG_BUDGET: budget_q <= rb_wdata_i[BUD_W-1:0];
        REG_WEIGHT0:
        weight_q[0+:((NMEM>8)?32 : NMEM*WT_W)] <= rb_wdata_i[0+:((NMEM>8)?32 : NMEM*WT_W)];
        REG_WEIGHT1: begin
          if (NMEM > 8) begin
            weight_q[NMEM*WT_W-1-:((NMEM > 8) ? (NMEM - 8) * WT_W : 1)] <= rb_wdata_i[0+:((NMEM > 8) ? (NMEM - 8) * WT_W : 1)];
          end
        end
        REG_PAUSE: pause_q <= rb_wdata_i[PAUSE_W-1:0];
        REG_TR_MEM: tr_mem_q <= rb_wdata_i[MEM_W-1:0];
        REG_TR_ADDR: tr_addr_q <= rb_wdata_i[MEM_AW-1:0];
        REG_TR_WORDS: tr_words_q <= rb_wdata_i[WORD_W-1:0];
        default: begin
          for (e = 0; e < NUC; e = e + 1) begin
            if (wr_word == REG_UCODE + e[9:0]) begin
              ucode_q[e*UC_W+:UC_W] <= rb_wdata_i[UC_W-1:0] & UC_FIELDS;
            end
          end
        end
      endcase
    end
  end

  assign ctrl_o     = ctrl_q;
  assign mem_en_o   = mem_en_q;
  assign budget_o   = budget_q;
  assign weight_o   = weight_q;
  assign pause_o    = pause_q;
  assign tr_mem_o   = tr_mem_q;
  assign tr_addr_o  = tr_addr_q;
  assign tr_words_o = tr_words_q;
  assign ucode_o    = ucode_q;
  assign log_clr_o  = log_clr_q;

  // REGISTER READ
  wire              log_rd;
  reg  [      31:0] rdata_q;
  reg               log_sel_q;
  reg  [       1:0] log_word_q;
  reg  [      31:0] rdata_d;
  wire [BITS_W-1:0] log_bits;
  wire [      31:0] log_info;
  reg  [      31:0] log_word;

  assign log_rd   = rb_sel_i && rb_rd_i && (rb_addr_i[11:8] == REG_LOG[9:6]);
  assign log_rd_o = log_rd;
  assign log_bits = {{(BITS_W - MEM_DW) {1'b0}}, log_entry_i[MEM_DW-1:0]};
  assign log_info = {
    log_entry_i[LOG_W-1-:MEM_W],
    1'b0,
    log_entry_i[MEM_DW+OP_W+:ELEM_W],
    1'b0,
    log_entry_i[MEM_DW+:OP_W],
    8'd0,
    log_entry_i[MEM_DW+OP_W+ELEM_W+:MEM_AW]
  };
  always @(*) begin
    case (log_word_q)
      2'd0:    log_word = log_info;
      2'd1:    log_word = log_bits[31:0];
      2'd2:    log_word = log_bits[63:32];
      default: log_word = log_bits[95:64];
    endcase
  end

  always @(*) begin
    rdata_d = 32'd0;
    case (rb_addr_i[11:2])
      REG_CTRL:     rdata_d[6:0] = ctrl_q;
      REG_STATUS:   rdata_d[1:0] = {log_count_i[4], busy_i};
      REG_RESULT:   rdata_d[22:0] = result_i;
      REG_FAIL_MAP: begin
        rdata_d[NMEM-1:0] = fail_map_i;
        rdata_d[16+:NMEM] = skip_map_i;
      end
      REG_MEM_EN:   rdata_d[NMEM-1:0] = mem_en_q;
      REG_BUDGET:   rdata_d[BUD_W-1:0] = budget_q;
      REG_WEIGHT0:  rdata_d[((NMEM>8)?32 : NMEM*WT_W)-1:0] = weight_q[0+:((NMEM>8)?32 : NMEM*WT_W)];
      REG_WEIGHT1: begin
        if (NMEM > 8) begin
          rdata_d[((NMEM > 8) ? (NMEM - 8) * WT_W : 1)-1:0] = weight_q[NMEM*WT_W-1-:((NMEM > 8) ? (NMEM - 8) * WT_W : 1)];
        end
      end
      REG_PAUSE:    rdata_d[PAUSE_W-1:0] = pause_q;
      REG_TR_MEM:   rdata_d[MEM_W-1:0] = tr_mem_q;
      REG_TR_ADDR:  rdata_d[MEM_AW-1:0] = tr_addr_q;
      REG_TR_WORDS: rdata_d[WORD_W-1:0] = tr_words_q;
      REG_TR_NEXT:  rdata_d[MEM_AW-1:0] = tr_next_i;
      REG_LOG_STAT: rdata_d = {log_overflow_i, 11'd0, log_count_i};
      default: begin
        for (e = 0; e < NUC; e = e + 1) begin
          if (rb_addr_i[11:2] == REG_UCODE + e[9:0]) begin
            rdata_d[UC_W-1:0] = ucode_q[e*UC_W+:UC_W];
          end
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rdata_q    <= 32'd0;
      log_sel_q  <= 1'b0;
      log_word_q <= 2'd0;
    end else if (rb_sel_i && rb_rd_i) begin
      rdata_q    <= rdata_d;
      log_sel_q  <= log_rd;
      log_word_q <= rb_addr_i[3:2];
    end
  end

  // Log entries come from the bank read register through a word select.
  assign rb_rdata_o = log_sel_q ? log_word : rdata_q;
  assign rb_err_o   = 1'b0;

endmodule
