// Power-on sequencer and run arbiter with its register window.
`include "mb_widths.vh"
module mb_seq #(
    parameter integer HAS_RTS = 1,
    parameter integer WAIT_W  = 10  // abort limit of 2**WAIT_W cycles
) (
    input  wire                              clk,
    input  wire                              rst_clk_n,
    input  wire                              frz,
    // register bus
    input  wire                              rb_sel_i,
    input  wire [                      11:0] rb_addr_i,
    input  wire [                      31:0] rb_wdata_i,
    input  wire                              rb_wr_i,
    input  wire                              rb_rd_i,
    output reg  [                      31:0] rb_rdata_o,
    output wire                              rb_err_o,
    // strap and keyed requests
    input  wire                              post_en_i,
    input  wire                              bank_ready_i,
    input  wire                              run_req_i,
    input  wire [             `MB_TGT_W-1:0] run_tgt_i,
    input  wire [  `MB_MODE_W-`MB_OWN_W-1:0] run_mode_i,
    input  wire                              run_stop_i,
    input  wire                              chk_req_i,
    input  wire                              chk_fi_i,
    input  wire                              chk_stop_i,
    input  wire                              req_port_i,
    // result bank
    output wire                              post_begin_o,
    output wire                              rec_wr_o,
    output wire [             `MB_STG_W-1:0] rec_stage_o,
    output wire [             `MB_RES_W-1:0] rec_res_o,
    output wire                              fail_wr_o,
    output wire [             `MB_STG_W-1:0] fail_stage_o,
    output wire [             `MB_RES_W-1:0] fail_res_o,
    output wire                              pend_wr_o,
    output wire [             `MB_RES_W-1:0] pend_res_o,
    output wire                              abort_wr_o,
    output wire [             `MB_STG_W-1:0] abort_stage_o,
    output wire [            `MB_CODE_W-1:0] abort_code_o,
    output wire [             `MB_STG_W-1:0] cur_stage_o,
    output wire                              post_end_o,
    output wire [                       1:0] post_port_o,
    output wire                              post_done_ev_o,
    output wire                              sw_done_ev_o,
    output wire                              sw_pass_o,
    output wire                              chk_done_ev_o,
    output wire                              chk_pass_o,
    output wire                              busy_ev_o,
    output wire                              post_busy_o,
    output wire                              sw_busy_o,
    output wire                              sw_port_o,
    // engines
    output wire [                       4:0] eng_start_o,
    output wire [`MB_NUM_ENG*`MB_MODE_W-1:0] eng_mode_o,
    output wire [                       4:0] eng_abort_o,
    input  wire [                       4:0] eng_busy_i,
    input  wire [                       4:0] eng_done_i,
    input  wire [ `MB_NUM_ENG*`MB_RES_W-1:0] eng_result_i,
    // faults
    input  wire [                      15:0] flt_evt_i,
    output wire                              busy_evt_o,
    output wire                              busy_cause_o,
    output wire [            `MB_CODE_W-1:0] busy_code_o,
    output wire [            `MB_ITEM_W-1:0] busy_item_o,
    output wire                              wdog_evt_o,
    output wire                              wdog_cause_o,
    output wire [            `MB_CODE_W-1:0] wdog_code_o,
    output wire [            `MB_ITEM_W-1:0] wdog_item_o,
    // scheduler
    output wire                              sched_en_o,
    input  wire                              rts_req_i,
    input  wire                              rts_eng_i,
    input  wire [  `MB_MODE_W-`MB_OWN_W-1:0] rts_mode_i,
    output wire                              rts_gnt_o,
    output wire                              rts_done_o,
    output wire [             `MB_RES_W-1:0] rts_result_o,
    // clock stage and run outputs
    output reg  [                      23:0] clk_wdog_limit_o,
    output wire                              post_done_o,
    output wire                              post_pass_o,
    output wire                              clk_degraded_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LIM_W = 24;
  localparam integer STG_W = 3;

  // REGISTER OFFSETS
  localparam [11:0] ADDR_STG_EN = 12'h000;
  localparam [11:0] ADDR_STG_PARENT = 12'h004;
  localparam [11:0] ADDR_WDOG0 = 12'h010;
  localparam [11:0] ADDR_WDOG1 = 12'h014;
  localparam [11:0] ADDR_WDOG2 = 12'h018;
  localparam [11:0] ADDR_WDOG3 = 12'h01C;
  localparam [11:0] ADDR_WDOG4 = 12'h020;
  localparam [11:0] ADDR_STATUS = 12'h030;
  localparam [11:0] ADDR_OWNER = 12'h034;

  // RESET VALUES
  localparam [4:0] STG_EN_RESET = 5'b11111;
  localparam [14:0] STG_PARENT_RESET = {
    MB_STG_CLK, MB_STG_MEM, MB_STG_CLK, MB_STG_SUP, MB_STG_NONE
  };
  localparam [LIM_W-1:0] WDOG_SUP_RESET = 24'd32768;
  localparam [LIM_W-1:0] WDOG_CLK_RESET = 24'd8192;
  localparam [LIM_W-1:0] WDOG_MEM_RESET = 24'd786432;
  localparam [LIM_W-1:0] WDOG_LOGIC_RESET = 24'd2097152;
  localparam [LIM_W-1:0] WDOG_IMG_RESET = 24'd1048576;

  // CONFIGURATION REGISTERS
  reg     [      4:0] stg_en_q;
  reg     [     14:0] stg_parent_q;
  reg     [LIM_W-1:0] wdog_sup_q;
  reg     [LIM_W-1:0] wdog_mem_q;
  reg     [LIM_W-1:0] wdog_logic_q;
  reg     [LIM_W-1:0] wdog_img_q;

  wire                wr = rb_sel_i && rb_wr_i;
  wire                rd = rb_sel_i && rb_rd_i;

  // A parent at or above its own stage cannot be satisfied in time, so it
  // is stored as none.
  reg     [     14:0] parent_wr;
  integer             s;
  always @* begin
    for (s = 0; s < MB_NUM_STAGES; s = s + 1) begin
      if (rb_wdata_i[s*4+:STG_W] < s[STG_W-1:0]) begin
        parent_wr[s*STG_W+:STG_W] = rb_wdata_i[s*4+:STG_W];
      end else begin
        parent_wr[s*STG_W+:STG_W] = MB_STG_NONE;
      end
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      stg_en_q         <= STG_EN_RESET;
      stg_parent_q     <= STG_PARENT_RESET;
      wdog_sup_q       <= WDOG_SUP_RESET;
      clk_wdog_limit_o <= WDOG_CLK_RESET;
      wdog_mem_q       <= WDOG_MEM_RESET;
      wdog_logic_q     <= WDOG_LOGIC_RESET;
      wdog_img_q       <= WDOG_IMG_RESET;
    end else if (wr) begin
      case (rb_addr_i)
        ADDR_STG_EN:     stg_en_q <= rb_wdata_i[4:0];
        ADDR_STG_PARENT: stg_parent_q <= parent_wr;
        ADDR_WDOG0:      wdog_sup_q <= rb_wdata_i[LIM_W-1:0];
        ADDR_WDOG1:      clk_wdog_limit_o <= rb_wdata_i[LIM_W-1:0];
        ADDR_WDOG2:      wdog_mem_q <= rb_wdata_i[LIM_W-1:0];
        ADDR_WDOG3:      wdog_logic_q <= rb_wdata_i[LIM_W-1:0];
        ADDR_WDOG4:      wdog_img_q <= rb_wdata_i[LIM_W-1:0];
        default:         ;
      endcase
    end
  end

  // ARBITER
  wire         stage_wdog_evt;
  wire [  7:0] stage_wdog_item;
  wire         post_active;
  wire         post_grant;
  wire [  4:0] post_start;
  wire [  4:0] post_abort;
  wire [  4:0] post_hung;
  wire [  4:0] post_done;
  wire [114:0] post_result;
  wire [  9:0] owner;
  wire         refuse_evt;
  wire         refuse_hung;
  wire [  7:0] refuse_item;
  wire [  4:0] eng_hung;
  wire         hung_evt;
  wire [  7:0] hung_item;
  wire         hung_take;

  mb_seq_arb #(
      .HAS_RTS(HAS_RTS),
      .WAIT_W (WAIT_W)
  ) u_arb (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .frz          (frz),
      .post_en_i    (post_en_i),
      .bank_ready_i (bank_ready_i),
      .run_req_i    (run_req_i),
      .run_tgt_i    (run_tgt_i),
      .run_mode_i   (run_mode_i),
      .run_stop_i   (run_stop_i),
      .chk_req_i    (chk_req_i),
      .chk_fi_i     (chk_fi_i),
      .chk_stop_i   (chk_stop_i),
      .req_port_i   (req_port_i),
      .sup_evt_i    (flt_evt_i[MB_SRC_SUP]),
      .post_active_i(post_active),
      .post_start_i (post_start),
      .post_abort_i (post_abort),
      .post_hung_i  (post_hung),
      .post_grant_o (post_grant),
      .post_port_o  (post_port_o),
      .post_done_o  (post_done),
      .post_result_o(post_result),
      .owner_o      (owner),
      .eng_start_o  (eng_start_o),
      .eng_mode_o   (eng_mode_o),
      .eng_abort_o  (eng_abort_o),
      .eng_busy_i   (eng_busy_i),
      .eng_done_i   (eng_done_i),
      .eng_result_i (eng_result_i),
      .sw_done_ev_o (sw_done_ev_o),
      .sw_pass_o    (sw_pass_o),
      .chk_done_ev_o(chk_done_ev_o),
      .chk_pass_o   (chk_pass_o),
      .sw_busy_o    (sw_busy_o),
      .sw_port_o    (sw_port_o),
      .busy_evt_o   (refuse_evt),
      .busy_hung_o  (refuse_hung),
      .busy_item_o  (refuse_item),
      .hung_o       (eng_hung),
      .hung_evt_o   (hung_evt),
      .hung_item_o  (hung_item),
      .hung_take_i  (hung_take),
      .sched_en_o   (sched_en_o),
      .rts_req_i    (rts_req_i),
      .rts_eng_i    (rts_eng_i),
      .rts_mode_i   (rts_mode_i),
      .rts_gnt_o    (rts_gnt_o),
      .rts_done_o   (rts_done_o),
      .rts_result_o (rts_result_o)
  );

  // STAGE WALKER
  wire [4:0] rec_mask;

  mb_seq_post u_post (
      .clk           (clk),
      .rst_clk_n     (rst_clk_n),
      .frz           (frz),
      .stg_en_i      (stg_en_q),
      .stg_parent_i  (stg_parent_q),
      .wdog_limit_i  ({wdog_img_q, wdog_logic_q, wdog_mem_q, clk_wdog_limit_o, wdog_sup_q}),
      .post_grant_i  (post_grant),
      .owner_i       (owner),
      .busy_i        (eng_busy_i),
      .hung_i        (eng_hung),
      .done_i        (post_done),
      .result_i      (post_result),
      .sup_evt_i     (flt_evt_i[MB_SRC_SUP]),
      .clk_evt_i     (flt_evt_i[MB_SRC_CLK]),
      .run_stop_i    (run_stop_i),
      .post_active_o (post_active),
      .post_start_o  (post_start),
      .post_abort_o  (post_abort),
      .post_hung_o   (post_hung),
      .post_begin_o  (post_begin_o),
      .rec_wr_o      (rec_wr_o),
      .rec_stage_o   (rec_stage_o),
      .rec_res_o     (rec_res_o),
      .fail_wr_o     (fail_wr_o),
      .fail_stage_o  (fail_stage_o),
      .fail_res_o    (fail_res_o),
      .pend_wr_o     (pend_wr_o),
      .pend_res_o    (pend_res_o),
      .abort_wr_o    (abort_wr_o),
      .abort_stage_o (abort_stage_o),
      .abort_code_o  (abort_code_o),
      .cur_stage_o   (cur_stage_o),
      .rec_mask_o    (rec_mask),
      .post_end_o    (post_end_o),
      .post_done_o   (post_done_o),
      .post_pass_o   (post_pass_o),
      .clk_degraded_o(clk_degraded_o),
      .wdog_evt_o    (stage_wdog_evt),
      .wdog_item_o   (stage_wdog_item)
  );

  assign post_done_ev_o = post_end_o;
  assign busy_ev_o      = refuse_evt;
  assign post_busy_o    = post_active;

  // FAULT SOURCES
  // A refusal for a hung engine goes to the watchdog source as a hang, so
  // BUSY reports only the ordinary refusals, each as a single event.
  assign busy_evt_o     = refuse_evt && !refuse_hung;
  assign busy_cause_o   = busy_evt_o;
  assign busy_code_o    = MB_CODE_BUSY;
  assign busy_item_o    = refuse_item;

  // A stage watchdog takes the source first and a waiting hang report
  // follows. The cause stays high while a hung engine is still busy.
  wire [4:0] eng_held = eng_hung & eng_busy_i;

  assign hung_take      = hung_evt && !stage_wdog_evt;
  assign wdog_evt_o     = stage_wdog_evt || hung_evt;
  assign wdog_cause_o   = wdog_evt_o || |eng_held;
  assign wdog_code_o    = stage_wdog_evt ? MB_CODE_WDOG : MB_CODE_ENG_HUNG;
  assign wdog_item_o    = stage_wdog_evt ? stage_wdog_item : hung_item;

  // READ PORT
  wire [31:0] status_word = {
    11'd0,
    rec_mask,
    5'd0,
    cur_stage_o,
    eng_held[MB_ENG_CRC:MB_ENG_MBIST],
    sched_en_o,
    clk_degraded_o,
    post_pass_o,
    post_done_o,
    post_active
  };

  reg [31:0] rdata_d;
  always @* begin
    case (rb_addr_i)
      ADDR_STG_EN: rdata_d = {27'd0, stg_en_q};
      ADDR_STG_PARENT:
      rdata_d = {
        13'd0,
        stg_parent_q[14:12],
        1'b0,
        stg_parent_q[11:9],
        1'b0,
        stg_parent_q[8:6],
        1'b0,
        stg_parent_q[5:3],
        1'b0,
        stg_parent_q[2:0]
      };
      ADDR_WDOG0: rdata_d = {8'd0, wdog_sup_q};
      ADDR_WDOG1: rdata_d = {8'd0, clk_wdog_limit_o};
      ADDR_WDOG2: rdata_d = {8'd0, wdog_mem_q};
      ADDR_WDOG3: rdata_d = {8'd0, wdog_logic_q};
      ADDR_WDOG4: rdata_d = {8'd0, wdog_img_q};
      ADDR_STATUS: rdata_d = status_word;
      ADDR_OWNER: rdata_d = {22'd0, owner};
      default: rdata_d = 32'd0;
    endcase
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rb_rdata_o <= 32'd0;
    end else if (rd) begin
      rb_rdata_o <= rdata_d;
    end
  end

  assign rb_err_o = 1'b0;

endmodule
