// Proof wrapper of engine ownership, slices and answers in the run arbiter.
module mb_fv_seq_arb;

  localparam integer NENG = 5;
  localparam integer RES_W = 23;
  localparam integer AGE_W = 10;
  localparam [AGE_W-1:0] ANSWER = 10'd1023;  // last abort cycle in which an engine answers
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
  (* anyseq *) wire [           3:0] free_tgt;
  (* anyseq *) wire [           5:0] free_mode;
  (* anyseq *) wire [          15:0] free_ctl;
  (* anyseq *) wire [      NENG-1:0] free_done;
  (* anyseq *) wire [NENG*RES_W-1:0] free_result;
  (* anyseq *) wire [    2*NENG:0] free_walk;
  (* anyseq *) wire [      NENG-1:0] free_hung;
  wire [NENG-1:0] deaf = '0;
`else
  reg                   clk = 1'b0;
  reg  [           3:0] free_tgt = '0;
  reg  [           5:0] free_mode = '0;
  reg  [          15:0] free_ctl = '0;
  reg  [      NENG-1:0] free_done = '0;
  reg  [NENG*RES_W-1:0] free_result = '0;
  reg  [    2*NENG:0]   free_walk = '0;
  reg  [      NENG-1:0] free_hung = '0;
  reg  [      NENG-1:0] deaf = '0;  // engine ignores its abort and never ends
  integer               cycle = 0;
  integer               hangs = 0;
  always #5 clk = !clk;
  always @(negedge clk) begin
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
    free_ctl[13] = ($urandom % 16) == 0;  // key from JTAG
    for (int e = 0; e < NENG; e++) free_done[e] = ($urandom % 12) == 0;
    for (int w = 0; w < 2 * NENG; w++) free_walk[w] = ($urandom % 10) == 0;
    for (int w = 0; w < NENG; w++) free_hung[w] = ($urandom % 4) == 0;
    for (int w = 0; w < NENG; w++) begin
      if (deaf[w]) deaf[w] = ($urandom % 3000) != 0;
      else deaf[w] = ($urandom % 6000) == 0;
    end
    free_walk[2*NENG] = ($urandom % 200) == 0;
    for (int w = 0; w < NENG; w++) free_result[w*RES_W+:RES_W] = {$urandom % 6, 20'($urandom)};
    cycle = cycle + 1;
    if (cycle == 200000) begin
      // The hang properties hold vacuously unless engines did hang.
      if (hangs == 0) $error("no engine hung in the run");
      else $display("%0d hangs\nTEST PASSED", hangs);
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
  wire       req_port = free_ctl[13];

  // ENGINE MODELS
  // An engine is busy from the cycle after its start until its done, and
  // answers an abort within 1,024 cycles as its contract requires. The
  // simulation also makes engines deaf for a few thousand cycles, so they
  // hang, and the release proof lets them hang for ever.
  wire [      NENG-1:0] eng_start;
  wire [    NENG*8-1:0] eng_mode;
  wire [      NENG-1:0] eng_abort;
  reg  [      NENG-1:0] busy_q = '0;
  reg  [NENG*AGE_W-1:0] age_q = '0;
  reg  [      NENG-1:0] eng_done;
  integer               m;
  integer               n;
  integer               e;

  always @* begin
    for (m = 0; m < NENG; m = m + 1) begin
      eng_done[m] = busy_q[m] && !deaf[m] && (free_done[m] ||
`ifndef FV_NO_ANSWER
          (eng_abort[m] && (age_q[m*AGE_W+:AGE_W] == ANSWER)) ||
