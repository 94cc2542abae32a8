// Clock-side end of the JTAG crossing, from the TAP's held request to the register bus.
module mb_tap_bridge #(
    parameter integer HAS_RTS = 1
) (
    input  wire        clk,
    input  wire        rst_ret_clk_n,
    input  wire        frz,
    // tck_i side
    input  wire        jtag_req_tgl_i,
    input  wire [ 1:0] jtag_op_i,
    input  wire [13:0] jtag_addr_i,
    input  wire [31:0] jtag_wdata_i,
    output wire        jtag_ack_tgl_o,
    output wire        jtag_fail_o,
    output wire [31:0] jtag_rdata_o,
    input  wire        trst_n_i,
    input  wire        jtag_unlock_i,
    // register bus in mb_reg
    input  wire        apb_start_i,
    output wire        bus_take_o,
    output wire        bus_wr_o,
    output wire [13:0] bus_addr_o,
    output wire [31:0] bus_wdata_o,
    input  wire [31:0] rd_data_i,
    input  wire        rd_err_i
);

  // The shared tables are included whole and the bridge uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  `include "mb_jtag.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] LAST_WIN = (HAS_RTS != 0) ? MB_WIN_RTS[3:0] : MB_WIN_CRC[3:0];

  // STATES
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_COPY = 3'd1;  // the cycle that ends at the copy edge
  localparam [STATE_W-1:0] ST_REQ = 3'd2;  // waits for a cycle without an APB start
  localparam [STATE_W-1:0] ST_BUS = 3'd3;
  localparam [STATE_W-1:0] ST_RET = 3'd4;

  reg  [STATE_W-1:0] state_q;
  reg  [STATE_W-1:0] state_d;
  reg                wr_q;
  reg  [       13:0] addr_q;
  reg  [       31:0] wdata_q;
  reg                frz_bus_q;
  reg                ack_tgl_q;
  reg                fail_q;
  reg  [       31:0] rdata_q;

  wire               req_sync;
  wire               trst_n_sync;
  wire               unlock_sync;
  wire [        3:0] win;
  wire               mapped;
  wire               op_ok;
  wire               copy_fail;
  reg                ack;
  reg                ack_fail;
  reg  [       31:0] ack_rdata;

  // SYNCHRONIZERS
  mb_sync2 #(
      .WIDTH      (3),
      .RESET_VALUE(3'b000)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_ret_clk_n),
      .d_i  ({jtag_req_tgl_i, trst_n_i, jtag_unlock_i}),
      .q_o  ({req_sync, trst_n_sync, unlock_sync})
  );

  // COPY-EDGE CHECKS
  // The held fields are read straight from the TAP's flops here. They have
  // been stable since the toggle flipped, two synchronizer stages earlier.
  assign win = jtag_addr_i[13:10];
  assign mapped = (win <= LAST_WIN) || (win == MB_WIN_REP[3:0]);
  assign op_ok = (jtag_op_i == MB_JTAG_OP_READ) || (jtag_op_i == MB_JTAG_OP_WRITE);
  assign copy_fail = ~unlock_sync | frz | ~trst_n_sync | ~mapped | ~op_ok;

  // SEQUENCE
  always @(*) begin
    state_d   = state_q;
    ack       = 1'b0;
    ack_fail  = 1'b0;
    ack_rdata = 32'h0000_0000;
    case (state_q)
      ST_IDLE: begin
        if (req_sync != ack_tgl_q) begin
          state_d = ST_COPY;
        end
      end
      ST_COPY: begin
        if (copy_fail) begin
          ack      = 1'b1;
          ack_fail = 1'b1;
          state_d  = ST_IDLE;
        end else begin
          state_d = ST_REQ;
        end
      end
      ST_REQ: begin
        if (!apb_start_i) begin
          state_d = ST_BUS;
        end
      end
      ST_BUS: begin
        if (wr_q) begin
          ack      = 1'b1;
          ack_fail = frz;
          state_d  = ST_IDLE;
        end else begin
          state_d = ST_RET;
        end
      end
      ST_RET: begin
        ack      = 1'b1;
        ack_fail = frz_bus_q | rd_err_i;
        if (!ack_fail) begin
          ack_rdata = rd_data_i;
        end
        state_d = ST_IDLE;
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      state_q   <= ST_IDLE;
      wr_q      <= 1'b0;
      addr_q    <= 14'd0;
      wdata_q   <= 32'h0000_0000;
      frz_bus_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == ST_COPY) begin
        wr_q    <= (jtag_op_i == MB_JTAG_OP_WRITE);
        addr_q  <= jtag_addr_i;
        wdata_q <= jtag_wdata_i;
      end
      if (state_q == ST_BUS) begin
        frz_bus_q <= frz;
      end
    end
  end

  // ACKNOWLEDGE
  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      ack_tgl_q <= 1'b0;
      fail_q    <= 1'b0;
      rdata_q   <= 32'h0000_0000;
    end else if (ack) begin
      ack_tgl_q <= ~ack_tgl_q;
      fail_q    <= ack_fail;
      rdata_q   <= ack_rdata;
    end
  end

  assign jtag_ack_tgl_o = ack_tgl_q;
  assign jtag_fail_o    = fail_q;
  assign jtag_rdata_o   = rdata_q;

  assign bus_take_o     = (state_q == ST_REQ) & ~apb_start_i;
  assign bus_wr_o       = wr_q;
  assign bus_addr_o     = addr_q;
  assign bus_wdata_o    = wdata_q;

endmodule
