// Proof wrapper showing that the stage walk records each stage once and in order.
module mb_fv_seq_walk;

  localparam integer NENG = 5;
  localparam integer RES_W = 23;
  localparam integer ANSWER = 6;  // cycles an engine model may take to answer an abort
  localparam integer WAIT_W = 3;  // abort limit of 8 cycles, so hangs fit the bound
  localparam [1:0] OWN_NONE = 2'd0;
  localparam [1:0] OWN_POST = 2'd1;
  localparam [1:0] OWN_SW = 2'd2;
  localparam [1:0] OWN_SLICE = 2'd3;
  localparam integer ENG_MBIST = 2;
  localparam integer ENG_LBIST = 3;
  localparam integer ENG_CRC = 4;

  // FREE INPUTS
`ifdef FORMAL
  wire clk;
  (* anyseq *) wire [           3:0] free_word;
  (* anyseq *) wire [          31:0] free_wdata;
  (* anyseq *) wire [           3:0] free_tgt;
  (* anyseq *) wire [           5:0] free_mode;
  (* anyseq *) wire [          15:0] free_ctl;
  (* anyseq *) wire [      NENG-1:0] free_done;
  (* anyseq *) wire [NENG*RES_W-1:0] free_result;
  (* anyseq *) wire [      NENG-1:0] deaf;
`else
  reg                   clk = 1'b0;
  reg  [           3:0] free_word = '0;
  reg  [          31:0] free_wdata = '0;
  reg  [           3:0] free_tgt = '0;
  reg  [           5:0] free_mode = '0;
  reg  [          15:0] free_ctl = '0;
  reg  [      NENG-1:0] free_done = '0;
  reg  [NENG*RES_W-1:0] free_result = '0;
  reg  [      NENG-1:0] deaf = '0;  // engine ignores its abort and does not end
  integer               cycle = 0;
  integer               hangs = 0;
  always #5 clk = !clk;
  always @(negedge clk) begin
    free_word  = $urandom;
    free_wdata = ($urandom % 2) ? $urandom : ($urandom % 64);
    free_tgt   = $urandom % 6;
    free_mode  = $urandom;
    free_ctl   = $urandom;
    free_ctl[0] = ($urandom % 3000) != 0;  // warm reset
    free_ctl[1] = ($urandom % 20000) != 0;  // power-on reset
    free_ctl[3] = ($urandom % 8) == 0;  // run request
    free_ctl[5] = ($urandom % 64) == 0;  // run stop
    free_ctl[6] = ($urandom % 32) == 0;  // self-check request
    free_ctl[8] = ($urandom % 128) == 0;  // self-check stop
    free_ctl[9] = ($urandom % 500) == 0;  // supply event
    free_ctl[12] = ($urandom % 16) == 0;  // register write
    for (int e = 0; e < NENG; e++) free_done[e] = ($urandom % 12) == 0;
    for (int w = 0; w < NENG; w++) free_result[w*RES_W+:RES_W] = {$urandom % 6, 20'($urandom)};
    for (int w = 0; w < NENG; w++) begin
      if (deaf[w]) deaf[w] = ($urandom % 40) != 0;
      else deaf[w] = ($urandom % 2000) == 0;
    end
    cycle = cycle + 1;
    if (cycle == 200000) begin
      // The hang records hold vacuously unless a stage did record one.
      if (hangs == 0) $error("no stage recorded a hang");
      else $display("%0d hang records\nTEST PASSED", hangs);
      $finish;
    end
  end
`endif

  // RESETS
  // The warm reset is held low for at least four cycles once it falls.
  reg  [1:0] hold_q = 2'd0;
  reg        started_q = 1'b0;
  wire       rst_n = (hold_q != 2'd0) ? 1'b0 : free_ctl[0];
  wire       rst_ret_n = started_q && free_ctl[1];
  wire       rst_clk_n;
  wire       rst_ret_clk_n;
  wire       frz;

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (hold_q != 2'd0) begin
      hold_q <= hold_q - 2'd1;
    end else if (!free_ctl[0]) begin
      hold_q <= 2'd3;
    end
  end

  mb_rst_ctrl u_rst_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_ret_n      (rst_ret_n),
      .rst_clk_n_o    (rst_clk_n),
      .rst_ret_clk_n_o(rst_ret_clk_n),
      .frz_o          (frz)
  );

  // KEYED REQUESTS
  // A key write carries one run request or one self-check request.
  wire       run_req = free_ctl[3] && rst_clk_n;
  wire       chk_req = free_ctl[6] && !free_ctl[3] && rst_clk_n;
  wire       wr = free_ctl[12] && rst_clk_n;
  wire       rd = free_ctl[13] && !free_ctl[12] && rst_clk_n;

  // ENGINE MODELS
  // An engine is busy from the cycle after its start until its done, and
  // answers an abort within ANSWER cycles unless it is deaf, which lets it
  // hang. The arbiter is built with an abort limit of 8 cycles, so aborted
  // and hung stages both finish within the depth of the proof.
  wire [      NENG-1:0] eng_start;
  wire [    NENG*8-1:0] eng_mode;
  wire [      NENG-1:0] eng_abort;
  reg  [      NENG-1:0] busy_q = '0;
  reg  [    NENG*3-1:0] age_q = '0;
  reg  [      NENG-1:0] eng_done;
  integer               m;
  integer               n;
  integer               e;

  always @* begin
    for (m = 0; m < NENG; m = m + 1) begin
      eng_done[m] = busy_q[m] && !deaf[m] && (free_done[m] ||
          (eng_abort[m] && (age_q[m*3+:3] == ANSWER[2:0])) ||
          1'b0);
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < NENG; n = n + 1) begin
      if (!rst_clk_n) begin
        busy_q[n] <= 1'b0;
      end else begin
        busy_q[n] <= (busy_q[n] && !eng_done[n]) || eng_start[n];
      end
      if (!rst_clk_n || !busy_q[n] || !eng_abort[n] || eng_done[n]) begin
        age_q[n*3+:3] <= 3'd0;
      end else if (age_q[n*3+:3] != 3'd7) begin
        age_q[n*3+:3] <= age_q[n*3+:3] + 3'd1;
      end
    end
  end

  // UNIT
  wire [31:0] rdata;
  wire        rb_err;
  wire        post_begin;
  wire        rec_wr;
  wire [ 2:0] rec_stage;
  wire [22:0] rec_res;
  wire        fail_wr;
  wire [ 2:0] fail_stage;
  wire [22:0] fail_res;
  wire        pend_wr;
  wire [22:0] pend_res;
  wire        abort_wr;
  wire [ 2:0] abort_stage;
  wire [ 7:0] abort_code;
  wire [ 2:0] cur_stage;
  wire        post_end;
  wire        post_done_ev;
  wire        sw_done_ev;
  wire        sw_pass;
  wire        chk_done_ev;
  wire        chk_pass;
  wire        busy_ev;
  wire        post_busy;
  wire        sw_busy;
  wire        sw_port;
  wire [ 1:0] post_port;
  wire        busy_evt;
  wire        busy_cause;
  wire [ 7:0] busy_code;
  wire [ 7:0] busy_item;
  wire        wdog_evt;
  wire        wdog_cause;
  wire [ 7:0] wdog_code;
  wire [ 7:0] wdog_item;
  wire        sched_en;
  wire        rts_gnt;
  wire        rts_done;
  wire [22:0] rts_result;
  wire [23:0] clk_wdog_limit;
  wire        post_done;
  wire        post_pass;
  wire        clk_degraded;
  wire [15:0] flt_evt = {10'd0, free_ctl[10], 1'b0, free_ctl[9], 3'd0} & {16{rst_clk_n}};

  mb_seq #(
      .HAS_RTS(1),
      .WAIT_W (WAIT_W)
  ) u_seq (
      .clk             (clk),
      .rst_clk_n       (rst_clk_n),
      .frz             (frz),
      .rb_sel_i        (1'b1),
      .rb_addr_i       ({6'd0, free_word, 2'b00}),
      .rb_wdata_i      (free_wdata),
      .rb_wr_i         (wr),
      .rb_rd_i         (rd),
      .rb_rdata_o      (rdata),
      .rb_err_o        (rb_err),
      .post_en_i       (free_ctl[2]),
      .bank_ready_i    (free_ctl[11]),
      .run_req_i       (run_req),
      .run_tgt_i       (free_tgt),
      .run_mode_i      (free_mode),
      .run_stop_i      (free_ctl[5] && rst_clk_n),
      .chk_req_i       (chk_req),
      .chk_fi_i        (free_ctl[7]),
      .chk_stop_i      (free_ctl[8] && rst_clk_n),
      .req_port_i      (1'b0),
      .post_begin_o    (post_begin),
      .rec_wr_o        (rec_wr),
      .rec_stage_o     (rec_stage),
      .rec_res_o       (rec_res),
      .fail_wr_o       (fail_wr),
      .fail_stage_o    (fail_stage),
      .fail_res_o      (fail_res),
      .pend_wr_o       (pend_wr),
      .pend_res_o      (pend_res),
      .abort_wr_o      (abort_wr),
      .abort_stage_o   (abort_stage),
      .abort_code_o    (abort_code),
      .cur_stage_o     (cur_stage),
      .post_end_o      (post_end),
      .post_port_o     (post_port),
      .post_done_ev_o  (post_done_ev),
      .sw_done_ev_o    (sw_done_ev),
      .sw_pass_o       (sw_pass),
      .chk_done_ev_o   (chk_done_ev),
      .chk_pass_o      (chk_pass),
      .busy_ev_o       (busy_ev),
      .post_busy_o     (post_busy),
      .sw_busy_o       (sw_busy),
      .sw_port_o       (sw_port),
      .eng_start_o     (eng_start),
      .eng_mode_o      (eng_mode),
      .eng_abort_o     (eng_abort),
      .eng_busy_i      (busy_q),
      .eng_done_i      (eng_done),
      .eng_result_i    (free_result),
      .flt_evt_i       (flt_evt),
      .busy_evt_o      (busy_evt),
      .busy_cause_o    (busy_cause),
      .busy_code_o     (busy_code),
      .busy_item_o     (busy_item),
      .wdog_evt_o      (wdog_evt),
      .wdog_cause_o    (wdog_cause),
      .wdog_code_o     (wdog_code),
      .wdog_item_o     (wdog_item),
      .sched_en_o      (sched_en),
      .rts_req_i       (free_ctl[14] && rst_clk_n),
      .rts_eng_i       (free_ctl[15]),
      .rts_mode_i      (free_mode),
      .rts_gnt_o       (rts_gnt),
      .rts_done_o      (rts_done),
      .rts_result_o    (rts_result),
      .clk_wdog_limit_o(clk_wdog_limit),
      .post_done_o     (post_done),
      .post_pass_o     (post_pass),
      .clk_degraded_o  (clk_degraded)
  );

  // RECORD TRACKER
  // Stage due next in the current POST, IDLE_STAGE outside a POST.
  localparam [2:0] IDLE_STAGE = 3'd7;
  localparam [2:0] STG_LOGIC = 3'd3;
  localparam [2:0] STG_IMG = 3'd4;
  reg  [2:0] next_q = IDLE_STAGE;
  reg        pend_q = 1'b0;  // IMG result already sent to the pending slot
  reg        rst_clk_n_q = 1'b0;

  always @(posedge clk) begin
    rst_clk_n_q <= rst_clk_n;
    if (!rst_clk_n) begin
      next_q <= IDLE_STAGE;
      pend_q <= 1'b0;
    end else if (post_begin) begin
      next_q <= 3'd0;
      pend_q <= 1'b0;
    end else begin
      if (rec_wr && (next_q != IDLE_STAGE)) begin
        next_q <= next_q + 3'd1;
      end
      if (pend_wr) begin
        pend_q <= 1'b1;
      end
    end
  end

  // PROPERTIES
  wire checked = rst_clk_n && rst_clk_n_q;
  wire ok_in_order = !rec_wr || ((next_q <= STG_IMG) && (rec_stage == next_q));
  wire ok_img_last = !(rec_wr && (rec_stage == STG_IMG)) || (next_q == STG_IMG);
  wire ok_end_with_img = post_end == (rec_wr && (rec_stage == STG_IMG));
  wire ok_begin_idle = !post_begin || (next_q == IDLE_STAGE) || (next_q == 3'd5);
  wire ok_pend_once = !pend_wr || (!pend_q && (next_q <= STG_IMG));
  wire ok_pend_before = !(rec_wr && (rec_stage == STG_IMG)) || pend_q;

`ifdef FORMAL
  always @(posedge clk) begin
    if (checked) begin
      p_in_order : assert (ok_in_order);
      p_img_last : assert (ok_img_last);
      p_end_with_img : assert (ok_end_with_img);
      p_begin_idle : assert (ok_begin_idle);
      p_pend_once : assert (ok_pend_once);
      p_pend_before : assert (ok_pend_before);
      c_post_end : cover (post_end && post_pass);
      c_img_waits : cover (pend_wr && (next_q < STG_LOGIC));
      c_stopped : cover (post_end && pend_q && (next_q == STG_IMG) && u_seq.u_post.stop_q);
      c_wdog : cover (rec_wr && (rec_res[15:8] == 8'h03));
      c_hung : cover (rec_wr && (rec_res[15:8] == 8'h09) && (next_q == STG_LOGIC));
      c_hung_again : cover (rec_wr && (rec_res[15:8] == 8'h09) && u_seq.u_post.main_hung);
    end
  end
`else
  always @(posedge clk) begin
    if (rst_clk_n && rec_wr && (rec_res[15:8] == 8'h09)) hangs = hangs + 1;
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      rec_wr |-> (next_q <= STG_IMG) && (rec_stage == next_q));

  a_img_last :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (rec_wr && (rec_stage == STG_IMG)) |-> (next_q == STG_IMG) && pend_q);

  a_end_with_img :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      post_end == (rec_wr && (rec_stage == STG_IMG)));

  a_begin_idle :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      post_begin |-> (next_q == IDLE_STAGE) || (next_q == 3'd5));

  a_pend_once :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      pend_wr |-> !pend_q && (next_q <= STG_IMG));
`endif

endmodule
