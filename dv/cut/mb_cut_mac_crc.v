// Scan-wrapped 32-bit multiply-accumulate and CRC-32 datapath, the reference circuit under test.
module mb_cut_mac_crc #(
    parameter integer CHAIN_LEN = 200,
    parameter integer NFLOP = 216,  // scan state bits, fixed by the fields below
    parameter integer NSEG = (NFLOP + CHAIN_LEN - 1) / CHAIN_LEN
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            test_mode,
    input  wire            scan_en,
    input  wire [NSEG-1:0] scan_in,
    output wire [NSEG-1:0] scan_out,
    input  wire [    31:0] op_a_i,
    input  wire [    31:0] op_b_i,
    input  wire            mac_en_i,
    input  wire            acc_clr_i,
    input  wire            crc_en_i,
    input  wire            crc_init_i,
    input  wire            res_sel_i,
    output wire [    31:0] res_o,
    output wire            carry_o
);

  // FIELDS OF THE SCAN STATE
  localparam integer WORD_W = 32;
  localparam integer HALF_W = 16;
  localparam integer CTL_W = 5;
  localparam integer OP_A_LSB = 0;
  localparam integer OP_B_LSB = OP_A_LSB + WORD_W;
  localparam integer CTL_LSB = OP_B_LSB + WORD_W;
  localparam integer PROD_LO_LSB = CTL_LSB + CTL_W;
  localparam integer PROD_HI_LSB = PROD_LO_LSB + WORD_W;
  localparam integer MAC_S1_LSB = PROD_HI_LSB + HALF_W;
  localparam integer ACC_LSB = MAC_S1_LSB + 2;
  localparam integer CARRY_LSB = ACC_LSB + WORD_W;
  localparam integer CRC_LSB = CARRY_LSB + 1;
  localparam integer RES_LSB = CRC_LSB + WORD_W;

  // CONTROL BITS
  localparam integer CTL_MAC_EN = 0;
  localparam integer CTL_ACC_CLR = 1;
  localparam integer CTL_CRC_EN = 2;
  localparam integer CTL_CRC_INIT = 3;
  localparam integer CTL_RES_SEL = 4;

  localparam [WORD_W-1:0] CRC_POLY = 32'hEDB8_8320;  // reflected 0x04C11DB7
  localparam [WORD_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  reg  [ NFLOP-1:0] state_q;
  wire [ NFLOP-1:0] state_d;
  wire [ NFLOP-1:0] func_d;
  wire [ NFLOP-1:0] shift_d;

  wire [WORD_W-1:0] op_a_q = state_q[OP_A_LSB+:WORD_W];
  wire [WORD_W-1:0] op_b_q = state_q[OP_B_LSB+:WORD_W];
  wire [ CTL_W-1:0] ctl_q = state_q[CTL_LSB+:CTL_W];
  wire [WORD_W-1:0] prod_lo_q = state_q[PROD_LO_LSB+:WORD_W];
  wire [HALF_W-1:0] prod_hi_q = state_q[PROD_HI_LSB+:HALF_W];
  wire              mac_en_s1_q = state_q[MAC_S1_LSB];
  wire              acc_clr_s1_q = state_q[MAC_S1_LSB+1];
  wire [WORD_W-1:0] acc_q = state_q[ACC_LSB+:WORD_W];
  wire              carry_q = state_q[CARRY_LSB];
  wire [WORD_W-1:0] crc_q = state_q[CRC_LSB+:WORD_W];
  wire [WORD_W-1:0] res_q = state_q[RES_LSB+:WORD_W];

  // INPUT WRAPPER CELLS
  // In test mode the operand cells rotate on capture instead of holding, so the
  // second pulse of a launch-on-capture pair launches through the multiplier.
  wire [WORD_W-1:0] op_a_d;
  wire [WORD_W-1:0] op_b_d;
  wire [ CTL_W-1:0] ctl_d;

  assign op_a_d = test_mode ? {op_a_q[0], op_a_q[WORD_W-1:1]} : op_a_i;
  assign op_b_d = test_mode ? {op_b_q[WORD_W-2:0], op_b_q[WORD_W-1]} : op_b_i;
  assign ctl_d  = test_mode ? {ctl_q[CTL_W-2:0], ctl_q[CTL_W-1]} :
                              {res_sel_i, crc_init_i, crc_en_i, acc_clr_i, mac_en_i};

  // PARTIAL PRODUCTS
  wire [WORD_W-1:0] prod_lo_d;
  wire [HALF_W-1:0] prod_hi_d;

  assign prod_lo_d = op_a_q * {{HALF_W{1'b0}}, op_b_q[HALF_W-1:0]};
  assign prod_hi_d = op_a_q[HALF_W-1:0] * op_b_q[WORD_W-1:HALF_W];

  // ACCUMULATE
  wire [WORD_W-1:0] prod_sum;
  wire [  WORD_W:0] acc_sum;
  wire [WORD_W-1:0] acc_d;
  wire              carry_d;

  assign prod_sum = prod_lo_q + {prod_hi_q, {HALF_W{1'b0}}};
  assign acc_sum  = {1'b0, acc_q} + {1'b0, prod_sum};
  assign acc_d    = acc_clr_s1_q ? {WORD_W{1'b0}} : (mac_en_s1_q ? acc_sum[WORD_W-1:0] : acc_q);
  assign carry_d  = acc_clr_s1_q ? 1'b0 : (mac_en_s1_q ? acc_sum[WORD_W] : carry_q);

  // CRC-32, ONE WORD PER CYCLE
  function [WORD_W-1:0] crc_word;
    input [WORD_W-1:0] crc;
    input [WORD_W-1:0] data;
    integer bit_index;
    reg [WORD_W-1:0] next;
    begin
      next = crc ^ data;
      for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin
        next = {1'b0, next[WORD_W-1:1]} ^ (next[0] ? CRC_POLY : {WORD_W{1'b0}});
      end
      crc_word = next;
    end
  endfunction

  wire [WORD_W-1:0] crc_next;
  wire [WORD_W-1:0] crc_d;

  assign crc_next = crc_word(crc_q, op_b_q);
  assign crc_d = ctl_q[CTL_CRC_INIT] ? CRC_INIT : (ctl_q[CTL_CRC_EN] ? crc_next : crc_q);

  // OUTPUT WRAPPER CELLS
  wire [WORD_W-1:0] res_d;

  assign res_d = ctl_q[CTL_RES_SEL] ? ~crc_q : acc_q;

  // NEXT STATE
  assign func_d = {
    res_d,
    crc_d,
    carry_d,
    acc_d,
    ctl_q[CTL_ACC_CLR],
    ctl_q[CTL_MAC_EN],
    prod_hi_d,
    prod_lo_d,
    ctl_d,
    op_b_d,
    op_a_d
  };

  // Segment s holds state bits s*CHAIN_LEN upwards, entered at its lowest bit.
  genvar seg;
  generate
    for (seg = 0; seg < NSEG; seg = seg + 1) begin : g_seg
      localparam integer LO = seg * CHAIN_LEN;
      localparam integer HI = (LO + CHAIN_LEN > NFLOP) ? NFLOP - 1 : LO + CHAIN_LEN - 1;
      if (HI > LO) begin : g_shift
        assign shift_d[HI:LO] = {state_q[HI-1:LO], scan_in[seg]};
      end else begin : g_single
        assign shift_d[LO] = scan_in[seg];
      end
      assign scan_out[seg] = state_q[HI];
    end
  endgenerate

  assign state_d = scan_en ? shift_d : func_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {NFLOP{1'b0}};
    end else begin
      state_q <= state_d;
    end
  end

  assign res_o   = res_q;
  assign carry_o = carry_q;

endmodule
