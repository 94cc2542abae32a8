// Register window of the logic self-test engine: configuration, status and record access.
`include "mb_widths.vh"
module mb_lbist_regs #(
    parameter integer NDOM = 4
) (
    input  wire                  clk,
    input  wire                  rst_clk_n,
    input  wire                  rb_sel_i,
    input  wire [          11:0] rb_addr_i,
    input  wire [          31:0] rb_wdata_i,
    input  wire                  rb_wr_i,
    input  wire                  rb_rd_i,
    output wire [          31:0] rb_rdata_o,
    output wire                  rb_err_o,
    input  wire                  busy_i,
    input  wire                  run_start_i,
    input  wire                  done_i,
    input  wire [  `MB_ST_W-1:0] res_status_i,
    input  wire [`MB_CODE_W-1:0] res_code_i,
    input  wire [`MB_ITEM_W-1:0] res_item_i,
    input  wire [ `MB_RES_W-1:0] result_i,
    input  wire [           1:0] fail_seg_i,
    input  wire [   10*NDOM-1:0] lane_state_i,
    input  wire [          31:0] rec_rdata_i,
    output wire [          11:0] seg_mask_o,
    output wire [          13:0] run_cfg_o,
    output wire [          31:0] timeout_o,
    output wire [          15:0] iso_timeout_o,
    output wire [           4:0] dom_rst_o,
    output wire [    8*NDOM-1:0] chain_len_o,
    output wire [          63:0] seg_desc_o,
    output wire                  st_done_o,
    output wire                  rec_we_o,
    output wire                  rec_rd_o,
    output wire [           5:0] rec_addr_o
);

  // Shared includes carry more constants than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  `include "mb_lbist_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REGISTER OFFSETS
  localparam [11:0] A_STATUS = 12'h000;
  localparam [11:0] A_SEG_MASK = 12'h004;
  localparam [11:0] A_RUN_CFG = 12'h008;
  localparam [11:0] A_TIMEOUT = 12'h00C;
  localparam [11:0] A_ISO_TIMEOUT = 12'h010;
  localparam [11:0] A_DOM_RST = 12'h014;
  localparam [11:0] A_RESULT = 12'h018;

  // RESET VALUES
  localparam [11:0] SEG_MASK_RESET = 12'h3C3;  // software {0,1}, service {2,3}, POST {0,1}
  localparam [13:0] RUN_CFG_RESET = 14'h0001;
  localparam [31:0] TIMEOUT_RESET = 32'h001C_0000;
  localparam [15:0] ISO_TIMEOUT_RESET = 16'h0100;
  localparam [4:0] DOM_RST_RESET = 5'd15;
  localparam [7:0] CHAIN_LEN_RESET = 8'd199;

  reg     [      11:0] rg_seg_mask_q;
  reg     [      13:0] rg_run_cfg_q;
  reg     [      31:0] rg_timeout_q;
  reg     [      15:0] rg_iso_timeout_q;
  reg     [       4:0] rg_dom_rst_q;
  reg     [8*NDOM-1:0] rg_chain_len_q;
  reg     [      63:0] rg_seg_desc_q;
  reg                  rg_st_done_q;
  reg                  rg_st_fail_q;
  reg                  rg_st_timeout_q;
  reg     [       1:0] rg_st_seg_q;
  reg     [       1:0] rg_st_dom_q;
  integer              k;

  // ADDRESS DECODE
  wire                 rg_addr_rec = rb_sel_i && (rb_addr_i[11:8] == 4'h1);
  wire                 rg_rec_rd = rb_rd_i && rg_addr_rec;
  wire                 rg_cfg_wr = rb_wr_i && rb_sel_i && !busy_i;
  wire                 rg_rb_unused = |rb_addr_i[1:0];  // word aligned by the bus

  // CONFIGURATION REGISTERS
  // Writes are ignored while a run is busy, except the write-one-to-clear status bits.
  wire                 rg_reg_wr = rg_cfg_wr && !rg_addr_rec;
  wire                 rg_status_wr = rb_wr_i && rb_sel_i && (rb_addr_i == A_STATUS);
  wire                 rg_fail_seg_set = done_i && (res_code_i == MB_CODE_LB_MISR);

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rg_seg_mask_q <= SEG_MASK_RESET;
      rg_run_cfg_q <= RUN_CFG_RESET;
      rg_timeout_q <= TIMEOUT_RESET;
      rg_iso_timeout_q <= ISO_TIMEOUT_RESET;
      rg_dom_rst_q <= DOM_RST_RESET;
      rg_chain_len_q <= {NDOM{CHAIN_LEN_RESET}};
      rg_seg_desc_q <= MB_LB_SEGMENT_INIT;
    end else if (rg_reg_wr) begin
      case (rb_addr_i)
        A_SEG_MASK: rg_seg_mask_q <= rb_wdata_i[11:0];
        A_RUN_CFG: rg_run_cfg_q <= rb_wdata_i[13:0];
        A_TIMEOUT: rg_timeout_q <= rb_wdata_i;
        A_ISO_TIMEOUT: rg_iso_timeout_q <= rb_wdata_i[15:0];
        A_DOM_RST: rg_dom_rst_q <= rb_wdata_i[4:0];
        default: begin
          for (k = 0; k < NDOM; k = k + 1) begin
            if (rb_addr_i == 12'h020 + 12'd4 * k[11:0]) begin
              rg_chain_len_q[8*k+:8] <= rb_wdata_i[7:0];
            end
          end
          for (k = 0; k < 4; k = k + 1) begin
            if (rb_addr_i == 12'h030 + 12'd4 * k[11:0]) begin
              rg_seg_desc_q[16*k+:16] <= {1'b0, rb_wdata_i[14:8], 2'b00, rb_wdata_i[5:0]};
            end
          end
        end
      endcase
    end
  end

  // STATUS
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rg_st_done_q <= 1'b0;
      rg_st_fail_q <= 1'b0;
      rg_st_timeout_q <= 1'b0;
      rg_st_seg_q <= 2'd0;
      rg_st_dom_q <= 2'd0;
    end else if (run_start_i) begin
      rg_st_done_q <= 1'b0;
    end else if (done_i) begin
      rg_st_done_q <= 1'b1;
      if (res_status_i == MB_ST_FAIL) begin
        rg_st_fail_q <= 1'b1;
      end
      if (res_code_i == MB_CODE_LB_TIMEOUT) begin
        rg_st_timeout_q <= 1'b1;
      end
      if (rg_fail_seg_set) begin
        rg_st_seg_q <= fail_seg_i;
        rg_st_dom_q <= res_item_i[1:0];
      end
    end else if (rg_status_wr) begin
      rg_st_done_q <= rg_st_done_q && !rb_wdata_i[0];
      rg_st_fail_q <= rg_st_fail_q && !rb_wdata_i[1];
      rg_st_timeout_q <= rg_st_timeout_q && !rb_wdata_i[2];
      rg_st_seg_q <= rg_st_seg_q & ~rb_wdata_i[5:4];
      rg_st_dom_q <= rg_st_dom_q & ~rb_wdata_i[7:6];
    end
  end

  // REGISTER READS
  reg [31:0] rg_rdata_q;
  reg        rg_rd_rec_q;
  reg [31:0] rg_rdata_d;

  always @(*) begin
    rg_rdata_d = 32'd0;
    case (rb_addr_i)
      A_STATUS: begin
        rg_rdata_d = {
          8'd0,
          res_item_i,
          res_code_i,
          rg_st_dom_q,
          rg_st_seg_q,
          1'b0,
          rg_st_timeout_q,
          rg_st_fail_q,
          rg_st_done_q
        };
        rg_rdata_d[3] = busy_i;
      end
      A_SEG_MASK: rg_rdata_d = {20'd0, rg_seg_mask_q};
      A_RUN_CFG: rg_rdata_d = {18'd0, rg_run_cfg_q};
      A_TIMEOUT: rg_rdata_d = rg_timeout_q;
      A_ISO_TIMEOUT: rg_rdata_d = {16'd0, rg_iso_timeout_q};
      A_DOM_RST: rg_rdata_d = {27'd0, rg_dom_rst_q};
      A_RESULT: rg_rdata_d = {9'd0, result_i};
      default: begin
        for (k = 0; k < NDOM; k = k + 1) begin
          if (rb_addr_i == 12'h020 + 12'd4 * k[11:0]) begin
            rg_rdata_d = {24'd0, rg_chain_len_q[8*k+:8]};
          end
          if (rb_addr_i == 12'h040 + 12'd4 * k[11:0]) begin
            rg_rdata_d = {22'd0, lane_state_i[10*k+:10]};
          end
        end
        for (k = 0; k < 4; k = k + 1) begin
          if (rb_addr_i == 12'h030 + 12'd4 * k[11:0]) begin
            rg_rdata_d = {16'd0, rg_seg_desc_q[16*k+:16]};
          end
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rg_rdata_q  <= 32'd0;
      rg_rd_rec_q <= 1'b0;
    end else begin
      rg_rd_rec_q <= rg_rec_rd;
      if (rb_rd_i && rb_sel_i) begin
        rg_rdata_q <= rg_rdata_d;
      end
    end
  end

  assign rb_rdata_o = rg_rd_rec_q ? rec_rdata_i : rg_rdata_q;
  assign rb_err_o = 1'b0;


  assign seg_mask_o = rg_seg_mask_q;
  assign run_cfg_o = rg_run_cfg_q;
  assign timeout_o = rg_timeout_q;
  assign iso_timeout_o = rg_iso_timeout_q;
  assign dom_rst_o = rg_dom_rst_q;
  assign chain_len_o = rg_chain_len_q;
  assign seg_desc_o = rg_seg_desc_q;
  assign st_done_o = rg_st_done_q;
  assign rec_we_o = rg_cfg_wr && rg_addr_rec;
  assign rec_rd_o = rg_rec_rd;
  assign rec_addr_o = rb_addr_i[7:2];

endmodule
