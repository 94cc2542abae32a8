// Retained result bank of the power-on test, kept through a warm reset.
`include "mb_widths.vh"
module mb_reg_bank (
    input  wire                  clk,
    input  wire                  rst_ret_clk_n,
    input  wire                  frz,
    input  wire                  clr_i,
    input  wire                  post_begin_i,
    input  wire                  rec_wr_i,
    input  wire [ `MB_STG_W-1:0] rec_stage_i,
    input  wire [ `MB_RES_W-1:0] rec_res_i,
    input  wire                  fail_wr_i,
    input  wire [ `MB_STG_W-1:0] fail_stage_i,
    input  wire [ `MB_RES_W-1:0] fail_res_i,
    input  wire                  pend_wr_i,
    input  wire [ `MB_RES_W-1:0] pend_res_i,
    input  wire                  abort_wr_i,
    input  wire [ `MB_STG_W-1:0] abort_stage_i,
    input  wire [`MB_CODE_W-1:0] abort_code_i,
    input  wire [ `MB_STG_W-1:0] cur_stage_i,
    input  wire                  post_end_i,
    input  wire [           1:0] post_port_i,
    input  wire [           5:0] rd_word_i,
    output reg  [          31:0] rd_data_o,
    output wire                  bank_ready_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SIZES AND FIELDS
  localparam integer RUN_W = 16;
  localparam integer STG_W = 3;
  localparam integer SET_W = MB_NUM_STAGES * MB_RES_W;
  localparam [MB_RES_W-1:0] REC_NOT_RUN = {MB_RES_W{1'b0}};
  localparam [MB_RES_W-1:0] REC_ABORT_RESET = {
    MB_ST_ABORTED, MB_UNIT_SEQ, MB_CODE_ABORT_RESET, 8'h00
  };

  // READ WORDS (offset 0x100 + 4 * word)
  localparam [5:0] WORD_RUN = 6'h00;
  localparam [5:0] WORD_FIRST = 6'h02;
  localparam [5:0] WORD_ABORT = 6'h03;
  localparam [5:0] WORD_PEND = 6'h04;
  localparam [5:0] WORD_STAGE0 = 6'h08;
  localparam [5:0] WORD_PREV_RUN = 6'h10;
  localparam [5:0] WORD_PREV_STAGE0 = 6'h18;

  // RETAINED STATE
  reg     [   RUN_W-1:0] run_q;
  reg     [         1:0] port_q;  // 0 strap, 1 APB key, 2 JTAG key
  reg                    active_q;
  reg     [   STG_W-1:0] cur_q;
  reg     [   SET_W-1:0] stage_q;
  reg     [   RUN_W-1:0] prev_run_q;
  reg     [         1:0] prev_port_q;
  reg     [   SET_W-1:0] prev_stage_q;
  reg                    first_valid_q;
  reg     [   STG_W-1:0] first_stage_q;
  reg     [MB_RES_W-4:0] first_res_q;  // unit, code, item
  reg                    abort_valid_q;
  reg     [   RUN_W-1:0] abort_run_q;
  reg     [   STG_W-1:0] abort_stage_q;
  reg     [         7:0] abort_code_q;
  reg                    pend_valid_q;
  reg     [MB_RES_W-1:0] pend_res_q;

  reg     [   RUN_W-1:0] run_d;
  reg     [         1:0] port_d;
  reg                    active_d;
  reg     [   STG_W-1:0] cur_d;
  reg     [   SET_W-1:0] stage_d;
  reg     [   RUN_W-1:0] prev_run_d;
  reg     [         1:0] prev_port_d;
  reg     [   SET_W-1:0] prev_stage_d;
  reg                    first_valid_d;
  reg     [   STG_W-1:0] first_stage_d;
  reg     [MB_RES_W-4:0] first_res_d;
  reg                    abort_valid_d;
  reg     [   RUN_W-1:0] abort_run_d;
  reg     [   STG_W-1:0] abort_stage_d;
  reg     [         7:0] abort_code_d;
  reg                    pend_valid_d;
  reg     [MB_RES_W-1:0] pend_res_d;

  reg                    frz_prev_q;
  reg                    ready_q;
  wire                   recover;
  wire                   seq_ok;
  integer                s;
  integer                k;
  integer                f;

  // The status bits of a failure result are not kept, FIRST names the
  // stage instead.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [         2:0] fail_status_unused = fail_res_i[MB_RES_W-1:MB_RES_ST];
  /* verilator lint_on UNUSEDSIGNAL */

  // RECOVERY TRIGGER
  // Requests from mb_seq are dropped until the bank is ready, so the
  // recovery step never meets a record write in the same cycle.
  assign recover = frz_prev_q & ~frz & active_q;
  assign seq_ok  = ready_q;

  // NEXT STATE
  always @(*) begin
    run_d         = run_q;
    port_d        = port_q;
    active_d      = active_q;
    cur_d         = cur_q;
    stage_d       = stage_q;
    prev_run_d    = prev_run_q;
    prev_port_d   = prev_port_q;
    prev_stage_d  = prev_stage_q;
    first_valid_d = first_valid_q;
    first_stage_d = first_stage_q;
    first_res_d   = first_res_q;
    abort_valid_d = abort_valid_q;
    abort_run_d   = abort_run_q;
    abort_stage_d = abort_stage_q;
    abort_code_d  = abort_code_q;
    pend_valid_d  = pend_valid_q;
    pend_res_d    = pend_res_q;

    // bank clear keeps the run tracking
    if (clr_i) begin
      run_d         = {RUN_W{1'b0}};
      port_d        = 2'd0;
      stage_d       = {SET_W{1'b0}};
      prev_run_d    = {RUN_W{1'b0}};
      prev_port_d   = 2'd0;
      prev_stage_d  = {SET_W{1'b0}};
      first_valid_d = 1'b0;
      first_stage_d = {STG_W{1'b0}};
      first_res_d   = {(MB_RES_W - 3) {1'b0}};
      abort_valid_d = 1'b0;
      abort_run_d   = {RUN_W{1'b0}};
      abort_stage_d = {STG_W{1'b0}};
      abort_code_d  = 8'h00;
      pend_valid_d  = 1'b0;
      pend_res_d    = {MB_RES_W{1'b0}};
    end

    // recovery after a warm reset
    if (recover) begin
      if (pend_valid_q) begin
        stage_d[MB_STG_IMG*MB_RES_W+:MB_RES_W] = pend_res_q;
        pend_valid_d = 1'b0;
      end
      for (s = 0; s < MB_NUM_STAGES; s = s + 1) begin
        if (stage_d[s*MB_RES_W+MB_RES_ST+:3] == MB_ST_NOT_RUN) begin
          stage_d[s*MB_RES_W+:MB_RES_W] = REC_ABORT_RESET;
        end
      end
      abort_valid_d = 1'b1;
      abort_run_d   = run_q;
      abort_stage_d = cur_q;
      abort_code_d  = MB_CODE_ABORT_RESET;
      active_d      = 1'b0;
    end

    // start of a power-on test
    if (seq_ok && post_begin_i) begin
      prev_run_d   = run_d;
      prev_port_d  = port_d;
      prev_stage_d = stage_d;
      run_d        = run_d + 1'b1;
      port_d       = post_port_i;
      for (s = 0; s < MB_NUM_STAGES; s = s + 1) begin
        stage_d[s*MB_RES_W+:MB_RES_W] = REC_NOT_RUN;
      end
      pend_valid_d = 1'b0;
      active_d     = 1'b1;
    end

    // stage record
    if (seq_ok && rec_wr_i) begin
      for (s = 0; s < MB_NUM_STAGES; s = s + 1) begin
        if (rec_stage_i == s[STG_W-1:0]) begin
          stage_d[s*MB_RES_W+:MB_RES_W] = rec_res_i;
        end
      end
      if (rec_stage_i == MB_STG_IMG) begin
        pend_valid_d = 1'b0;
      end
    end

    // pending result
    if (seq_ok && pend_wr_i) begin
      pend_valid_d = 1'b1;
      pend_res_d   = pend_res_i;
    end

    // first failure
    if (seq_ok && fail_wr_i && !first_valid_d) begin
      first_valid_d = 1'b1;
      first_stage_d = fail_stage_i;
      first_res_d   = fail_res_i[MB_RES_ST-1:0];
    end

    // abort record
    if (seq_ok && abort_wr_i) begin
      abort_valid_d = 1'b1;
      abort_run_d   = run_d;
      abort_stage_d = abort_stage_i;
      abort_code_d  = abort_code_i;
    end

    // current stage and end of test
    if (seq_ok && active_d) begin
      cur_d = cur_stage_i;
    end
    if (seq_ok && post_end_i) begin
      active_d = 1'b0;
    end
  end

  // FAILURE IN THE FROZEN CYCLES
  // A stage failure that mb_seq reports in the two frozen cycles before the
  // internal reset is kept in its stage record, or for IMG in the pending
  // slot, as it is in FIRST. The recovery then leaves it, and FIRST never
  // names a stage whose record reads ABORTED.
  wire frz_rec = active_q && rec_wr_i && (rec_res_i[MB_RES_ST+:3] == MB_ST_FAIL);
  wire frz_pend = active_q && pend_wr_i && (pend_res_i[MB_RES_ST+:3] == MB_ST_FAIL);

  // RETAINED FLOPS
  // While the freeze is high only a stage failure is written (above and
  // FIRST below). Each is a single load from mb_seq flops that the internal
  // reset clears at a clock edge, so it cannot be torn.
  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      run_q         <= {RUN_W{1'b0}};
      port_q        <= 2'd0;
      active_q      <= 1'b0;
      cur_q         <= {STG_W{1'b0}};
      stage_q       <= {SET_W{1'b0}};
      prev_run_q    <= {RUN_W{1'b0}};
      prev_port_q   <= 2'd0;
      prev_stage_q  <= {SET_W{1'b0}};
      abort_valid_q <= 1'b0;
      abort_run_q   <= {RUN_W{1'b0}};
      abort_stage_q <= {STG_W{1'b0}};
      abort_code_q  <= 8'h00;
      pend_valid_q  <= 1'b0;
      pend_res_q    <= {MB_RES_W{1'b0}};
    end else if (!frz) begin
      run_q         <= run_d;
      port_q        <= port_d;
      active_q      <= active_d;
      cur_q         <= cur_d;
      stage_q       <= stage_d;
      prev_run_q    <= prev_run_d;
      prev_port_q   <= prev_port_d;
      prev_stage_q  <= prev_stage_d;
      abort_valid_q <= abort_valid_d;
      abort_run_q   <= abort_run_d;
      abort_stage_q <= abort_stage_d;
      abort_code_q  <= abort_code_d;
      pend_valid_q  <= pend_valid_d;
      pend_res_q    <= pend_res_d;
    end else begin
      if (frz_rec) begin
        for (f = 0; f < MB_NUM_STAGES; f = f + 1) begin
          if (rec_stage_i == f[STG_W-1:0]) begin
            stage_q[f*MB_RES_W+:MB_RES_W] <= rec_res_i;
          end
        end
        cur_q <= cur_stage_i;
        if (rec_stage_i == MB_STG_IMG) begin
          pend_valid_q <= 1'b0;
        end
      end
      if (frz_pend) begin
        pend_valid_q <= 1'b1;
        pend_res_q   <= pend_res_i;
      end
    end
  end

  // FIRST FAILURE
  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      first_valid_q <= 1'b0;
      first_stage_q <= {STG_W{1'b0}};
      first_res_q   <= {(MB_RES_W - 3) {1'b0}};
    end else if (!frz) begin
      first_valid_q <= first_valid_d;
      first_stage_q <= first_stage_d;
      first_res_q   <= first_res_d;
    end else if (fail_wr_i && !first_valid_q) begin
      first_valid_q <= 1'b1;
      first_stage_q <= fail_stage_i;
      first_res_q   <= fail_res_i[MB_RES_ST-1:0];
    end
  end

  // READY
  // Ready rises in the second cycle after the freeze falls, one cycle
  // after the recovery step has been written.
  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      frz_prev_q <= 1'b1;
      ready_q    <= 1'b0;
    end else begin
      frz_prev_q <= frz;
      ready_q    <= ~frz & ~frz_prev_q;
    end
  end

  assign bank_ready_o = ready_q;

  // READ PORT
  always @(*) begin
    rd_data_o = 32'h0000_0000;
    case (rd_word_i)
      WORD_RUN: begin
        rd_data_o[15:0]  = run_q;
        rd_data_o[16]    = active_q;
        rd_data_o[22:20] = cur_q;
        rd_data_o[25:24] = port_q;
      end
      WORD_FIRST: begin
        rd_data_o[2:0]   = first_stage_q;
        rd_data_o[7:4]   = first_res_q[MB_RES_UN+:4];
        rd_data_o[15:8]  = first_res_q[MB_RES_CD+:8];
        rd_data_o[23:16] = first_res_q[MB_RES_IT+:8];
        rd_data_o[31]    = first_valid_q;
      end
      WORD_ABORT: begin
        rd_data_o[15:0]  = abort_run_q;
        rd_data_o[23:16] = abort_code_q;
        rd_data_o[26:24] = abort_stage_q;
        rd_data_o[31]    = abort_valid_q;
      end
      WORD_PEND: begin
        rd_data_o     = rec_word(pend_res_q);
        rd_data_o[31] = pend_valid_q;
      end
      WORD_PREV_RUN: begin
        rd_data_o[15:0]  = prev_run_q;
        rd_data_o[25:24] = prev_port_q;
      end
      default: begin
        for (k = 0; k < MB_NUM_STAGES; k = k + 1) begin
          if (rd_word_i == WORD_STAGE0 + k[5:0]) begin
            rd_data_o = rec_word(stage_q[k*MB_RES_W+:MB_RES_W]);
          end
          if (rd_word_i == WORD_PREV_STAGE0 + k[5:0]) begin
            rd_data_o = rec_word(prev_stage_q[k*MB_RES_W+:MB_RES_W]);
          end
        end
      end
    endcase
  end

  // Record layout seen by software: status, unit, code, item in bytes.
  function automatic [31:0] rec_word;
    input [MB_RES_W-1:0] rec;
    begin
      rec_word        = 32'h0000_0000;
      rec_word[2:0]   = rec[MB_RES_ST+:3];
      rec_word[7:4]   = rec[MB_RES_UN+:4];
      rec_word[15:8]  = rec[MB_RES_CD+:8];
      rec_word[23:16] = rec[MB_RES_IT+:8];
    end
  endfunction

endmodule
