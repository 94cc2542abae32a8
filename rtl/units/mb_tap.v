// Embedded IEEE 1149.1 TAP with the JTAG access register and its request toggle.
module mb_tap #(
    parameter [31:0] JTAG_IDCODE = 32'h14D42001
) (
    input  wire        tck_i,
    input  wire        trst_n_i,
    input  wire        tms_i,
    input  wire        tdi_i,
    output wire        tdo_o,
    output wire        tdo_en_o,
    input  wire        rst_ret_n,
    // request to the clk side
    output wire        jtag_req_tgl_o,
    output wire [ 1:0] jtag_op_o,
    output wire [13:0] jtag_addr_o,
    output wire [31:0] jtag_wdata_o,
    // acknowledge from the clk side
    input  wire        jtag_ack_tgl_i,
    input  wire        jtag_fail_i,
    input  wire [31:0] jtag_rdata_i
);

  // The shared table is included whole and the TAP uses most of it.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_jtag.vh"
  /* verilator lint_on UNUSEDPARAM */

  // STATES
  // The encoding is the one of the standard's example controller.
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_EXIT2_DR = 4'h0;
  localparam [STATE_W-1:0] ST_EXIT1_DR = 4'h1;
  localparam [STATE_W-1:0] ST_SHIFT_DR = 4'h2;
  localparam [STATE_W-1:0] ST_PAUSE_DR = 4'h3;
  localparam [STATE_W-1:0] ST_SELECT_IR = 4'h4;
  localparam [STATE_W-1:0] ST_UPDATE_DR = 4'h5;
  localparam [STATE_W-1:0] ST_CAPTURE_DR = 4'h6;
  localparam [STATE_W-1:0] ST_SELECT_DR = 4'h7;
  localparam [STATE_W-1:0] ST_EXIT2_IR = 4'h8;
  localparam [STATE_W-1:0] ST_EXIT1_IR = 4'h9;
  localparam [STATE_W-1:0] ST_SHIFT_IR = 4'hA;
  localparam [STATE_W-1:0] ST_PAUSE_IR = 4'hB;
  localparam [STATE_W-1:0] ST_IDLE = 4'hC;
  localparam [STATE_W-1:0] ST_UPDATE_IR = 4'hD;
  localparam [STATE_W-1:0] ST_CAPTURE_IR = 4'hE;
  localparam [STATE_W-1:0] ST_RESET = 4'hF;

  // FIELDS
  localparam integer IR_W = MB_JTAG_IR_W;
  localparam integer DR_W = MB_JTAG_DR_W;
  localparam integer ID_W = 32;
  localparam integer COUNT_W = 6;
  localparam [COUNT_W-1:0] COUNT_FULL = DR_W[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [ID_W-1:0] ID_VALUE = {JTAG_IDCODE[ID_W-1:1], 1'b1};

  // RESETS
  wire                      por_n;
  wire                      tap_rst_n;

  // CONTROLLER AND INSTRUCTION
  reg  [       STATE_W-1:0] state_q;
  reg  [       STATE_W-1:0] state_d;
  reg  [          IR_W-1:0] ir_shift_q;
  reg  [          IR_W-1:0] ir_q;

  // DATA REGISTERS
  reg  [          DR_W-1:0] dr_q;
  reg  [          DR_W-1:0] dr_capture;
  reg  [       COUNT_W-1:0] count_q;
  reg                       bad_scan_q;
  reg                       busy_q;
  reg                       tdo_q;
  reg                       tdo_en_q;

  // HELD REQUEST
  reg                       commit_q;  // fields loaded, toggle flips next
  reg                       req_tgl_q;
  reg  [  MB_JTAG_OP_W-1:0] op_q;
  reg  [MB_JTAG_ADDR_W-1:0] addr_q;
  reg  [MB_JTAG_DATA_W-1:0] wdata_q;
  wire                      ack_tgl_s2;

  wire                      sel_access;
  wire                      sel_idcode;
  wire                      capture_dr;
  wire                      shift_dr;
  wire                      update_dr;
  wire                      shift_ir;
  wire                      pending;
  wire [  MB_JTAG_OP_W-1:0] shift_op;
  wire                      shift_clear;
  wire                      op_active;
  wire                      length_ok;
  wire                      update_full;
  wire                      update_op;
  wire                      update_bad;
  wire                      update_clear;
  wire                      update_busy;
  wire                      update_accept;
  reg  [  MB_JTAG_OP_W-1:0] capture_status;
  wire [MB_JTAG_DATA_W-1:0] capture_data;

  // RESET RELEASE
  // trst_n_i stays asynchronous at both edges, as the standard has it. Only
  // the power-on reset is released through the synchronizer.
  mb_rst_sync u_por_sync (
      .clk         (tck_i),
      .rst_n       (rst_ret_n),
      .rst_sync_n_o(por_n)
  );

  assign tap_rst_n = por_n & trst_n_i;

  // NEXT STATE
  always @(*) begin
    case (state_q)
      ST_RESET:      state_d = tms_i ? ST_RESET : ST_IDLE;
      ST_IDLE:       state_d = tms_i ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_DR:  state_d = tms_i ? ST_SELECT_IR : ST_CAPTURE_DR;
      ST_CAPTURE_DR: state_d = tms_i ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_SHIFT_DR:   state_d = tms_i ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_EXIT1_DR:   state_d = tms_i ? ST_UPDATE_DR : ST_PAUSE_DR;
      ST_PAUSE_DR:   state_d = tms_i ? ST_EXIT2_DR : ST_PAUSE_DR;
      ST_EXIT2_DR:   state_d = tms_i ? ST_UPDATE_DR : ST_SHIFT_DR;
      ST_UPDATE_DR:  state_d = tms_i ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_IR:  state_d = tms_i ? ST_RESET : ST_CAPTURE_IR;
      ST_CAPTURE_IR: state_d = tms_i ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_SHIFT_IR:   state_d = tms_i ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_EXIT1_IR:   state_d = tms_i ? ST_UPDATE_IR : ST_PAUSE_IR;
      ST_PAUSE_IR:   state_d = tms_i ? ST_EXIT2_IR : ST_PAUSE_IR;
      ST_EXIT2_IR:   state_d = tms_i ? ST_UPDATE_IR : ST_SHIFT_IR;
      default:       state_d = tms_i ? ST_SELECT_DR : ST_IDLE;  // ST_UPDATE_IR
    endcase
  end

  always @(posedge tck_i or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      state_q <= ST_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  assign capture_dr = (state_q == ST_CAPTURE_DR);
  assign shift_dr   = (state_q == ST_SHIFT_DR);
  assign update_dr  = (state_q == ST_UPDATE_DR);
  assign shift_ir   = (state_q == ST_SHIFT_IR);

  // INSTRUCTION REGISTER
  // The instruction turns to IDCODE at the edge that enters Test-Logic-Reset,
  // so it is already IDCODE in that state.
  always @(posedge tck_i or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      ir_shift_q <= {IR_W{1'b0}};
      ir_q       <= MB_JTAG_INS_IDCODE;
    end else begin
      if (state_q == ST_CAPTURE_IR) begin
        ir_shift_q <= MB_JTAG_IR_CAPTURE;
      end else if (shift_ir) begin
        ir_shift_q <= {tdi_i, ir_shift_q[IR_W-1:1]};
      end
      if (state_d == ST_RESET) begin
        ir_q <= MB_JTAG_INS_IDCODE;
      end else if (state_q == ST_UPDATE_IR) begin
        ir_q <= ir_shift_q;
      end
    end
  end

  assign sel_access    = (ir_q == MB_JTAG_INS_ACCESS);
  assign sel_idcode    = (ir_q == MB_JTAG_INS_IDCODE);

  // UPDATE DECISION
  assign pending       = (req_tgl_q != ack_tgl_s2) | commit_q;
  assign shift_op      = dr_q[MB_JTAG_OP_LSB+:MB_JTAG_OP_W];
  assign shift_clear   = dr_q[MB_JTAG_CLEAR_BIT];
  assign op_active     = (shift_op == MB_JTAG_OP_READ) | (shift_op == MB_JTAG_OP_WRITE);
  assign length_ok     = (count_q == COUNT_FULL);
  assign update_full   = update_dr & sel_access & length_ok;
  assign update_op     = update_full & ~shift_clear & op_active & ~busy_q;
  assign update_bad    = update_dr & sel_access & ~length_ok;
  assign update_clear  = update_full & shift_clear;
  assign update_busy   = update_op & pending;
  assign update_accept = update_op & ~pending;

  // CAPTURE VALUE
  // The clk side holds jtag_fail_i and jtag_rdata_i steady while nothing is
  // pending and zeroes the data of writes and failures, so DATA follows the
  // acknowledged access, not a cancelled update. Busy masks both otherwise.
  always @(*) begin
    if (busy_q) begin
      capture_status = MB_JTAG_ST_BUSY;
    end else if (bad_scan_q) begin
      capture_status = MB_JTAG_ST_FAILED;
    end else if (pending) begin
      capture_status = MB_JTAG_ST_BUSY;
    end else if (jtag_fail_i) begin
      capture_status = MB_JTAG_ST_FAILED;
    end else begin
      capture_status = MB_JTAG_ST_OK;
    end
  end

  assign capture_data = (capture_status == MB_JTAG_ST_OK) ?
      jtag_rdata_i : {MB_JTAG_DATA_W{1'b0}};

  always @(*) begin
    if (sel_access) begin
      dr_capture = {1'b0, capture_data, addr_q, capture_status};
    end else if (sel_idcode) begin
      dr_capture = {{(DR_W - ID_W) {1'b0}}, ID_VALUE};
    end else begin
      dr_capture = {DR_W{1'b0}};
    end
  end

  // DATA REGISTER AND SHIFT COUNT
  // One shift register serves every instruction, with tdi_i entering at the
  // selected register's last bit. The count stops at its maximum, so an
  // over-long scan never wraps back to the full length.
  always @(posedge tck_i or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      dr_q    <= {DR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (capture_dr) begin
        dr_q    <= dr_capture;
        count_q <= {COUNT_W{1'b0}};
      end else if (shift_dr) begin
        if (sel_access) begin
          dr_q <= {tdi_i, dr_q[DR_W-1:1]};
        end else if (sel_idcode) begin
          dr_q <= {{(DR_W - ID_W) {1'b0}}, tdi_i, dr_q[ID_W-1:1]};
        end else begin
          dr_q <= {{(DR_W - 1) {1'b0}}, tdi_i};
        end
        if (count_q != COUNT_MAX) begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  // ACCESS FLAGS
  always @(posedge tck_i or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      bad_scan_q <= 1'b0;
      busy_q     <= 1'b0;
    end else begin
      if (capture_dr && sel_access) begin
        bad_scan_q <= 1'b0;
      end else if (update_bad) begin
        bad_scan_q <= 1'b1;
      end
      if (update_clear) begin
        busy_q <= 1'b0;
      end else if (update_busy) begin
        busy_q <= 1'b1;
      end
    end
  end

  // HELD REQUEST
  // Only the power-on reset clears these, so trst_n_i cannot tear a request
  // that the clk side is copying. Their load enable comes from TAP-reset
  // flops, so a trst_n_i edge close to the update edge can leave them half
  // loaded. The toggle therefore flips one edge later, from commit_q, which
  // trst_n_i clears, and a request is never raised on torn fields.
  always @(posedge tck_i or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= update_accept;
    end
  end

  always @(posedge tck_i or negedge por_n) begin
    if (!por_n) begin
      op_q    <= MB_JTAG_OP_NOP;
      addr_q  <= {MB_JTAG_ADDR_W{1'b0}};
      wdata_q <= {MB_JTAG_DATA_W{1'b0}};
    end else if (update_accept) begin
      op_q    <= shift_op;
      addr_q  <= dr_q[MB_JTAG_ADDR_LSB+:MB_JTAG_ADDR_W];
      wdata_q <= dr_q[MB_JTAG_DATA_LSB+:MB_JTAG_DATA_W];
    end
  end

  always @(posedge tck_i or negedge por_n) begin
    if (!por_n) begin
      req_tgl_q <= 1'b0;
    end else if (commit_q) begin
      req_tgl_q <= ~req_tgl_q;
    end
  end

  mb_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk  (tck_i),
      .rst_n(por_n),
      .d_i  (jtag_ack_tgl_i),
      .q_o  (ack_tgl_s2)
  );

  assign jtag_req_tgl_o = req_tgl_q;
  assign jtag_op_o      = op_q;
  assign jtag_addr_o    = addr_q;
  assign jtag_wdata_o   = wdata_q;

  // TEST DATA OUT
  always @(negedge tck_i or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_q    <= (shift_ir & ir_shift_q[0]) | (shift_dr & dr_q[0]);
      tdo_en_q <= shift_ir | shift_dr;
    end
  end

  assign tdo_o    = tdo_q;
  assign tdo_en_o = tdo_en_q;

endmodule