`endif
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
        age_q[n*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
      end else if (age_q[n*AGE_W+:AGE_W] != ANSWER) begin
        age_q[n*AGE_W+:AGE_W] <= age_q[n*AGE_W+:AGE_W] + 1'b1;
      end
    end
  end

  // POST WALK ABSTRACTION
  // The stage walk is replaced by a free one that keeps to its own rules.
  // It starts only unowned engines while its POST is active and not
  // frozen, aborts only its own engines, may record a stage of a hung
  // engine and may end at any time. The arbiter itself must keep a start
  // off a busy engine.
  wire [       9:0] owner;
  wire              post_grant;
  wire [  NENG-1:0] hung;
  reg               post_active_q = 1'b0;
  reg  [  NENG-1:0] post_start;
  reg  [  NENG-1:0] post_abort;
  reg  [  NENG-1:0] post_hung;
  integer           k;

  always @* begin
    for (k = 0; k < NENG; k = k + 1) begin
      post_start[k] = free_walk[k] && post_active_q && !frz && (owner[2*k+:2] == OWN_NONE);
      post_abort[k] = free_walk[NENG+k] && (owner[2*k+:2] == OWN_POST);
      post_hung[k]  = free_hung[k] && post_active_q && hung[k] && busy_q[k];
    end
  end

  always @(posedge clk) begin
    if (!rst_clk_n) begin
      post_active_q <= 1'b0;
    end else if (post_grant) begin
      post_active_q <= 1'b1;
    end else if (free_walk[2*NENG]) begin
      post_active_q <= 1'b0;
    end
  end

  // UNIT
  reg         post_grant_q = 1'b0;
  wire        post_begin = post_grant_q;
  wire [NENG-1:0] post_done;
  wire [NENG*RES_W-1:0] post_result;
  wire        sw_done_ev;
  wire        sw_pass;
  wire        chk_done_ev;
  wire        chk_pass;
  wire        sw_busy;
  wire        sw_port;
  wire [ 1:0] post_port;
  wire        busy_evt;
  wire        busy_hung;
  wire [ 7:0] busy_item;
  wire        hung_evt;
  wire [ 7:0] hung_item;
  wire        hung_take = hung_evt && free_ctl[4];
  wire        sched_en;
  wire        rts_gnt;
  wire        rts_done;
  wire [22:0] rts_result;

  always @(posedge clk) post_grant_q <= post_grant && rst_clk_n;

  mb_seq_arb #(
      .HAS_RTS(1)
  ) u_arb (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .frz          (frz),
      .post_en_i    (free_ctl[2]),
      .bank_ready_i (free_ctl[11]),
      .run_req_i    (run_req),
      .run_tgt_i    (free_tgt),
      .run_mode_i   (free_mode),
      .run_stop_i   (free_ctl[5] && rst_clk_n),
      .chk_req_i    (chk_req),
      .chk_fi_i     (free_ctl[7]),
      .chk_stop_i   (free_ctl[8] && rst_clk_n),
      .req_port_i   (req_port),
      .sup_evt_i    (free_ctl[9] && rst_clk_n),
      .post_active_i(post_active_q),
      .post_start_i (post_start),
      .post_abort_i (post_abort),
      .post_hung_i  (post_hung),
      .post_grant_o (post_grant),
      .post_port_o  (post_port),
      .post_done_o  (post_done),
      .post_result_o(post_result),
      .owner_o      (owner),
      .eng_start_o  (eng_start),
      .eng_mode_o   (eng_mode),
      .eng_abort_o  (eng_abort),
      .eng_busy_i   (busy_q),
      .eng_done_i   (eng_done),
      .eng_result_i (free_result),
      .sw_done_ev_o (sw_done_ev),
      .sw_pass_o    (sw_pass),
      .chk_done_ev_o(chk_done_ev),
      .chk_pass_o   (chk_pass),
      .sw_busy_o    (sw_busy),
      .sw_port_o    (sw_port),
      .busy_evt_o   (busy_evt),
      .busy_hung_o  (busy_hung),
      .busy_item_o  (busy_item),
      .hung_o       (hung),
      .hung_evt_o   (hung_evt),
      .hung_item_o  (hung_item),
      .hung_take_i  (hung_take),
      .sched_en_o   (sched_en),
      .rts_req_i    (free_ctl[14] && rst_clk_n),
      .rts_eng_i    (free_ctl[15]),
      .rts_mode_i   (free_mode),
      .rts_gnt_o    (rts_gnt),
      .rts_done_o   (rts_done),
      .rts_result_o (rts_result)
  );

  // HISTORY
  wire       post_active = post_active_q;
  reg  [9:0] owner_q = '0;
  reg        post_active_before_q = 1'b0;
  reg        rst_clk_n_q = 1'b0;
  reg        sw_ask_q = 1'b0;
  reg        sw_held_q = 1'b0;
  reg  [2:0] sw_eng_q = 3'd0;
  reg        post_ask_q = 1'b0;
  reg        clash_q = 1'b0;
  reg        sched_en_q = 1'b0;
  reg  [NENG-1:0] done_q = '0;
  reg        gnt_alone_q = 1'b0;

  wire       tgt_sw = (free_tgt == 4'd1) || (free_tgt == 4'd2) || (free_tgt == 4'd3);
  wire [2:0] sw_eng = (run_req && (free_tgt == 4'd2)) ? ENG_MBIST[2:0] :
      (run_req && (free_tgt == 4'd3)) ? ENG_CRC[2:0] : ENG_LBIST[2:0];
  wire [NENG-1:0] held = hung & busy_q;
  wire [7:0] held_ext = {3'b000, held};
  wire       sw_ask = ((run_req && tgt_sw) || chk_req) && !frz;

  // A keyed request from the port that does not own the active software runs.
  reg        sw_owned;
  always @* begin
    sw_owned = 1'b0;
    for (e = 0; e < NENG; e = e + 1) begin
      sw_owned = sw_owned || (owner[2*e+:2] == OWN_SW);
    end
  end
  wire       clash = (run_req || chk_req) && !frz && sw_owned && (req_port != sw_port);

  // Consecutive cycles in which an owner keeps an engine's abort high.
  reg [11*NENG-1:0] abort_run_q = '0;
  reg [NENG-1:0] owned_abort;

  always @* begin
    for (e = 0; e < NENG; e = e + 1) begin
      owned_abort[e] = eng_abort[e] && (owner[2*e+:2] != OWN_NONE);
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < NENG; n = n + 1) begin
      if (!rst_clk_n || !owned_abort[n]) begin
        abort_run_q[11*n+:11] <= 11'd0;
      end else if (abort_run_q[11*n+:11] != 11'h7FF) begin
        abort_run_q[11*n+:11] <= abort_run_q[11*n+:11] + 11'd1;
      end
    end
  end

  always @(posedge clk) begin
    owner_q       <= owner;
    post_active_before_q <= post_active;
    rst_clk_n_q   <= rst_clk_n;
    sw_ask_q      <= sw_ask;
    sw_held_q     <= sw_ask && held_ext[sw_eng] && !clash;
    clash_q       <= clash;
    sched_en_q    <= sched_en;
    sw_eng_q      <= sw_eng;
    post_ask_q    <= run_req && (free_tgt == 4'd0) && !frz;
    done_q        <= eng_done;
  end

`ifndef FORMAL
  // Hangs seen by the simulation
  reg [NENG-1:0] hung_seen_q = '0;
  always @(posedge clk) begin
    hung_seen_q <= hung;
    if (|(hung & ~hung_seen_q)) hangs = hangs + 1;
  end
