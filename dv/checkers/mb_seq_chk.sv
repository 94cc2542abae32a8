module mb_seq_chk (
    input logic        clk,
    input logic        rst_clk_n,
    input logic [ 4:0] eng_start,
    input logic [39:0] eng_mode,
    input logic [ 4:0] eng_abort,
    input logic [ 4:0] eng_busy,
    input logic [ 4:0] eng_done,
    input logic [ 4:0] eng_hung,
    input logic [ 9:0] owner,
    input logic        post_active,
    input logic        post_begin,
    input logic        rec_wr,
    input logic [ 2:0] rec_stage,
    input logic        post_end,
    input logic        post_done,
    input logic        post_pass,
    input logic        rts_gnt,
    input logic        rts_done,
    input logic [22:0] rts_result,
    input logic        busy_evt,
    input logic        busy_cause,
    input logic        wdog_evt,
    input logic        wdog_cause
);

  `include "mb_defs.vh"

  localparam logic [2:0] IDLE_STAGE = 3'(MB_NUM_STAGES);

  // HISTORY
  // Earlier values are kept in flops here rather than read with $past, so
  // that both simulators sample them alike.
  logic [2:0] next_stage_q;
  logic       active_q;
  logic [9:0] owner_q;
  logic [4:0] done_q;
  logic       gnt_alone_q;
  logic       slice_start;

  assign slice_start =
      (eng_start[MB_ENG_LBIST] && (eng_mode[MB_ENG_LBIST*MB_MODE_W+:2] == MB_OWN_SLICE)) ||
      (eng_start[MB_ENG_MBIST] && (eng_mode[MB_ENG_MBIST*MB_MODE_W+:2] == MB_OWN_SLICE));

  always_ff @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      active_q    <= 1'b0;
      owner_q     <= '0;
      done_q      <= '0;
      gnt_alone_q <= 1'b0;
    end else begin
      active_q    <= post_active;
      owner_q     <= owner;
      done_q      <= eng_done;
      gnt_alone_q <= rts_gnt && !slice_start;
    end
  end

  // EXPECTED RECORD ORDER
  always_ff @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      next_stage_q <= IDLE_STAGE;
    end else if (post_begin) begin
      next_stage_q <= MB_STG_SUP;
    end else if (rec_wr && (next_stage_q != IDLE_STAGE)) begin
      next_stage_q <= next_stage_q + 3'd1;
    end
  end

  // RECORDS
  rec_in_order :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      rec_wr |-> (next_stage_q != IDLE_STAGE) && (rec_stage == next_stage_q))
  else $error("stage %0d recorded while stage %0d was due", rec_stage, next_stage_q);

  img_after_logic :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (rec_wr && (rec_stage == MB_STG_IMG)) |-> (next_stage_q == MB_STG_IMG))
  else $error("IMG recorded before LOGIC");

  begin_after_end :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      post_begin |-> (next_stage_q == IDLE_STAGE) && !active_q)
  else $error("POST begun while another was still recording");

  end_with_last :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      post_end |-> rec_wr && (rec_stage == MB_STG_IMG))
  else $error("POST ended without the IMG record");

  last_ends :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (rec_wr && (rec_stage == MB_STG_IMG)) |-> post_end)
  else $error("IMG recorded without ending the POST");

  pass_with_done :
  assert property (@(posedge clk) disable iff (!rst_clk_n) post_pass |-> post_done)
  else $error("post_pass without post_done");

  // FAULT SOURCES
  busy_single :
  assert property (@(posedge clk) disable iff (!rst_clk_n) busy_cause == busy_evt)
  else $error("BUSY cause differs from its event");

  wdog_with_event :
  assert property (@(posedge clk) disable iff (!rst_clk_n) wdog_evt |-> wdog_cause)
  else $error("WDOG event without its cause");

  wdog_cause_held :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      wdog_cause |-> wdog_evt || |(eng_hung & eng_busy))
  else $error("WDOG cause high with no event and no hung engine");

  // SLICE GRANT
  // A grant without a start answers a slice for a hung engine, which ends
  // in the next cycle with the hang.
  gnt_alone_ends :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      gnt_alone_q |-> rts_done && (rts_result[MB_RES_CD+:8] == MB_CODE_ENG_HUNG))
  else $error("slice grant without a start and without the hang result");

  slice_start_granted :
  assert property (@(posedge clk) disable iff (!rst_clk_n) slice_start |-> rts_gnt)
  else $error("slice start without a grant");

  // ENGINE OWNERSHIP
  for (genvar e = 0; e < MB_NUM_ENG; e++) begin : g_eng
    wire [1:0] own = owner[2*e+:2];
    wire [1:0] own_before = owner_q[2*e+:2];
    wire [1:0] mode_owner = eng_mode[e*MB_MODE_W+:2];

    start_idle :
    assert property (@(posedge clk) disable iff (!rst_clk_n) eng_start[e] |-> !eng_busy[e])
    else $error("engine %0d started while busy", e);

    start_unowned :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        eng_start[e] |-> (own_before == MB_OWN_NONE) && (own == mode_owner) && (own != MB_OWN_NONE))
    else $error("engine %0d started while owned, or by the wrong owner", e);

    single_owner :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        ((own_before != MB_OWN_NONE) && (own != MB_OWN_NONE)) |-> (own == own_before))
    else $error("engine %0d passed from one owner to another", e);

    owned_by_start :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        ((own_before == MB_OWN_NONE) && (own != MB_OWN_NONE)) |-> eng_start[e])
    else $error("engine %0d owned without a start", e);

    abort_owned :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        eng_abort[e] |-> (own != MB_OWN_NONE) || eng_hung[e])
    else $error("engine %0d aborted with no owner and not hung", e);

    release_hangs :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        ((own_before != MB_OWN_NONE) && (own == MB_OWN_NONE) && !done_q[e]) |->
        eng_hung[e] && eng_abort[e])
    else $error("engine %0d released without done and not marked hung", e);

    hung_unowned :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        (eng_hung[e] && eng_busy[e]) |-> (own == MB_OWN_NONE))
    else $error("hung engine %0d has an owner", e);

    post_reserves :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        (eng_start[e] && post_active) |-> (mode_owner == MB_OWN_POST))
    else $error("engine %0d started by another owner during POST", e);
  end

endmodule

bind mb_seq mb_seq_chk u_seq_chk (
    .clk        (clk),
    .rst_clk_n  (rst_clk_n),
    .eng_start  (eng_start_o),
    .eng_mode   (eng_mode_o),
    .eng_abort  (eng_abort_o),
    .eng_busy   (eng_busy_i),
    .eng_done   (eng_done_i),
    .eng_hung   (eng_hung),
    .owner      (owner),
    .post_active(post_active),
    .post_begin (post_begin_o),
    .rec_wr     (rec_wr_o),
    .rec_stage  (rec_stage_o),
    .post_end   (post_end_o),
    .post_done  (post_done_o),
    .post_pass  (post_pass_o),
    .rts_gnt    (rts_gnt_o),
    .rts_done   (rts_done_o),
    .rts_result (rts_result_o),
    .busy_evt   (busy_evt_o),
    .busy_cause (busy_cause_o),
    .wdog_evt   (wdog_evt_o),
    .wdog_cause (wdog_cause_o)
);
