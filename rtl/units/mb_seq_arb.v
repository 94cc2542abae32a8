// Run arbiter and engine ownership of the sequencer.
`include "mb_widths.vh"
module mb_seq_arb #(
    parameter integer HAS_RTS = 1,
    parameter integer WAIT_W  = 10  // abort limit of 2**WAIT_W cycles
) (
    input  wire                              clk,
    input  wire                              rst_clk_n,
    input  wire                              frz,
    input  wire                              post_en_i,
    input  wire                              bank_ready_i,
    input  wire                              run_req_i,
    input  wire [             `MB_TGT_W-1:0] run_tgt_i,
    input  wire [  `MB_MODE_W-`MB_OWN_W-1:0] run_mode_i,
    input  wire                              run_stop_i,
    input  wire                              chk_req_i,
    input  wire                              chk_fi_i,
    input  wire                              chk_stop_i,
    input  wire                              req_port_i,     // 0 APB, 1 JTAG
    input  wire                              sup_evt_i,
    input  wire                              post_active_i,
    input  wire [                       4:0] post_start_i,
    input  wire [                       4:0] post_abort_i,
    input  wire [                       4:0] post_hung_i,
    output wire                              post_grant_o,
    output reg  [                       1:0] post_port_o,
    output wire [                       4:0] post_done_o,
    output wire [ `MB_NUM_ENG*`MB_RES_W-1:0] post_result_o,
    output wire [ `MB_NUM_ENG*`MB_OWN_W-1:0] owner_o,
    output reg  [                       4:0] eng_start_o,
    output reg  [`MB_NUM_ENG*`MB_MODE_W-1:0] eng_mode_o,
    output reg  [                       4:0] eng_abort_o,
    input  wire [                       4:0] eng_busy_i,
    input  wire [                       4:0] eng_done_i,
    input  wire [ `MB_NUM_ENG*`MB_RES_W-1:0] eng_result_i,
    output reg                               sw_done_ev_o,
    output reg                               sw_pass_o,
    output reg                               chk_done_ev_o,
    output reg                               chk_pass_o,
    output wire                              sw_busy_o,
    output reg                               sw_port_o,
    output reg                               busy_evt_o,
    output reg                               busy_hung_o,
    output reg  [            `MB_ITEM_W-1:0] busy_item_o,
    output reg  [                       4:0] hung_o,
    output wire                              hung_evt_o,
    output reg  [            `MB_ITEM_W-1:0] hung_item_o,
    input  wire                              hung_take_i,
    output reg                               sched_en_o,
    input  wire                              rts_req_i,
    input  wire                              rts_eng_i,
    input  wire [  `MB_MODE_W-`MB_OWN_W-1:0] rts_mode_i,
    output reg                               rts_gnt_o,
    output reg                               rts_done_o,
    output reg  [             `MB_RES_W-1:0] rts_result_o
);

  // The shared table is included whole and each unit uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OWN_W = 2;
  localparam integer RES_W = MB_RES_W;
  localparam [WAIT_W-1:0] WAIT_LAST = {WAIT_W{1'b1}};
  localparam [7:0] CHK_ITEM = 8'h0F;

  function [RES_W-1:0] hang_res;
    input [2:0] engine;
    begin
      hang_res = {MB_ST_FAIL, MB_UNIT_SEQ, MB_CODE_ENG_HUNG, 5'd0, engine};
    end
  endfunction

  // ENGINE OWNERS
  reg     [ MB_NUM_ENG*OWN_W-1:0] owner_q;
  reg     [ MB_NUM_ENG*OWN_W-1:0] owner_d;
  reg     [       MB_NUM_ENG-1:0] abort_q;
  reg     [       MB_NUM_ENG-1:0] abort_d;
  reg     [MB_NUM_ENG*WAIT_W-1:0] wait_q;
  reg     [MB_NUM_ENG*WAIT_W-1:0] wait_d;
  reg                             chk_run_q;
  reg                             chk_run_d;
  reg                             strap_seen_q;
  reg                             slice_armed_q;
  reg                             slice_armed_d;
  reg                             sched_en_d;
  reg     [       MB_NUM_ENG-1:0] hung_d;
  reg     [       MB_NUM_ENG-1:0] report_q;
  reg     [       MB_NUM_ENG-1:0] report_d;
  reg     [       MB_NUM_ENG-1:0] report_set;
  reg     [       MB_NUM_ENG-1:0] report_first;
  reg                             slice_hung_q;
  reg     [                  2:0] hung_eng_q;

  reg     [       MB_NUM_ENG-1:0] free;
  reg     [       MB_NUM_ENG-1:0] own_post;
  reg     [       MB_NUM_ENG-1:0] own_sw;
  reg     [       MB_NUM_ENG-1:0] own_slice;
  reg     [       MB_NUM_ENG-1:0] expire;
  reg     [       MB_NUM_ENG-1:0] avail;
  reg     [       MB_NUM_ENG-1:0] held;
  reg     [       MB_NUM_ENG-1:0] done_eff;
  reg     [ MB_NUM_ENG*RES_W-1:0] result_eff;
  integer                         e;

  always @* begin
    for (e = 0; e < MB_NUM_ENG; e = e + 1) begin
      free[e]      = owner_q[e*OWN_W+:OWN_W] == MB_OWN_NONE;
      own_post[e]  = owner_q[e*OWN_W+:OWN_W] == MB_OWN_POST;
      own_sw[e]    = owner_q[e*OWN_W+:OWN_W] == MB_OWN_SW;
      own_slice[e] = owner_q[e*OWN_W+:OWN_W] == MB_OWN_SLICE;
      expire[e]    = abort_q[e] && (wait_q[e*WAIT_W+:WAIT_W] == WAIT_LAST) && !eng_done_i[e];
      done_eff[e]  = !free[e] && (eng_done_i[e] || expire[e]);
      avail[e]     = free[e] && !eng_busy_i[e];
      held[e]      = hung_o[e] && eng_busy_i[e];
      if (eng_done_i[e]) begin
        result_eff[e*RES_W+:RES_W] = eng_result_i[e*RES_W+:RES_W];
      end else begin
        result_eff[e*RES_W+:RES_W] = hang_res(e[2:0]);
      end
    end
  end

  assign owner_o       = owner_q;
  assign post_done_o   = done_eff & own_post;
  assign post_result_o = result_eff;
  assign sw_busy_o     = |own_sw;

  // REQUEST DECODE
  wire tgt_post = run_tgt_i == MB_TGT_POST;
  wire tgt_lbist = run_tgt_i == MB_TGT_LBIST;
  wire tgt_mbist = run_tgt_i == MB_TGT_MBIST;
  wire tgt_img = run_tgt_i == MB_TGT_IMG;
  wire tgt_sched = run_tgt_i == MB_TGT_SCHED;
  wire tgt_repload = run_tgt_i == MB_TGT_REPLOAD;

  // OWNER PORT
  // While a software run or self-check is active, a keyed request from the
  // other port is refused here, whatever its target, and is not decoded
  // further.
  wire key_req = (run_req_i || chk_req_i) && !frz;
  wire port_refuse = key_req && (|own_sw) && (req_port_i != sw_port_o);

  wire strap_take = !strap_seen_q && bank_ready_i && !frz;
  wire post_key = run_req_i && tgt_post && !frz && !port_refuse;
  wire sched_key = run_req_i && tgt_sched && !frz && !port_refuse && (HAS_RTS != 0);
  wire sw_run = run_req_i && (tgt_lbist || tgt_mbist || tgt_img || tgt_repload);
  wire sw_req = (sw_run || chk_req_i) && !frz && !port_refuse;
  wire sw_chk = !sw_run;

  reg [2:0] sw_eng;
  always @* begin
    if (sw_run && (tgt_mbist || tgt_repload)) begin
      sw_eng = MB_ENG_MBIST[2:0];
    end else if (sw_run && tgt_img) begin
      sw_eng = MB_ENG_CRC[2:0];
    end else begin
      sw_eng = MB_ENG_LBIST[2:0];
    end
  end

  wire [2:0] slice_eng = rts_eng_i ? MB_ENG_MBIST[2:0] : MB_ENG_LBIST[2:0];

  // GRANTS
  // An engine is started only when it has no owner and its busy is low.
  // A hung engine has lost its owner but stays busy, and every request for
  // it is answered with the hang until its busy falls.
  wire [7:0] avail_ext = {3'b000, avail};
  wire [7:0] held_ext = {3'b000, held};
  wire [MB_NUM_ENG-1:0] post_take = post_start_i & avail;

  wire post_ok = strap_seen_q && !post_active_i && (&free) && !sched_en_o;
  wire post_grant = (strap_take && post_en_i) || (post_key && post_ok);
  wire post_refuse = post_key && !post_ok;

  wire sw_ok = strap_seen_q && !post_active_i && avail_ext[sw_eng] &&
      ((sw_eng == MB_ENG_CRC[2:0]) || !sched_en_o);
  wire sw_grant = sw_req && sw_ok;
  wire sw_refuse = sw_req && !sw_ok;
  wire sw_held = sw_req && held_ext[sw_eng];

  wire slice_ask = rts_req_i && sched_en_o && slice_armed_q && strap_seen_q &&
      !post_active_i && !post_grant && !frz;
  wire slice_grant = slice_ask && avail_ext[slice_eng];
  wire slice_held = slice_ask && held_ext[slice_eng] && !(|own_slice);

  assign post_grant_o = post_grant;

  // Mode bit [3] of the memory engine is the repair load, set by its target alone.
  wire [5:0] sw_run_mode = (tgt_mbist || tgt_repload) ?
      {run_mode_i[5:2], tgt_repload, run_mode_i[0]} : run_mode_i;
  wire [MB_MODE_W-1:0] sw_mode = sw_chk ?
      {1'b0, 1'b1, chk_fi_i, 3'b000, MB_OWN_SW} : {sw_run_mode, MB_OWN_SW};
  wire [MB_MODE_W-1:0] slice_mode = {rts_mode_i, MB_OWN_SLICE};
  wire [MB_MODE_W-1:0] post_mode = {6'd0, MB_OWN_POST};

  // OWNERSHIP AND ABORT
  reg [MB_NUM_ENG-1:0] start_d;
  reg [MB_NUM_ENG-1:0] abort_set;
  always @* begin
    owner_d = owner_q;
    abort_d = abort_q;
    wait_d  = wait_q;
    start_d = {MB_NUM_ENG{1'b0}};
    for (e = 0; e < MB_NUM_ENG; e = e + 1) begin
      abort_set[e] = (own_post[e] && post_abort_i[e]) ||
          (own_sw[e] && (run_stop_i || (chk_stop_i && chk_run_q && (e == MB_ENG_LBIST)))) ||
          (own_slice[e] && (!rts_req_i || !sched_en_o));

      if (abort_q[e]) begin
        wait_d[e*WAIT_W+:WAIT_W] = wait_q[e*WAIT_W+:WAIT_W] + 1'b1;
      end else begin
        wait_d[e*WAIT_W+:WAIT_W] = {WAIT_W{1'b0}};
      end

      if (done_eff[e]) begin
        owner_d[e*OWN_W+:OWN_W] = MB_OWN_NONE;
        abort_d[e] = 1'b0;
        wait_d[e*WAIT_W+:WAIT_W] = {WAIT_W{1'b0}};
      end else if (abort_set[e]) begin
        abort_d[e] = 1'b1;
      end

      // A hung engine keeps its abort until busy falls, so an engine that
      // is only late still stops at its next abort point.
      hung_d[e] = expire[e] || held[e];

      if (post_take[e]) begin
        owner_d[e*OWN_W+:OWN_W] = MB_OWN_POST;
        start_d[e] = 1'b1;
      end
      if (sw_grant && (sw_eng == e[2:0])) begin
        owner_d[e*OWN_W+:OWN_W] = MB_OWN_SW;
        start_d[e] = 1'b1;
      end
      if (slice_grant && (slice_eng == e[2:0])) begin
        owner_d[e*OWN_W+:OWN_W] = MB_OWN_SLICE;
        start_d[e] = 1'b1;
      end
    end
  end

  always @* begin
    chk_run_d = chk_run_q;
    if (done_eff[MB_ENG_LBIST]) begin
      chk_run_d = 1'b0;
    end
    if (sw_grant && (sw_eng == MB_ENG_LBIST[2:0])) begin
      chk_run_d = sw_chk;
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      owner_q   <= {MB_NUM_ENG * OWN_W{1'b0}};
      abort_q   <= {MB_NUM_ENG{1'b0}};
      wait_q    <= {MB_NUM_ENG * WAIT_W{1'b0}};
      hung_o    <= {MB_NUM_ENG{1'b0}};
      chk_run_q <= 1'b0;
    end else begin
      owner_q   <= owner_d;
      abort_q   <= abort_d;
      wait_q    <= wait_d;
      hung_o    <= hung_d;
      chk_run_q <= chk_run_d;
    end
  end

  // HANG REPORTS
  // One report per engine waits until the watchdog source is free. The
  // lowest engine goes first.
  always @* begin
    for (e = 0; e < MB_NUM_ENG; e = e + 1) begin
      report_set[e] = expire[e] || (post_hung_i[e] && held[e]) ||
          (sw_held && (sw_eng == e[2:0])) || (slice_held && (slice_eng == e[2:0]));
    end

    report_first = report_q & (~report_q + 1'b1);
    hung_item_o  = 8'd0;
    for (e = MB_NUM_ENG - 1; e >= 0; e = e - 1) begin
      if (report_q[e]) begin
        hung_item_o = e[7:0];
      end
    end

    report_d = report_q | report_set;
    if (hung_take_i) begin
      report_d = (report_q & ~report_first) | report_set;
    end
  end

  assign hung_evt_o = |report_q;

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      report_q <= {MB_NUM_ENG{1'b0}};
    end else begin
      report_q <= report_d;
    end
  end

  // ENGINE OUTPUTS
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      eng_start_o <= {MB_NUM_ENG{1'b0}};
      eng_abort_o <= {MB_NUM_ENG{1'b0}};
    end else begin
      eng_start_o <= start_d;
      eng_abort_o <= abort_d | hung_d;
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      eng_mode_o <= {MB_NUM_ENG * MB_MODE_W{1'b0}};
    end else begin
      for (e = 0; e < MB_NUM_ENG; e = e + 1) begin
        if (post_take[e]) begin
          eng_mode_o[e*MB_MODE_W+:MB_MODE_W] <= post_mode;
        end else if (sw_grant && (sw_eng == e[2:0])) begin
          eng_mode_o[e*MB_MODE_W+:MB_MODE_W] <= sw_mode;
        end else if (slice_grant && (slice_eng == e[2:0])) begin
          eng_mode_o[e*MB_MODE_W+:MB_MODE_W] <= slice_mode;
        end
      end
    end
  end

  // STRAP, SCHEDULER AND SLICE RE-ARM
  always @* begin
    sched_en_d = sched_en_o;
    if (sched_key) begin
      sched_en_d = 1'b1;
    end
    if (run_stop_i || sup_evt_i) begin
      sched_en_d = 1'b0;
    end

    slice_armed_d = slice_armed_q;
    if (!rts_req_i) begin
      slice_armed_d = 1'b1;
    end
    if (slice_grant || slice_held) begin
      slice_armed_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      strap_seen_q  <= 1'b0;
      sched_en_o    <= 1'b0;
      slice_armed_q <= 1'b1;
    end else begin
      strap_seen_q  <= strap_seen_q || strap_take;
      sched_en_o    <= sched_en_d;
      slice_armed_q <= slice_armed_d;
    end
  end

  // PORTS OF THE LATEST RUNS
  // The POST port is loaded with the grant and read by the bank with the
  // begin pulse one cycle later.
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      sw_port_o   <= 1'b0;
      post_port_o <= 2'd0;
    end else begin
      if (sw_grant) begin
        sw_port_o <= req_port_i;
      end
      if (strap_take && post_en_i) begin
        post_port_o <= 2'd0;
      end else if (post_grant) begin
        post_port_o <= req_port_i ? 2'd2 : 2'd1;
      end
    end
  end

  // RUN DONE EVENTS
  wire [MB_NUM_ENG-1:0] sw_done = done_eff & own_sw;
  wire chk_done = sw_done[MB_ENG_LBIST] && chk_run_q;
  wire [MB_NUM_ENG-1:0] slice_done = done_eff & own_slice;

  reg [MB_NUM_ENG-1:0] run_done;
  always @* begin
    run_done = sw_done;
    run_done[MB_ENG_LBIST] = sw_done[MB_ENG_LBIST] && !chk_run_q;
  end

  reg [MB_NUM_ENG-1:0] pass;
  always @* begin
    for (e = 0; e < MB_NUM_ENG; e = e + 1) begin
      pass[e] = result_eff[e*RES_W+MB_RES_ST+:3] == MB_ST_PASS;
    end
  end

  wire [RES_W-1:0] slice_result = slice_done[MB_ENG_LBIST] ?
      result_eff[MB_ENG_LBIST*RES_W+:RES_W] : result_eff[MB_ENG_MBIST*RES_W+:RES_W];

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      sw_done_ev_o  <= 1'b0;
      sw_pass_o     <= 1'b0;
      chk_done_ev_o <= 1'b0;
      chk_pass_o    <= 1'b0;
      rts_gnt_o     <= 1'b0;
      rts_done_o    <= 1'b0;
      rts_result_o  <= {RES_W{1'b0}};
      slice_hung_q  <= 1'b0;
      hung_eng_q    <= 3'd0;
    end else begin
      sw_done_ev_o  <= |run_done;
      sw_pass_o     <= &(pass | ~run_done);
      chk_done_ev_o <= chk_done;
      chk_pass_o    <= pass[MB_ENG_LBIST];
      rts_gnt_o     <= slice_grant || slice_held;
      rts_done_o    <= (|slice_done) || slice_hung_q;
      slice_hung_q  <= slice_held;
      if (slice_held) begin
        hung_eng_q <= slice_eng;
      end
      // A slice for a hung engine is granted without a start and ends in
      // the next cycle, so the scheduler moves on to its next item.
      if (|slice_done) begin
        rts_result_o <= slice_result;
      end else if (slice_hung_q) begin
        rts_result_o <= hang_res(hung_eng_q);
      end
    end
  end

  // BUSY SOURCE
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      busy_evt_o  <= 1'b0;
      busy_hung_o <= 1'b0;
      busy_item_o <= 8'd0;
    end else begin
      busy_evt_o  <= post_refuse || sw_refuse || port_refuse;
      busy_hung_o <= sw_held;
      if (post_refuse || sw_refuse || port_refuse) begin
        busy_item_o <= ((sw_refuse && sw_chk) || (port_refuse && chk_req_i)) ?
            CHK_ITEM : {4'd0, run_tgt_i};
      end
    end
  end

endmodule