`endif

  // PROPERTIES
  reg        ok_single_owner;
  reg        ok_start_unowned;
  reg        ok_start_idle;
  reg        ok_post_exclusive;
  reg        ok_hung_report;
  reg [NENG-1:0] slice_start;
  reg        ok_slice_free;
  wire       checked = rst_clk_n && rst_clk_n_q;

  always @* begin
    ok_single_owner   = 1'b1;
    ok_start_unowned  = 1'b1;
    ok_start_idle     = 1'b1;
    ok_post_exclusive = 1'b1;
    ok_hung_report    = 1'b1;
    ok_slice_free     = 1'b1;
    for (e = 0; e < NENG; e = e + 1) begin
      if ((owner_q[2*e+:2] != OWN_NONE) && (owner[2*e+:2] != OWN_NONE) &&
          (owner[2*e+:2] != owner_q[2*e+:2])) begin
        ok_single_owner = 1'b0;
      end
      if (eng_start[e] && ((owner_q[2*e+:2] != OWN_NONE) || (owner[2*e+:2] == OWN_NONE) ||
                           (owner[2*e+:2] != eng_mode[8*e+:2]))) begin
        ok_start_unowned = 1'b0;
      end
      if (eng_start[e] && busy_q[e]) begin
        ok_start_idle = 1'b0;
      end
      if (post_active && (owner[2*e+:2] != OWN_NONE) && (owner[2*e+:2] != OWN_POST)) begin
        ok_post_exclusive = 1'b0;
      end
      // An owner released without a done leaves a hung engine whose abort
      // stays high and whose report waits.
      if ((owner_q[2*e+:2] != OWN_NONE) && (owner[2*e+:2] == OWN_NONE) && !done_q[e] &&
          !(hung[e] && eng_abort[e] && u_arb.report_q[e])) begin
        ok_hung_report = 1'b0;
      end
      slice_start[e] = eng_start[e] && (eng_mode[8*e+:2] == OWN_SLICE);
      if (slice_start[e] && ((owner_q[2*e+:2] != OWN_NONE) || post_active_before_q)) begin
        ok_slice_free = 1'b0;
      end
    end
  end

  // Helpers that make the idle-start and release properties inductive.
  // The abort wait of the arbiter, the engine model's answer age and the
  // run of abort cycles count together, and an owned engine is busy from
  // the cycle after its start.
  reg ok_wait;
  always @* begin
    ok_wait = 1'b1;
    for (e = 0; e < NENG; e = e + 1) begin
      if (busy_q[e] && eng_abort[e] && (u_arb.wait_q[10*e+:10] != age_q[AGE_W*e+:AGE_W])) begin
        ok_wait = 1'b0;
      end
      if (busy_q[e] && (owner[2*e+:2] == OWN_NONE)) begin
        ok_wait = 1'b0;
      end
      if (hung[e] || u_arb.report_q[e]) begin
        ok_wait = 1'b0;
      end
    end
  end

  reg ok_release;
  reg ok_abort_run;
  always @* begin
    ok_release   = 1'b1;
    ok_abort_run = 1'b1;
    for (e = 0; e < NENG; e = e + 1) begin
      if (abort_run_q[11*e+:11] > 11'd1024) begin
        ok_release = 1'b0;
      end
      if (u_arb.abort_q[e] && (abort_run_q[11*e+:11] != {1'b0, u_arb.wait_q[10*e+:10]})) begin
        ok_abort_run = 1'b0;
      end
      if ((eng_abort[e] != (u_arb.abort_q[e] || hung[e])) ||
          (!u_arb.abort_q[e] && (u_arb.wait_q[10*e+:10] != 10'd0)) ||
          (u_arb.abort_q[e] && (owner[2*e+:2] == OWN_NONE)) ||
          (hung[e] && (owner[2*e+:2] != OWN_NONE)) ||
          ((owner[2*e+:2] != OWN_NONE) && !busy_q[e] && !eng_start[e])) begin
        ok_abort_run = 1'b0;
      end
    end
  end

  wire ok_slice_grant = (rts_gnt == ((|slice_start) || u_arb.slice_hung_q)) &&
      !(slice_start[ENG_LBIST] && slice_start[ENG_MBIST]);
  wire ok_slice_hung = !gnt_alone_q || (rts_done && (rts_result[15:8] == 8'h09));
  wire sw_started = (sw_eng_q == ENG_MBIST[2:0]) ?
      (eng_start[ENG_MBIST] && (eng_mode[8*ENG_MBIST+:2] == OWN_SW)) :
      (sw_eng_q == ENG_CRC[2:0]) ? (eng_start[ENG_CRC] && (eng_mode[8*ENG_CRC+:2] == OWN_SW)) :
      (eng_start[ENG_LBIST] && (eng_mode[8*ENG_LBIST+:2] == OWN_SW));
  wire ok_sw_answer = !sw_ask_q || (sw_started != busy_evt);
  wire ok_sw_hung = !sw_held_q || (busy_evt && busy_hung);
  wire ok_post_answer = !post_ask_q || post_begin || busy_evt;
  wire ok_port = !clash_q ||
      (busy_evt && !busy_hung && !sw_started && !post_begin && !(sched_en && !sched_en_q));

  always @(posedge clk) gnt_alone_q <= rts_gnt && !(|slice_start) && rst_clk_n;

`ifdef FORMAL
  always @(posedge clk) begin
    if (checked) begin
      p_single_owner : assert (ok_single_owner);
      p_start_unowned : assert (ok_start_unowned);
      p_start_idle : assert (ok_start_idle);
      p_post_exclusive : assert (ok_post_exclusive);
      p_slice_free : assert (ok_slice_free);
      p_slice_grant : assert (ok_slice_grant);
      p_slice_hung : assert (ok_slice_hung);
      p_sw_answer : assert (ok_sw_answer);
      p_sw_hung : assert (ok_sw_hung);
      p_post_answer : assert (ok_post_answer);
      p_port : assert (ok_port);
      p_release : assert (ok_release);
      p_hung_report : assert (ok_hung_report);
      h_abort_run : assert (ok_abort_run);
