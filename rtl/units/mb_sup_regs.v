// Register window of the supply digest, with each rail's settings and latest measurement.
`include "mb_widths.vh"
module mb_sup_regs #(
    parameter integer NRAIL      = 8,
    parameter integer RAIL_SLOTS = 8,
    parameter integer RAIL_W     = 3,
    parameter integer SAMPLE_W   = 12,
    parameter integer SUM_W      = 13,
    parameter integer DEV_W      = 12,
    parameter integer WIN_W      = 10,
    parameter integer ORDER_W    = 24,
    parameter integer COUNT_W    = 4,
    parameter integer TIMEOUT_W  = 16
) (
    input wire clk,
    input wire rst_clk_n,

    // register bus
    input  wire        rb_sel_i,
    input  wire [11:0] rb_addr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits [31:28] belong to no register of this window.
    input  wire [31:0] rb_wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        rb_wr_i,
    input  wire        rb_rd_i,
    output reg  [31:0] rb_rdata_o,
    output wire        rb_err_o,

    // status
    input wire                  busy_i,
    input wire                  mon_active_i,
    input wire [     NRAIL-1:0] out_i,
    input wire [     NRAIL-1:0] passed_i,
    input wire [     NRAIL-1:0] mon_mask_i,
    input wire [  `MB_ST_W-1:0] last_status_i,
    input wire [`MB_CODE_W-1:0] last_code_i,
    input wire [`MB_ITEM_W-1:0] last_item_i,

    // measurement
    input wire              meas_valid_i,
    input wire [RAIL_W-1:0] meas_rail_i,
    input wire [ SUM_W-1:0] meas_sum_i,
    input wire [ DEV_W-1:0] meas_dev_i,

    // settings
    output reg                            mon_en_o,
    output reg  [            ORDER_W-1:0] order_o,
    output reg  [            COUNT_W-1:0] count_o,
    output reg  [          TIMEOUT_W-1:0] timeout_o,
    output wire [RAIL_SLOTS*SAMPLE_W-1:0] nom_o,
    output wire [   RAIL_SLOTS*WIN_W-1:0] win_o,
    output wire [   RAIL_SLOTS*WIN_W-1:0] hyst_o,
    output wire [  RAIL_SLOTS*RAIL_W-1:0] parent_o,
    output reg  [              NRAIL-1:0] noparent_o
);

  // DEFAULTS
  localparam [SAMPLE_W-1:0] NOM_RESET = 12'h800;
  localparam [WIN_W-1:0] HYST_RESET = 10'd5;
  localparam [WIN_W-1:0] WIN_CORE = 10'd30;
  localparam [WIN_W-1:0] WIN_IO = 10'd50;
  localparam [WIN_W-1:0] WIN_ANALOG = 10'd20;
  localparam [TIMEOUT_W-1:0] TIMEOUT_RESET = 16'd256;
  localparam [ORDER_W-1:0] ORDER_RESET = 24'hFAC688;  // entry k holds rail k
  localparam [COUNT_W-1:0] COUNT_RESET = NRAIL[COUNT_W-1:0];

  // REGISTER OFFSETS
  localparam [11:0] OFF_CTRL = 12'h000;
  localparam [11:0] OFF_ORDER = 12'h004;
  localparam [11:0] OFF_TIMEOUT = 12'h008;
  localparam [11:0] OFF_STATUS = 12'h00C;
  localparam [11:0] OFF_RESULT = 12'h010;
  localparam [3:0] BLOCK_RAIL = 4'h1;  // 0x100 + 0x10 r
  localparam [3:0] BLOCK_STAT = 4'h2;  // 0x200 + 0x4 r
  localparam [1:0] FIELD_NOM = 2'd0;
  localparam [1:0] FIELD_WIN = 2'd1;
  localparam [1:0] FIELD_PARENT = 2'd2;

  function [WIN_W-1:0] window_reset;
    input integer rail;
    begin
      if (NRAIL <= 4) begin
        window_reset = (rail == 0) ? WIN_CORE : (rail == 1) ? WIN_IO : WIN_ANALOG;
      end else begin
        window_reset = (rail <= 2) ? WIN_CORE : (rail <= 5) ? WIN_IO : WIN_ANALOG;
      end
    end
  endfunction

  // Bit of a per-rail flag vector, zero for rails at or above NRAIL.
  function rail_bit;
    input [NRAIL-1:0] vector;
    input [RAIL_W:0] index;
    integer r;
    begin
      rail_bit = 1'b0;
      for (r = 0; r < NRAIL; r = r + 1) begin
        if (index == r[RAIL_W:0]) rail_bit = vector[r];
      end
    end
  endfunction

  // RAIL SETTINGS AND STATUS
  reg [NRAIL*SAMPLE_W-1:0] sup_nom_q;
  reg [NRAIL*WIN_W-1:0] sup_win_q;
  reg [NRAIL*WIN_W-1:0] sup_hyst_q;
  reg [NRAIL*RAIL_W-1:0] sup_parent_q;
  reg [NRAIL*SUM_W-1:0] sup_stat_sum_q;
  reg [NRAIL*DEV_W-1:0] sup_stat_dev_q;
  reg [NRAIL-1:0] sup_stat_valid_q;

  // Fields padded to every rail number, so an index never reads past the end.
  wire [RAIL_SLOTS*SUM_W-1:0] sup_stat_sum_all;
  wire [RAIL_SLOTS*DEV_W-1:0] sup_stat_dev_all;

  // REGISTER WRITES
  wire sup_wr;
  wire sup_rd;
  wire [3:0] sup_reg_block;
  wire [3:0] sup_reg_rail;
  wire [1:0] sup_reg_field;

  assign sup_wr = rb_sel_i && rb_wr_i;
  assign sup_rd = rb_sel_i && rb_rd_i;
  assign sup_reg_block = rb_addr_i[11:8];
  assign sup_reg_rail = rb_addr_i[7:4];
  assign sup_reg_field = rb_addr_i[3:2];

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      mon_en_o  <= 1'b1;
      order_o   <= ORDER_RESET;
      count_o   <= COUNT_RESET;
      timeout_o <= TIMEOUT_RESET;
    end else if (sup_wr) begin
      case (rb_addr_i)
        OFF_CTRL: mon_en_o <= rb_wdata_i[0];
        OFF_ORDER: begin
          order_o <= rb_wdata_i[ORDER_W-1:0];
          count_o <= rb_wdata_i[27:24];
        end
        OFF_TIMEOUT: timeout_o <= rb_wdata_i[TIMEOUT_W-1:0];
        default: ;
      endcase
    end
  end

  genvar rail;
  generate
    for (rail = 0; rail < RAIL_SLOTS; rail = rail + 1) begin : g_slot
      if (rail < NRAIL) begin : g_used
        assign nom_o[rail*SAMPLE_W+:SAMPLE_W] = sup_nom_q[rail*SAMPLE_W+:SAMPLE_W];
        assign win_o[rail*WIN_W+:WIN_W] = sup_win_q[rail*WIN_W+:WIN_W];
        assign hyst_o[rail*WIN_W+:WIN_W] = sup_hyst_q[rail*WIN_W+:WIN_W];
        assign parent_o[rail*RAIL_W+:RAIL_W] = sup_parent_q[rail*RAIL_W+:RAIL_W];
        assign sup_stat_sum_all[rail*SUM_W+:SUM_W] = sup_stat_sum_q[rail*SUM_W+:SUM_W];
        assign sup_stat_dev_all[rail*DEV_W+:DEV_W] = sup_stat_dev_q[rail*DEV_W+:DEV_W];
      end else begin : g_unused
        assign nom_o[rail*SAMPLE_W+:SAMPLE_W] = {SAMPLE_W{1'b0}};
        assign win_o[rail*WIN_W+:WIN_W] = {WIN_W{1'b0}};
        assign hyst_o[rail*WIN_W+:WIN_W] = {WIN_W{1'b0}};
        assign parent_o[rail*RAIL_W+:RAIL_W] = {RAIL_W{1'b0}};
        assign sup_stat_sum_all[rail*SUM_W+:SUM_W] = {SUM_W{1'b0}};
        assign sup_stat_dev_all[rail*DEV_W+:DEV_W] = {DEV_W{1'b0}};
      end
    end

    for (rail = 0; rail < NRAIL; rail = rail + 1) begin : g_rail
      wire rail_wr;
      wire rail_eval;

      assign rail_eval = meas_valid_i && ({1'b0, meas_rail_i} == rail[RAIL_W:0]);

      // latest measurement
      always @(posedge clk or negedge rst_clk_n) begin
        if (!rst_clk_n) begin
          sup_stat_sum_q[rail*SUM_W+:SUM_W] <= {SUM_W{1'b0}};
          sup_stat_dev_q[rail*DEV_W+:DEV_W] <= {DEV_W{1'b0}};
          sup_stat_valid_q[rail]            <= 1'b0;
        end else if (rail_eval) begin
          sup_stat_sum_q[rail*SUM_W+:SUM_W] <= meas_sum_i;
          sup_stat_dev_q[rail*DEV_W+:DEV_W] <= meas_dev_i;
          sup_stat_valid_q[rail]            <= 1'b1;
        end
      end

      assign rail_wr = sup_wr && (sup_reg_block == BLOCK_RAIL) && (sup_reg_rail == rail);

      always @(posedge clk or negedge rst_clk_n) begin
        if (!rst_clk_n) begin
          sup_nom_q[rail*SAMPLE_W+:SAMPLE_W] <= NOM_RESET;
          sup_win_q[rail*WIN_W+:WIN_W]       <= window_reset(rail);
          sup_hyst_q[rail*WIN_W+:WIN_W]      <= HYST_RESET;
          sup_parent_q[rail*RAIL_W+:RAIL_W]  <= {RAIL_W{1'b0}};
          noparent_o[rail]                   <= 1'b1;
        end else if (rail_wr) begin
          case (sup_reg_field)
            FIELD_NOM: sup_nom_q[rail*SAMPLE_W+:SAMPLE_W] <= rb_wdata_i[SAMPLE_W-1:0];
            FIELD_WIN: begin
              sup_win_q[rail*WIN_W+:WIN_W]  <= rb_wdata_i[WIN_W-1:0];
              sup_hyst_q[rail*WIN_W+:WIN_W] <= rb_wdata_i[16+:WIN_W];
            end
            FIELD_PARENT: begin
              sup_parent_q[rail*RAIL_W+:RAIL_W] <= rb_wdata_i[RAIL_W-1:0];
              noparent_o[rail]                  <= rb_wdata_i[3];
            end
            default:   ;
          endcase
        end
      end
    end
  endgenerate

  // REGISTER READS
  reg [31:0] sup_rdata_d;
  reg [7:0] sup_out_byte;
  reg [7:0] sup_passed_byte;
  reg [7:0] sup_mon_byte;
  wire [RAIL_W-1:0] sup_stat_rail;
  wire [RAIL_W-1:0] sup_reg_slot;

  assign sup_stat_rail = rb_addr_i[2+:RAIL_W];
  assign sup_reg_slot  = sup_reg_rail[RAIL_W-1:0];

  always @(*) begin
    sup_out_byte = 8'h00;
    sup_passed_byte = 8'h00;
    sup_mon_byte = 8'h00;
    sup_out_byte[NRAIL-1:0] = out_i;
    sup_passed_byte[NRAIL-1:0] = passed_i;
    sup_mon_byte[NRAIL-1:0] = mon_mask_i;
  end

  always @(*) begin
    sup_rdata_d = 32'h0000_0000;
    case (rb_addr_i)
      OFF_CTRL: sup_rdata_d[0] = mon_en_o;
      OFF_ORDER: sup_rdata_d = {4'd0, count_o, order_o};
      OFF_TIMEOUT: sup_rdata_d[TIMEOUT_W-1:0] = timeout_o;
      OFF_STATUS:
      sup_rdata_d = {sup_mon_byte, sup_passed_byte, sup_out_byte, 6'd0, mon_active_i, busy_i};
      OFF_RESULT: sup_rdata_d = {8'd0, last_item_i, last_code_i, 5'd0, last_status_i};
      default: begin
        if ((sup_reg_block == BLOCK_RAIL) && (sup_reg_rail < NRAIL[3:0])) begin
          case (sup_reg_field)
            FIELD_NOM: sup_rdata_d[SAMPLE_W-1:0] = nom_o[sup_reg_slot*SAMPLE_W+:SAMPLE_W];
            FIELD_WIN: begin
              sup_rdata_d[WIN_W-1:0] = win_o[sup_reg_slot*WIN_W+:WIN_W];
              sup_rdata_d[16+:WIN_W] = hyst_o[sup_reg_slot*WIN_W+:WIN_W];
            end
            FIELD_PARENT: begin
              sup_rdata_d[RAIL_W-1:0] = parent_o[sup_reg_slot*RAIL_W+:RAIL_W];
              sup_rdata_d[3] = rail_bit(noparent_o, sup_reg_rail[RAIL_W:0]);
            end
            default:   ;
          endcase
        end else if ((sup_reg_block == BLOCK_STAT) && (rb_addr_i[7:5] == 3'd0) &&
                     ({1'b0, sup_stat_rail} < NRAIL[RAIL_W:0])) begin
          sup_rdata_d[SUM_W-1:0] = sup_stat_sum_all[sup_stat_rail*SUM_W+:SUM_W];
          sup_rdata_d[16+:DEV_W] = sup_stat_dev_all[sup_stat_rail*DEV_W+:DEV_W];
          sup_rdata_d[28] = rail_bit(sup_stat_valid_q, {1'b0, sup_stat_rail});
          sup_rdata_d[29] = rail_bit(out_i, {1'b0, sup_stat_rail});
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rb_rdata_o <= 32'h0000_0000;
    end else if (sup_rd) begin
      rb_rdata_o <= sup_rdata_d;
    end
  end

  assign rb_err_o = 1'b0;

endmodule
