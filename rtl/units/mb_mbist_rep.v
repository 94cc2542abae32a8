// Memory repair: retained solution file, repair-chain loader and register window 10.
`include "mb_widths.vh"
module mb_mbist_rep #(
    parameter integer NMEM = 16
) (
    input  wire                           clk,
    input  wire                           rst_clk_n,
    input  wire                           rst_ret_clk_n,
    input  wire                           frz,
    // register bus
    input  wire                           rb_sel_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Offsets are word aligned, so bits [1:0] are always zero.
    input  wire [                   11:0] rb_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                   31:0] rb_wdata_i,
    input  wire                           rb_wr_i,
    input  wire                           rb_rd_i,
    output reg  [                   31:0] rb_rdata_o,
    output wire                           rb_err_o,
    // repair flow
    output wire                           en_o,
    input  wire                           flow_busy_i,
    input  wire                           flow_repaired_i,
    input  wire                           sol_wr_i,
    input  wire [                    3:0] sol_mem_i,
    input  wire [                    1:0] sol_state_i,
    input  wire [     `MB_REP_WORD_W-1:0] sol_word_i,
    output wire [             2*NMEM-1:0] sol_state_o,
    output wire [`MB_REP_WORD_W*NMEM-1:0] sol_word_o,
    // loader
    input  wire                           load_i,
    input  wire                           load_abort_i,
    output wire                           load_busy_o,
    output wire                           load_done_o,
    output wire                           load_ok_o,
    output wire                           load_fault_o,
    output wire [                    3:0] load_mem_o,
    // repair chain
    output wire                           rep_shift_o,
    output wire                           rep_sdo_o,
    input  wire                           rep_sdi_i,
    output wire                           rep_upd_o,
    output wire                           upd_hold_o,
    // interrupt
    output wire                           irq_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = MB_REP_WORD_W;
  localparam integer ROWS_W = 2 * (MB_REP_ROW_W + 1);  // both row fields of the word
  localparam integer COLS_W = WORD_W - ROWS_W;

  // REGISTER OFFSETS (word index)
  localparam [9:0] REG_CTRL = 10'h000;
  localparam [9:0] REG_STATUS = 10'h001;
  localparam [9:0] REG_STATE = 10'h002;
  localparam [4:0] REG_ENTRY = 5'b00010;  // ROWS and COLS at 0x100 to 0x17C, word [11:7]

  // FIELDS
  localparam integer CTRL_EN = 0;
  localparam integer CTRL_IRQ_EN = 1;
  localparam [1:0] CTRL_RESET = 2'b01;
  localparam integer ST_REPAIRED = 0;
  localparam integer ST_CHAIN_FAULT = 1;
  localparam integer ST_WR_REFUSED = 2;
  localparam integer ST_BUSY = 8;
  localparam integer ROWS_HI = 16;  // ROW1 and ROW1_EN at [28:16]

  // BUS DECODE
  wire       wr_en;
  wire [9:0] wr_word;
  wire       wr_entry;
  wire [3:0] wr_mem;
  wire       wr_cols;
  wire       file_wr;
  wire       file_wr_ok;
  wire       refused;
  wire       busy;

  assign wr_en      = rb_sel_i && rb_wr_i;
  assign wr_word    = rb_addr_i[11:2];
  assign wr_entry   = rb_addr_i[11:7] == REG_ENTRY;
  assign wr_mem     = rb_addr_i[6:3];
  assign wr_cols    = rb_addr_i[2];
  assign file_wr    = wr_en && (wr_entry || (wr_word == REG_STATE));

  // A software write that meets a flow write in the same cycle is refused
  // like one during a run, so software learns that it was lost.
  assign busy       = flow_busy_i || load_busy_o;
  assign refused    = file_wr && (busy || sol_wr_i);
  assign file_wr_ok = file_wr && !busy && !sol_wr_i;

  // SOLUTION FILE
  // Kept through a warm reset. No write lands while the freeze is high.
  reg     [     2*NMEM-1:0] sol_state_q;
  reg     [WORD_W*NMEM-1:0] sol_word_q;
  integer                   m;

  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      sol_state_q <= {(2 * NMEM) {1'b0}};
      sol_word_q  <= {(WORD_W * NMEM) {1'b0}};
    end else if (!frz) begin
      for (m = 0; m < NMEM; m = m + 1) begin
        if (sol_wr_i && (sol_mem_i == m[3:0])) begin
          sol_state_q[2*m+:2]          <= sol_state_i;
          sol_word_q[m*WORD_W+:WORD_W] <= sol_word_i;
        end
        if (file_wr_ok && (wr_word == REG_STATE)) begin
          sol_state_q[2*m+:2] <= rb_wdata_i[2*m+:2];
        end
        if (file_wr_ok && wr_entry && (wr_mem == m[3:0]) && !wr_cols) begin
          sol_word_q[m*WORD_W+:ROWS_W] <= {
            rb_wdata_i[ROWS_HI+:MB_REP_ROW_W+1], rb_wdata_i[MB_REP_ROW_W:0]
          };
        end
        if (file_wr_ok && wr_entry && (wr_mem == m[3:0]) && wr_cols) begin
          sol_word_q[m*WORD_W+ROWS_W+:COLS_W] <= rb_wdata_i[COLS_W-1:0];
        end
      end
    end
  end

  assign sol_state_o = sol_state_q;
  assign sol_word_o  = sol_word_q;

  // CONTROL AND STATUS
  reg  [1:0] ctrl_q;
  reg        repaired_q;
  reg        chain_fault_q;
  reg        wr_refused_q;
  wire       status_wr;

  assign status_wr = wr_en && (wr_word == REG_STATUS);

  // A set in the same cycle as a write-one-to-clear wins.
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      ctrl_q        <= CTRL_RESET;
      repaired_q    <= 1'b0;
      chain_fault_q <= 1'b0;
      wr_refused_q  <= 1'b0;
    end else begin
      if (wr_en && (wr_word == REG_CTRL)) begin
        ctrl_q <= rb_wdata_i[1:0];
      end
      repaired_q <= flow_repaired_i || (repaired_q && !(status_wr && rb_wdata_i[ST_REPAIRED]));
      chain_fault_q <= (load_done_o && load_fault_o) ||
          (chain_fault_q && !(status_wr && rb_wdata_i[ST_CHAIN_FAULT]));
      wr_refused_q <= refused || (wr_refused_q && !(status_wr && rb_wdata_i[ST_WR_REFUSED]));
    end
  end

  assign en_o  = ctrl_q[CTRL_EN];
  assign irq_o = repaired_q && ctrl_q[CTRL_IRQ_EN];

  // LOADER
  mb_mbist_rep_load #(
      .NMEM  (NMEM),
      .WORD_W(WORD_W)
  ) u_load (
      .clk         (clk),
      .rst_clk_n   (rst_clk_n),
      .frz         (frz),
      .sol_word_i  (sol_word_q),
      .load_i      (load_i),
      .load_abort_i(load_abort_i),
      .load_busy_o (load_busy_o),
      .load_done_o (load_done_o),
      .load_ok_o   (load_ok_o),
      .load_fault_o(load_fault_o),
      .load_mem_o  (load_mem_o),
      .rep_shift_o (rep_shift_o),
      .rep_sdo_o   (rep_sdo_o),
      .rep_sdi_i   (rep_sdi_i),
      .rep_upd_o   (rep_upd_o),
      .upd_hold_o  (upd_hold_o)
  );

  // REGISTER READ
  reg [31:0] rdata_d;
  reg [WORD_W-1:0] entry;
  integer r;

  always @(*) begin
    entry = {WORD_W{1'b0}};
    for (r = 0; r < NMEM; r = r + 1) begin
      if (rb_addr_i[6:3] == r[3:0]) entry = sol_word_q[r*WORD_W+:WORD_W];
    end
  end

  always @(*) begin
    rdata_d = 32'd0;
    if (rb_addr_i[11:7] == REG_ENTRY) begin
      if (rb_addr_i[2]) begin
        rdata_d[COLS_W-1:0] = entry[WORD_W-1:ROWS_W];
      end else begin
        rdata_d[MB_REP_ROW_W:0]          = entry[MB_REP_ROW_W:0];
        rdata_d[ROWS_HI+:MB_REP_ROW_W+1] = entry[ROWS_W-1:MB_REP_ROW_W+1];
      end
    end else begin
      case (rb_addr_i[11:2])
        REG_CTRL:  rdata_d[1:0] = ctrl_q;
        REG_STATUS: begin
          rdata_d[ST_REPAIRED]    = repaired_q;
          rdata_d[ST_CHAIN_FAULT] = chain_fault_q;
          rdata_d[ST_WR_REFUSED]  = wr_refused_q;
          rdata_d[ST_BUSY]        = busy;
        end
        REG_STATE: rdata_d[2*NMEM-1:0] = sol_state_q;
        default:   ;
      endcase
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rb_rdata_o <= 32'd0;
    end else if (rb_sel_i && rb_rd_i) begin
      rb_rdata_o <= rdata_d;
    end
  end

  assign rb_err_o = 1'b0;

endmodule
