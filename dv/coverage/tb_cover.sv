// Cover points of the test plan, sampled inside mb_top.
module tb_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        rst_ret_n,
    input logic        psel,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic        frz,
    input logic        win0_wr,
    input logic [ 9:0] win0_word,
    input logic [31:0] rb_wdata,
    input logic        bank_clr,
    input logic        post_busy,
    input logic [15:0] flt_evt,
    input logic [15:0] w1c,
    input logic [ 7:0] busy_item,
    input logic [ 7:0] access_count,
    input logic        recover,
    input logic        pend_valid,
    input logic        first_set,
    input logic [ 2:0] first_stage,
    input logic        strap_grant,
    input logic        penable,
    input logic        pready,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        post_done,
    input logic        rep_shift,
    input logic        rep_upd,
    input logic        ram_access,
    input logic        tck,
    input logic        trst_n,
    input logic        tms,
    input logic        tdi,
    input logic        tdo
);

  `include "mb_defs.vh"

  localparam logic [9:0] WORD_RUN_CTRL = 10'h001;
  localparam logic [9:0] WORD_BANK_CLR = 10'h041;
  localparam logic [15:0] ADDR_BANK_CLR = 16'h0104;

  // FAULT STATUS CLEARS
  // Cycles from the latest event of a source to a W1C of its status bit
  longint unsigned cycle;
  longint unsigned last_event[MB_NUM_SRC];
  longint unsigned w1c_gap;

  covergroup cg_w1c;
    cp_gap: coverpoint w1c_gap {
      bins same_cycle = {0};
      bins one_after = {1};
      bins two_after = {2};
      bins three_after = {3};
    }
  endgroup

  cg_w1c w1c_cover = new;

  // A clear in the cycle of the source's first event has no earlier event
  // to measure from, and is still counted as a clear in the event cycle.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int s = 0; s < MB_NUM_SRC; s++) begin
      if (w1c[s] === 1'b1 && (flt_evt[s] === 1'b1 || last_event[s] != 0)) begin
        w1c_gap = flt_evt[s] === 1'b1 ? 0 : cycle - last_event[s];
        w1c_cover.sample();
      end
      if (flt_evt[s] === 1'b1) last_event[s] <= cycle;
    end
  end

  initial begin
    cycle = 1;
    for (int s = 0; s < MB_NUM_SRC; s++) last_event[s] = 0;
  end

  // RESETS DURING APB TRANSFERS
  bit       warm;
  bit [1:0] transfer;  // PSEL, PWRITE

  covergroup cg_reset_in_transfer;
    cp_reset: coverpoint warm {bins power_on = {1'b0}; bins warm = {1'b1};}
    cp_transfer: coverpoint transfer {bins write = {2'b11}; bins read = {2'b10};}
    x_reset_transfer: cross cp_reset, cp_transfer;
  endgroup

  cg_reset_in_transfer reset_cover = new;

  always @(negedge rst_n) begin
    if (rst_ret_n === 1'b1) begin
      warm     = 1'b1;
      transfer = {psel === 1'b1, pwrite === 1'b1};
      reset_cover.sample();
    end
  end

  always @(negedge rst_ret_n) begin
    warm     = 1'b0;
    transfer = {psel === 1'b1, pwrite === 1'b1};
    reset_cover.sample();
  end

  // KEYS
  logic [3:0] key;

  covergroup cg_stop_key;
    cp_key: coverpoint key {bins stop[] = {[4'h0 : 4'h9], [4'hB : 4'hF]};}
  endgroup

  cg_stop_key stop_cover = new;

  always @(posedge clk) begin
    if (win0_wr === 1'b1 && frz === 1'b0 && win0_word == WORD_RUN_CTRL) begin
      key = rb_wdata[3:0];
      stop_cover.sample();
    end
  end

  // REFUSED STARTS
  covergroup cg_refusal @(posedge clk iff (flt_evt[MB_SRC_BUSY] === 1'b1));
    cp_target: coverpoint busy_item {
      bins post = {MB_TGT_POST};
      bins lbist = {MB_TGT_LBIST};
      bins mbist = {MB_TGT_MBIST};
      bins selfcheck = {8'h0F};
    }
  endgroup

  cg_refusal refusal_cover = new;

  // RESULT BANK
  covergroup cg_pending_at_recovery @(posedge clk iff (recover === 1'b1));
    cp_pending: coverpoint pend_valid {bins img_pending = {1'b1};}
  endgroup

  covergroup cg_first_failure @(posedge clk iff (first_set === 1'b1));
    cp_stage: coverpoint first_stage {bins img = {MB_STG_IMG};}
  endgroup

  covergroup cg_bank_clear_in_post @(posedge clk iff (bank_clr === 1'b1));
    cp_post: coverpoint post_busy {bins post_running = {1'b1};}
  endgroup

  // A clear that reached the slave in the freeze is dropped, and one that
  // is still waiting at PSEL is served after the reset.
  bit freeze_dropped;
  bit freeze_held;

  covergroup cg_bank_clear_in_freeze @(posedge clk iff (frz === 1'b1));
    cp_dropped: coverpoint freeze_dropped {bins dropped = {1'b1};}
    cp_held: coverpoint freeze_held {bins held_off = {1'b1};}
  endgroup

  cg_pending_at_recovery  pending_cover = new;
  cg_first_failure        first_cover = new;
  cg_bank_clear_in_post   clear_post_cover = new;
  cg_bank_clear_in_freeze clear_freeze_cover = new;

  assign freeze_dropped = win0_wr === 1'b1 && win0_word == WORD_BANK_CLR && rb_wdata[3:0] == MB_KEY_START;
  assign freeze_held = psel === 1'b1 && pwrite === 1'b1 && paddr == ADDR_BANK_CLR;

  // ACCESS COUNT
  covergroup cg_access_count @(posedge clk iff (flt_evt[MB_SRC_ACCESS] === 1'b1));
    cp_count: coverpoint access_count {bins saturated = {8'hFF};}
  endgroup

  cg_access_count access_cover = new;

  // STRAP POST AFTER A RECOVERY
  bit recovered;

  always @(posedge clk or negedge rst_ret_n) begin
    if (!rst_ret_n) recovered <= 1'b0;
    else if (recover === 1'b1) recovered <= 1'b1;
  end

  covergroup cg_strap_post @(posedge clk iff (strap_grant === 1'b1));
    cp_recovered: coverpoint recovered {bins after_recovery = {1'b1};}
  endgroup

  cg_strap_post strap_cover = new;

  // MEMORY REPAIR FLOW
  // Steps are told apart by the loads of a run: a run starts at a POST
  // (post_done_o falls) or a March or repair-load key, and its loads are
  // counted from there. March accesses after load n belong to the step
  // that load opens. Outcomes come from software's reads of window 10
  // and of the March result.
  localparam logic [15:0] ADDR_RUN_CTRL = 16'h0004;
  localparam logic [15:0] ADDR_MBI_RESULT = 16'h5008;
  localparam logic [15:0] ADDR_REP_STATUS = 16'hA004;
  localparam logic [15:0] ADDR_REP_STATE = 16'hA008;

  typedef enum int {
    STEP_EMPTY_LOAD,
    STEP_ANALYSIS,
    STEP_LOAD,
    STEP_RERUN,
    STEP_RETRY,
    STEP_SPARE_FAILED,
    STEP_CHAIN_FAULT,
    STEP_REPAIR_LOAD
  } rep_step_t;

  rep_step_t rep_step;
  logic [1:0] rep_outcome;
  int        rep_loads;  // loads completed in the current run
  bit        rep_load_run;  // the current run is a repair-load run
  bit        rep_counted;  // the March step after the latest load is counted
  bit        rep_shifting;
  logic      post_done_seen;

  covergroup cg_rep_step;
    cp_step: coverpoint rep_step {
      bins empty_load = {STEP_EMPTY_LOAD};
      bins analysis = {STEP_ANALYSIS};
      bins load = {STEP_LOAD};
      bins rerun = {STEP_RERUN};
      bins retry = {STEP_RETRY};
      bins spare_failed = {STEP_SPARE_FAILED};
      bins chain_fault = {STEP_CHAIN_FAULT};
      bins repair_load_run = {STEP_REPAIR_LOAD};
    }
  endgroup

  covergroup cg_rep_outcome;
    cp_outcome: coverpoint rep_outcome {
      bins none = {MB_REP_NONE};
      bins repaired = {MB_REP_REPAIRED};
      bins unrepairable = {MB_REP_UNREP};
      bins spare_failed = {MB_REP_SPARE};
    }
  endgroup

  cg_rep_step    rep_step_cover = new;
  cg_rep_outcome rep_outcome_cover = new;

  task automatic rep_sample_step(input rep_step_t step);
    rep_step = step;
    rep_step_cover.sample();
  endtask

  always @(posedge clk or negedge rst_ret_n) begin
    if (!rst_ret_n) begin
      rep_loads <= 0;
      rep_load_run <= 1'b0;
      rep_counted <= 1'b1;
      rep_shifting <= 1'b0;
      post_done_seen <= 1'b0;
    end else begin
      post_done_seen <= post_done;

      // a new run
      if (post_done_seen === 1'b1 && post_done === 1'b0) begin
        rep_loads <= 0;
        rep_load_run <= 1'b0;
        rep_counted <= 1'b1;
      end
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 &&
          paddr == ADDR_RUN_CTRL && pwdata[3:0] == MB_KEY_START &&
          (pwdata[7:4] == MB_TGT_MBIST || pwdata[7:4] == MB_TGT_REPLOAD)) begin
        rep_loads <= 0;
        rep_load_run <= pwdata[7:4] == MB_TGT_REPLOAD;
        rep_counted <= 1'b1;
      end

      // loads
      rep_shifting <= rep_shift === 1'b1;
      if (rep_upd === 1'b1) begin
        rep_loads <= rep_loads + 1;
        rep_counted <= 1'b0;
        if (rep_load_run) rep_sample_step(STEP_REPAIR_LOAD);
        else if (rep_loads == 0) rep_sample_step(STEP_EMPTY_LOAD);
        else if (rep_loads == 1) rep_sample_step(STEP_LOAD);
      end
      if (rep_shift === 1'b1 && !rep_shifting && rep_loads == 2 && !rep_load_run)
        rep_sample_step(STEP_RETRY);

      // March steps
      if (ram_access === 1'b1 && !rep_counted && !rep_load_run && rep_shift !== 1'b1) begin
        rep_counted <= 1'b1;
        if (rep_loads == 1) rep_sample_step(STEP_ANALYSIS);
        else if (rep_loads == 2) rep_sample_step(STEP_RERUN);
      end

      // outcomes read by software
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b0) begin
        if (paddr == ADDR_REP_STATE) begin
          for (int m = 0; m < 16; m++) begin
            rep_outcome = prdata[2*m+:2];
            rep_outcome_cover.sample();
            if (prdata[2*m+:2] == MB_REP_SPARE) rep_sample_step(STEP_SPARE_FAILED);
          end
        end
        if (paddr == ADDR_REP_STATUS && prdata[1] === 1'b1) rep_sample_step(STEP_CHAIN_FAULT);
        if (paddr == ADDR_MBI_RESULT && prdata[15:8] == MB_CODE_MEM_CHAIN)
          rep_sample_step(STEP_CHAIN_FAULT);
      end
    end
  end

  // JTAG
  // A TAP on the pins follows the port: every state and transition, the
  // operation of every update of ACCESS and the status of every capture.
  typedef enum int {
    OP_NOP,
    OP_READ,
    OP_WRITE,
    OP_NOP3,
    OP_CLEAR,
    OP_BAD_SCAN
  } jtag_op_t;

  mb_tlm_pkg::tap_state_t tap_state;  // reset by trst_n_i, low at time 0
  mb_tlm_pkg::tap_state_t tap_from;
  bit                     tap_tms;
  logic [4:0]             tap_ir;
  logic [4:0]             tap_ir_shift;
  logic [48:0]            tap_dr;
  int unsigned            tap_shifts;
  jtag_op_t               jtag_op;
  logic [1:0]             jtag_status;

  covergroup cg_jtag_tap;
    // Explicit bins: an enum of int would get 64 automatic bins in Verilator.
    cp_state: coverpoint tap_from {
      bins state[] = {[mb_tlm_pkg::TAP_RESET:mb_tlm_pkg::TAP_UPDATE_IR]};
    }
    cp_tms: coverpoint tap_tms;
    x_transition: cross cp_state, cp_tms;
  endgroup

  covergroup cg_jtag_op;
    cp_op: coverpoint jtag_op {
      bins op[] = {OP_NOP, OP_READ, OP_WRITE, OP_NOP3, OP_CLEAR, OP_BAD_SCAN};
    }
  endgroup

  covergroup cg_jtag_status;
    cp_status: coverpoint jtag_status {
      bins ok = {mb_tlm_pkg::JTAG_OK};
      bins failed = {mb_tlm_pkg::JTAG_FAILED};
      bins busy = {mb_tlm_pkg::JTAG_BUSY};
    }
  endgroup

  cg_jtag_tap tap_cover = new;
  cg_jtag_op jtag_op_cover = new;
  cg_jtag_status jtag_status_cover = new;

  always @(posedge tck or negedge trst_n or negedge rst_ret_n) begin
    if (trst_n !== 1'b1 || rst_ret_n !== 1'b1) begin
      tap_state <= mb_tlm_pkg::TAP_RESET;
      tap_ir <= mb_tlm_pkg::JTAG_IR_IDCODE;
    end else begin
      tap_from = tap_state;
      tap_tms = (tms === 1'b1);
      tap_cover.sample();
      case (tap_state)
        mb_tlm_pkg::TAP_CAPTURE_DR: tap_shifts <= 0;
        mb_tlm_pkg::TAP_SHIFT_DR: begin
          // the status leaves first, LSB first
          if (tap_ir == mb_tlm_pkg::JTAG_IR_ACCESS && tap_shifts == 0) jtag_status[0] = tdo;
          if (tap_ir == mb_tlm_pkg::JTAG_IR_ACCESS && tap_shifts == 1) begin
            jtag_status[1] = tdo;
            if (!$isunknown(jtag_status)) jtag_status_cover.sample();
          end
          tap_dr <= {tdi, tap_dr[48:1]};
          tap_shifts <= tap_shifts + 1;
        end
        mb_tlm_pkg::TAP_UPDATE_DR: begin
          if (tap_ir == mb_tlm_pkg::JTAG_IR_ACCESS) begin
            if (tap_shifts != mb_tlm_pkg::JTAG_ACCESS_LEN) jtag_op = OP_BAD_SCAN;
            else if (tap_dr[48]) jtag_op = OP_CLEAR;
            else jtag_op = jtag_op_t'(tap_dr[1:0]);
            jtag_op_cover.sample();
          end
        end
        mb_tlm_pkg::TAP_CAPTURE_IR: tap_ir_shift <= mb_tlm_pkg::JTAG_IR_CAPTURE;
        mb_tlm_pkg::TAP_SHIFT_IR: tap_ir_shift <= {tdi, tap_ir_shift[4:1]};
        mb_tlm_pkg::TAP_UPDATE_IR: tap_ir <= tap_ir_shift;
        default: ;
      endcase
      tap_state <= mb_tlm_pkg::tap_next(tap_state, tms === 1'b1);
      if (mb_tlm_pkg::tap_next(tap_state, tms === 1'b1) == mb_tlm_pkg::TAP_RESET)
        tap_ir <= mb_tlm_pkg::JTAG_IR_IDCODE;
    end
  end

endmodule

bind mb_top tb_cover u_tb_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .rst_ret_n   (rst_ret_n),
    .psel        (psel_i),
    .pwrite      (pwrite_i),
    .paddr       (paddr_i),
    .frz         (u_reg.frz),
    .win0_wr     (u_reg.win0_wr),
    .win0_word   (u_reg.win0_word),
    .rb_wdata    (u_reg.rb_wdata_q),
    .bank_clr    (u_reg.bank_clr),
    .post_busy   (u_reg.post_busy_i),
    .flt_evt     (u_flt.flt_evt_i),
    .w1c         (u_flt.w1c),
    .busy_item   (u_flt.flt_item_i[8*MB_SRC_BUSY+:8]),
    .access_count(u_flt.count_q[8*MB_SRC_ACCESS+:8]),
    .recover     (u_reg.u_bank.recover),
    .pend_valid  (u_reg.u_bank.pend_valid_q),
    .first_set   (u_reg.u_bank.first_valid_d && !u_reg.u_bank.first_valid_q),
    .first_stage (u_reg.u_bank.first_stage_d),
    .strap_grant (u_seq.u_arb.strap_take && u_seq.u_arb.post_en_i),
    .penable     (penable_i),
    .pready      (pready_o),
    .pwdata      (pwdata_i),
    .prdata      (prdata_o),
    .post_done   (post_done_o),
    .rep_shift   (rep_shift_o),
    .rep_upd     (rep_upd_o),
    .ram_access  (|ram_cs_o),
    .tck         (tck_i),
    .trst_n      (trst_n_i),
    .tms         (tms_i),
    .tdi         (tdi_i),
    .tdo         (tdo_o)
);