`ifndef FV_NO_ANSWER
      h_wait : assert (ok_wait);
`endif
    end
  end
`else
  for (genvar g = 0; g < NENG; g++) begin : g_eng
    a_single_owner :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        (($past(owner[2*g+:2]) != OWN_NONE) && (owner[2*g+:2] != OWN_NONE))
        |-> owner[2*g+:2] == $past(owner[2*g+:2]));

    a_start_unowned :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        eng_start[g] |-> ($past(owner[2*g+:2]) == OWN_NONE) && (owner[2*g+:2] == eng_mode[8*g+:2]));

    a_start_idle :
    assert property (@(posedge clk) disable iff (!rst_clk_n) eng_start[g] |-> !busy_q[g]);

    a_post_exclusive :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        post_active |-> (owner[2*g+:2] == OWN_NONE) || (owner[2*g+:2] == OWN_POST));

    a_release :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        $rose(owned_abort[g]) |-> ##[1:1024] !owned_abort[g]);

    a_hung_report :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        (($past(owner[2*g+:2]) != OWN_NONE) && (owner[2*g+:2] == OWN_NONE) && !$past(eng_done[g]))
        |-> hung[g] && eng_abort[g] && u_arb.report_q[g]);

    a_slice_free :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        slice_start[g] |-> ($past(owner[2*g+:2]) == OWN_NONE) && !$past(post_active));
  end

  a_slice_grant :
  assert property (@(posedge clk) disable iff (!rst_clk_n) (|slice_start) |-> rts_gnt);

  a_slice_hung :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (rts_gnt && !(|slice_start)) |=> !rst_clk_n || (rts_done && (rts_result[15:8] == 8'h09)));

  a_sw_answer :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      sw_ask |=> !rst_clk_n || (sw_started != busy_evt));

  a_sw_hung :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (sw_ask && held_ext[sw_eng] && !clash) |=> !rst_clk_n || (busy_evt && busy_hung));

  a_port :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      clash |=> !rst_clk_n ||
      (busy_evt && !busy_hung && !sw_started && !post_begin && !$rose(sched_en)));

  a_post_answer :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (run_req && (free_tgt == 4'd0) && !frz) |=> !rst_clk_n || post_begin || busy_evt);
`endif

endmodule
