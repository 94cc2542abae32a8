// Result timing, result words and sub-analyzer rules of the redundancy analyzer.
module mb_mbist_bira_chk #(
    parameter int AW = 12,
    parameter int DW = 64,
    parameter int CW = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clr,
    input logic                   en,
    input logic [            3:0] avail,
    input logic                   evt_valid,
    input logic [         AW-1:0] evt_addr,
    input logic [         DW-1:0] evt_bits,
    input logic                   end_mem,
    input logic                   res_valid,
    input logic [            1:0] res_state,
    input logic [           41:0] res_word,
    input logic [            2:0] res_count,
    input logic [6*2*(AW-CW)-1:0] sa_row,
    input logic [        6*2-1:0] sa_row_en,
    input logic [      6*2*7-1:0] sa_col,
    input logic [        6*2-1:0] sa_col_en,
    input logic [            5:0] sa_dead
);

  localparam int NSUB = 6;
  localparam int ROW_W = AW - CW;
  localparam logic [1:0] REP_NONE = 2'd0;
  localparam logic [1:0] REP_REPAIRED = 2'd1;
  localparam logic [1:0] REP_UNREP = 2'd2;

  wire              accepted = evt_valid && en && !clr;
  wire              ended = end_mem && !clr;
  wire  [      3:0] word_en = {res_word[41], res_word[33], res_word[25], res_word[12]};

  // EVENT HISTORY
  // The sub-analyzer registers hold an event from the second cycle after it is
  // presented, and are emptied two cycles after a clear or three after an end.
  logic [      1:0] ev_valid_q;
  logic [ROW_W-1:0] ev_row_q;
  logic [ROW_W-1:0] ev_row_qq;
  logic [   DW-1:0] ev_bits_q;
  logic [   DW-1:0] ev_bits_qq;
  logic [      2:0] end_q;
  logic [      2:0] end_fail_q;
  logic [     11:0] end_slots_q;  // slots of each ended memory, three ends deep
  logic [      1:0] clr_q;
  logic             active_q;  // an accepted fail of the running memory
  logic [      3:0] mem_slots_q;  // slots at its first accepted fail
  wire  [      3:0] slots = active_q ? mem_slots_q : avail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q  <= '0;
      ev_row_q    <= '0;
      ev_row_qq   <= '0;
      ev_bits_q   <= '0;
      ev_bits_qq  <= '0;
      end_q       <= '0;
      end_fail_q  <= '0;
      end_slots_q <= '0;
      clr_q       <= '0;
      active_q    <= 1'b0;
      mem_slots_q <= '0;
    end else begin
      ev_valid_q  <= {ev_valid_q[0], accepted};
      ev_row_q    <= evt_addr[AW-1:CW];
      ev_row_qq   <= ev_row_q;
      ev_bits_q   <= evt_bits;
      ev_bits_qq  <= ev_bits_q;
      end_q       <= {end_q[1:0], ended};
      end_fail_q  <= {end_fail_q[1:0], active_q || accepted};
      end_slots_q <= {end_slots_q[7:0], slots};
      clr_q       <= {clr_q[0], clr};
      mem_slots_q <= slots;
      if (clr || end_mem) active_q <= 1'b0;
      else if (accepted) active_q <= 1'b1;
    end
  end

  logic [NSUB-1:0] covers;
  logic [  DW-1:0] col_mask;
  always_comb begin
    for (int k = 0; k < NSUB; k++) begin
      col_mask = '0;
      for (int s = 0; s < 2; s++) begin
        if (sa_col_en[2*k+s]) col_mask = col_mask | (DW'(1) << sa_col[(2*k+s)*7+:7]);
      end
      covers[k] = sa_dead[k] || (sa_row_en[2*k] && sa_row[(2*k)*ROW_W+:ROW_W] == ev_row_qq) ||
          (sa_row_en[2*k+1] && sa_row[(2*k+1)*ROW_W+:ROW_W] == ev_row_qq) ||
          ((ev_bits_qq & ~col_mask) == '0);
    end
  end

  // INTERFACE
  a_fail_has_bits :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt_bits != '0);

  a_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n) (accepted && active_q) |-> avail == mem_slots_q);

  // RESULT TIMING
  a_result_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) ended |-> ##3 res_valid);

  a_result_needs_end :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> $past(ended, 3));

  // RESULT WORD
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_state != 2'd3);

  a_empty_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    (res_valid && res_state != REP_REPAIRED) |-> (res_word == '0 && res_count == '0));

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    (res_valid && res_state == REP_REPAIRED) |-> (res_count != '0 && res_count == $countones(
      word_en
  )));

  a_slots_available :
  assert property (@(posedge clk) disable iff (!rst_n)
    (res_valid && res_state == REP_REPAIRED) |-> (word_en & ~end_slots_q[11:8]) == '0);

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (res_valid && res_state == REP_REPAIRED) |->
      (!word_en[1] || word_en[0] || !end_slots_q[8]) && (!word_en[3] || word_en[2] || !end_slots_q[10]));

  a_unrep_all_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
    (res_valid && res_state == REP_UNREP) |-> $past(
      sa_dead == '1
  ));

  a_none_iff_no_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid |-> ((res_state == REP_NONE) == !end_fail_q[2]));

  // SUB-ANALYZERS
  a_covered_after_seen :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid_q[1] |-> covers == '1);

  for (genvar k = 0; k < NSUB; k++) begin : g_sub
    a_dead_stays_dead :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        sa_dead[k]
    ) |-> (clr_q[1] || end_q[2]));

    a_dies_on_fail :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(sa_dead[k]) |-> ev_valid_q[1]);

    for (genvar s = 0; s < 2; s++) begin : g_slot
      a_row_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        (sa_row_en[2*k+s] && !clr_q[0] && !end_q[1]) |=>
          (sa_row_en[2*k+s] && $stable(
          sa_row[(2*k+s)*ROW_W+:ROW_W]
      )));

      a_col_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        (sa_col_en[2*k+s] && !clr_q[0] && !end_q[1]) |=>
          (sa_col_en[2*k+s] && $stable(
          sa_col[(2*k+s)*7+:7]
      )));
    end
  end

  // COVERAGE
  c_repaired_four :
  cover property (@(posedge clk) disable iff (!rst_n)
    res_valid && res_state == REP_REPAIRED && res_count == 3'd4);

  c_unrep :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_state == REP_UNREP);

  c_fail_every_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) accepted [* 4]);

  c_next_memory_at_once :
  cover property (@(posedge clk) disable iff (!rst_n) ended && accepted ##1 accepted);

endmodule

bind mb_mbist_bira mb_mbist_bira_chk #(
    .AW(AW),
    .DW(DW),
    .CW(CW)
) u_mb_mbist_bira_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clr      (clr_i),
    .en       (en_i),
    .avail    (avail_i),
    .evt_valid(evt_valid_i),
    .evt_addr (evt_addr_i),
    .evt_bits (evt_bits_i),
    .end_mem  (end_i),
    .res_valid(res_valid_o),
    .res_state(res_state_o),
    .res_word (res_word_o),
    .res_count(res_count_o),
    .sa_row   (sa_row_q),
    .sa_row_en(sa_row_en_q),
    .sa_col   (sa_col_q),
    .sa_col_en(sa_col_en_q),
    .sa_dead  (sa_dead_q)
);
