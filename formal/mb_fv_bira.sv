// Proof wrapper showing that every live sub-analyzer of the redundancy analyzer covers the fails it has seen.
module mb_fv_bira;

  localparam integer AW = 4;
  localparam integer DW = 4;
  localparam integer CW = 1;
  localparam integer ROW_W = AW - CW;
  localparam integer NSUB = 6;
  localparam [1:0] REP_NONE = 2'd0;
  localparam [1:0] REP_REPAIRED = 2'd1;
  localparam [1:0] REP_UNREP = 2'd2;

  // FREE INPUTS
  // The watched fail, an address and one of its bits, is chosen freely in the first
  // cycle and then held, so one proof covers every fail.
`ifdef FORMAL
  wire clk;
  (* anyseq *) wire [AW-1:0] free_watch_addr;
  (* anyseq *) wire [1:0] free_watch_bit;
  (* anyseq *) wire [AW-1:0] free_addr;
  (* anyseq *) wire [DW-1:0] free_bits;
  (* anyseq *) wire [3:0] free_avail;
  (* anyseq *) wire [4:0] free_ctl;
`else
  reg              clk = 1'b0;
  reg     [AW-1:0] free_watch_addr = '0;
  reg     [   1:0] free_watch_bit = '0;
  reg     [AW-1:0] free_addr = '0;
  reg     [DW-1:0] free_bits = '0;
  reg     [   3:0] free_avail = '0;
  reg     [   4:0] free_ctl = '0;
  integer          cycle = 0;
  integer          watched_results = 0;  // repaired results of memories with the watched fail
  integer          unrep_results = 0;
  always #5 clk = !clk;
  initial begin
    free_watch_addr = $urandom;
    free_watch_bit  = $urandom;
  end
  always @(negedge clk) begin
    free_addr = ($urandom % 4 == 0) ? free_watch_addr : $urandom;
    free_bits = ($urandom % 4 == 0) ? $urandom : (4'd1 << ($urandom % 4));
    if ($urandom % 40 == 0) free_avail = ($urandom % 2) ? 4'hF : $urandom;
    free_ctl[0] = ($urandom % 5000) != 0;  // reset
    free_ctl[1] = ($urandom % 300) == 0;  // clear
    free_ctl[2] = ($urandom % 20) != 0;  // analysis on
    free_ctl[3] = ($urandom % 6) == 0;  // fail
    free_ctl[4] = ($urandom % 25) == 0;  // end
    cycle = cycle + 1;
    if (cycle == 200000) begin
      if (watched_results == 0 || unrep_results == 0) begin
        $error("%0d watched and %0d unrepairable results", watched_results, unrep_results);
      end else begin
        $display("%0d watched and %0d unrepairable results\nTEST PASSED", watched_results,
                 unrep_results);
      end
      $finish;
    end
  end
`endif

  reg              started_q = 1'b0;
  reg  [   AW-1:0] watch_addr_q = '0;
  reg  [      1:0] watch_bit_q = 2'd0;
  wire [   AW-1:0] watch_addr = started_q ? watch_addr_q : free_watch_addr;
  wire [      1:0] watch_bit = started_q ? watch_bit_q : free_watch_bit;
  wire [ROW_W-1:0] watch_row = watch_addr[AW-1:CW];

  always @(posedge clk) begin
    started_q    <= 1'b1;
    watch_addr_q <= watch_addr;
    watch_bit_q  <= watch_bit;
  end

  // A fail word has at least one failing bit, and the available slots stay as they
  // were at the first accepted fail of a memory up to its end.
  wire rst_n = started_q && free_ctl[0];
  wire clr = free_ctl[1];
  wire en = free_ctl[2];
  wire evt_valid = free_ctl[3] && (free_bits != '0);
  wire end_mem = free_ctl[4];
  reg active_q = 1'b0;
  reg [3:0] avail_q = 4'd0;
  wire [3:0] avail = active_q ? avail_q : free_avail;

  always @(posedge clk) begin
    avail_q <= avail;
    if (!rst_n || clr || end_mem) begin
      active_q <= 1'b0;
    end else if (evt_valid && en) begin
      active_q <= 1'b1;
    end
  end

  // UNIT
  wire        res_valid;
  wire [ 1:0] res_state;
  wire [41:0] res_word;
  wire [ 2:0] res_count;

  mb_mbist_bira #(
      .AW(AW),
      .DW(DW),
      .CW(CW)
  ) u_bira (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr_i      (clr),
      .en_i       (en),
      .avail_i    (avail),
      .evt_valid_i(evt_valid),
      .evt_addr_i (free_addr),
      .evt_bits_i (free_bits),
      .end_i      (end_mem),
      .res_valid_o(res_valid),
      .res_state_o(res_state),
      .res_word_o (res_word),
      .res_count_o(res_count)
  );

  // WATCH MODEL
  // The sub-analyzer registers hold a fail from the second cycle after it is presented.
  // They are empty from the second cycle after a clear and from the third after an end,
  // because they keep the final state of a memory for one more cycle, for its result.
  wire accepted = evt_valid && en && !clr;
  wire mark = accepted && (free_addr == watch_addr) && free_bits[watch_bit];

  reg  mark_q = 1'b0;
  reg  fail_q = 1'b0;
  reg  clr_q = 1'b0;
  reg  end_q = 1'b0;
  reg  stale_q = 1'b0;
  reg  watch_q = 1'b0;  // the watched fail is in the sub-analyzers
  reg  any_q = 1'b0;  // some fail is in the sub-analyzers
  reg  res_due_q = 1'b0;
  reg  res_watch_q = 1'b0;
  reg  res_any_q = 1'b0;
  reg  all_dead_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_q      <= 1'b0;
      fail_q      <= 1'b0;
      clr_q       <= 1'b0;
      end_q       <= 1'b0;
      stale_q     <= 1'b0;
      watch_q     <= 1'b0;
      any_q       <= 1'b0;
      res_due_q   <= 1'b0;
      res_watch_q <= 1'b0;
      res_any_q   <= 1'b0;
      all_dead_q  <= 1'b0;
    end else begin
      mark_q      <= mark;
      fail_q      <= accepted;
      clr_q       <= clr;
      end_q       <= end_mem && !clr;
      stale_q     <= end_q;
      watch_q     <= !clr_q && ((watch_q && !stale_q) || mark_q);
      any_q       <= !clr_q && ((any_q && !stale_q) || fail_q);
      res_due_q   <= stale_q;
      res_watch_q <= stale_q && watch_q;
      res_any_q   <= stale_q && any_q;
      all_dead_q  <= u_bira.sa_dead_q == {NSUB{1'b1}};
    end
  end

  // COVER OF THE WATCHED FAIL
  reg     [NSUB-1:0] sub_covers;
  integer            k;

  always @(*) begin
    for (k = 0; k < NSUB; k = k + 1) begin
      sub_covers[k] = u_bira.sa_dead_q[k] ||
          (u_bira.sa_row_en_q[2*k] && u_bira.sa_row_q[2*k*ROW_W+:ROW_W] == watch_row) ||
          (u_bira.sa_row_en_q[2*k+1] && u_bira.sa_row_q[(2*k+1)*ROW_W+:ROW_W] == watch_row) ||
          (u_bira.sa_col_en_q[2*k] && u_bira.sa_col_q[2*k*7+:7] == {5'd0, watch_bit}) ||
          (u_bira.sa_col_en_q[2*k+1] && u_bira.sa_col_q[(2*k+1)*7+:7] == {5'd0, watch_bit});
    end
  end

  wire word_covers = (res_word[12] && res_word[11:0] == {{(12 - ROW_W) {1'b0}}, watch_row}) ||
      (res_word[25] && res_word[24:13] == {{(12 - ROW_W) {1'b0}}, watch_row}) ||
      (res_word[33] && res_word[32:26] == {5'd0, watch_bit}) ||
      (res_word[41] && res_word[40:34] == {5'd0, watch_bit});

  // PROPERTIES
  wire ok_covered = !watch_q || (sub_covers == {NSUB{1'b1}});
  wire ok_timing = res_valid == res_due_q;
  wire ok_word = !(res_valid && res_state == REP_REPAIRED && res_watch_q) || word_covers;
  wire ok_unrep = !(res_valid && res_state == REP_UNREP) || all_dead_q;
  wire ok_none = !res_valid || ((res_state == REP_NONE) == !res_any_q);
  wire ok_state = !res_valid || (res_state != 2'd3);
  wire ok_pipe = (clr_q == u_bira.in_clr_q) && (end_q == u_bira.in_end_q) &&
      (fail_q == u_bira.in_valid_q) && (stale_q == u_bira.sa_stale_q) && (any_q == u_bira.sa_seen_q);
  wire ok_mark = !mark_q || (u_bira.in_valid_q && (u_bira.in_row_q == watch_row) &&
      ((u_bira.in_cnt_q == 2'd3) || (u_bira.in_lo_q == {5'd0, watch_bit}) ||
       (u_bira.in_lo2_q == {5'd0, watch_bit})));

`ifdef FORMAL
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      p_covered : assert (ok_covered);
      p_timing : assert (ok_timing);
      p_word : assert (ok_word);
      p_unrep : assert (ok_unrep);
      p_none : assert (ok_none);
      p_state : assert (ok_state);
      h_pipe : assert (ok_pipe);
      h_mark : assert (ok_mark);
    end
  end
`else
  a_covered :
  assert property (@(posedge clk) disable iff (!rst_n) watch_q |-> sub_covers == {NSUB{1'b1}});

  a_timing :
  assert property (@(posedge clk) disable iff (!rst_n) (end_mem && !clr) |-> ##3 res_valid);

  a_timing_back :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> $past(end_mem && !clr, 3));

  a_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_valid && res_state == REP_REPAIRED && $past(
      stale_q && watch_q
  )) |-> word_covers);

  a_unrep :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_valid && res_state == REP_UNREP) |-> $past(
      u_bira.sa_dead_q == {NSUB{1'b1}}
  ));

  a_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> ((res_state == REP_NONE) == !$past(
      stale_q && any_q
  )));

  a_state :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_state != 2'd3);

  always @(posedge clk) begin
    if (rst_n && res_valid && res_state == REP_REPAIRED && res_watch_q) begin
      watched_results = watched_results + 1;
    end
    if (rst_n && res_valid && res_state == REP_UNREP) unrep_results = unrep_results + 1;
  end
`endif

endmodule
