// Unit testbench of the redundancy analyzer against a search over all spare choices and a model of the six orders.
module tb_bira #(
    parameter int BUILD = 0
);

  // Build 0 is the product geometry, build 1 the widest word with few rows.
  localparam int AW = (BUILD == 0) ? 12 : 8;
  localparam int DW = (BUILD == 0) ? 64 : 72;
  localparam int CW = (BUILD == 0) ? 3 : 4;
  localparam int ROW_W = AW - CW;

  localparam logic [1:0] REP_NONE = 2'd0;
  localparam logic [1:0] REP_REPAIRED = 2'd1;
  localparam logic [1:0] REP_UNREP = 2'd2;
  localparam string ORDERS[6] = '{"RRCC", "RCRC", "RCCR", "CRRC", "CRCR", "CCRR"};

  typedef struct {
    logic [ROW_W-1:0] row;
    logic [DW-1:0]    bits;
  } fail_t;

  typedef struct {
    longint      due;
    logic [1:0]  state;
    logic [41:0] word;
    int          count;
    fail_t       fails[$];
    logic [3:0]  avail;
  } expect_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic          rst_n;
  logic          clr;
  logic          en;
  logic [   3:0] avail;
  logic          evt_valid;
  logic [AW-1:0] evt_addr;
  logic [DW-1:0] evt_bits;
  logic          end_mem;
  wire           res_valid;
  wire  [   1:0] res_state;
  wire  [  41:0] res_word;
  wire  [   2:0] res_count;

  mb_mbist_bira #(
      .AW(AW),
      .DW(DW),
      .CW(CW)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr_i      (clr),
      .en_i       (en),
      .avail_i    (avail),
      .evt_valid_i(evt_valid),
      .evt_addr_i (evt_addr),
      .evt_bits_i (evt_bits),
      .end_i      (end_mem),
      .res_valid_o(res_valid),
      .res_state_o(res_state),
      .res_word_o (res_word),
      .res_count_o(res_count)
  );

  int errors = 0;
  int results = 0;
  int by_state[4] = '{0, 0, 0, 0};
  int by_count[5] = '{0, 0, 0, 0, 0};
  int partial_avail = 0;
  int wide_words = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endfunction

  // SPARE SEARCH
  // Every choice of at most the available rows among the failing rows is tried. For
  // each, the fail words off those rows need all their failing bits replaced, so the
  // union of those bits is the only useful column choice, and it fits or it does not.
  function automatic int search_min(const ref fail_t fails[$], input logic [3:0] slots);
    int nr;
    int nc;
    int best;
    logic [ROW_W-1:0] rows[$];
    nr   = int'(slots[0]) + int'(slots[1]);
    nc   = int'(slots[2]) + int'(slots[3]);
    best = -1;
    foreach (fails[f]) begin
      if (!(fails[f].row inside {rows})) rows.push_back(fails[f].row);
    end
    for (int a = -1; a < rows.size(); a++) begin
      for (int b = a; b < rows.size(); b++) begin
        int used_rows;
        logic [DW-1:0] need;
        if (b == a && a != -1) continue;
        used_rows = (a >= 0) + (b >= 0 && b != a);
        if (used_rows > nr) continue;
        need = '0;
        foreach (fails[f]) begin
          if (!((a >= 0 && fails[f].row == rows[a]) || (b >= 0 && fails[f].row == rows[b]))) begin
            need |= fails[f].bits;
          end
        end
        if ($countones(need) <= nc) begin
          if (best < 0 || used_rows + $countones(need) < best) best = used_rows + $countones(need);
        end
      end
    end
    return best;
  endfunction

  // ORDER MODEL
  function automatic expect_t model(const ref fail_t fails[$], input logic [3:0] slots);
    expect_t result;
    int best_used = 99;
    int best_order = -1;
    logic [ROW_W-1:0] best_rows[$];
    int best_cols[$];
    result.state = REP_NONE;
    result.word  = '0;
    result.count = 0;
    if (fails.size() == 0) return result;

    for (int k = 0; k < 6; k++) begin
      string seq;
      int rows_left = int'(slots[0]) + int'(slots[1]);
      int cols_left = int'(slots[2]) + int'(slots[3]);
      logic [ROW_W-1:0] rows[$];
      int cols[$];
      bit dead = 0;
      seq = "";
      for (int p = 0; p < 4; p++) begin
        if (ORDERS[k][p] == "R" && rows_left > 0) begin
          seq = {seq, "R"};
          rows_left--;
        end else if (ORDERS[k][p] == "C" && cols_left > 0) begin
          seq = {seq, "C"};
          cols_left--;
        end
      end
      foreach (fails[f]) begin
        logic [DW-1:0] open_bits;
        if (dead || (fails[f].row inside {rows})) continue;
        open_bits = fails[f].bits;
        foreach (cols[c]) open_bits[cols[c]] = 1'b0;
        while (open_bits != '0) begin
          int lowest;
          if (rows.size() + cols.size() >= seq.len()) begin
            dead = 1;
            break;
          end
          if (seq[rows.size()+cols.size()] == "R") begin
            rows.push_back(fails[f].row);
            break;
          end
          lowest = 0;
          while (!open_bits[lowest]) lowest++;
          cols.push_back(lowest);
          open_bits[lowest] = 1'b0;
        end
      end
      if (!dead && rows.size() + cols.size() < best_used) begin
        best_used  = rows.size() + cols.size();
        best_order = k;
        best_rows  = rows;
        best_cols  = cols;
      end
    end

    if (best_order < 0) begin
      result.state = REP_UNREP;
      return result;
    end
    result.state = REP_REPAIRED;
    result.count = best_used;
    for (int s = 0, n = 0; s < 2; s++) begin
      if (slots[s] && n < best_rows.size()) begin
        result.word[13*s+:12] = 12'(best_rows[n]);
        result.word[13*s+12]  = 1'b1;
        n++;
      end
    end
    for (int s = 0, n = 0; s < 2; s++) begin
      if (slots[2+s] && n < best_cols.size()) begin
        result.word[26+8*s+:7] = 7'(best_cols[n]);
        result.word[26+8*s+7]  = 1'b1;
        n++;
      end
    end
    return result;
  endfunction

  function automatic bit word_covers(const ref fail_t fails[$], input logic [41:0] word);
    foreach (fails[f]) begin
      logic [DW-1:0] open_bits = fails[f].bits;
      if (word[12] && word[11:0] == 12'(fails[f].row)) continue;
      if (word[25] && word[24:13] == 12'(fails[f].row)) continue;
      if (word[33]) open_bits[word[32:26]] = 1'b0;
      if (word[41]) open_bits[word[40:34]] = 1'b0;
      if (open_bits != '0) return 0;
    end
    return 1;
  endfunction

  // MONITOR
  // Inputs are driven at the falling edge and read here with the outputs of the same cycle.
  longint cycle = 0;
  fail_t running[$];
  expect_t pending[$];

  always @(posedge clk) begin
    expect_t exp_res;
    int least;
    cycle <= cycle + 1;
    if (!rst_n) begin
      running.delete();
      pending.delete();
    end else begin
      if (res_valid) begin
        if (pending.size() == 0) begin
          fail($sformatf("cycle %0d: result without an end", cycle));
        end else begin
          exp_res = pending.pop_front();
          results++;
          by_state[res_state]++;
          if (res_state == REP_REPAIRED && res_count <= 4) by_count[res_count]++;
          if (exp_res.due != cycle) begin
            fail($sformatf("cycle %0d: result due in cycle %0d", cycle, exp_res.due));
          end
          if (res_state != exp_res.state || res_word != exp_res.word || res_count != exp_res.count) begin
            fail($sformatf(
                 "cycle %0d: result %0d %h %0d, expected %0d %h %0d (%0d fails, slots %b)",
                 cycle,
                 res_state,
                 res_word,
                 res_count,
                 exp_res.state,
                 exp_res.word,
                 exp_res.count,
                 exp_res.fails.size(),
                 exp_res.avail
                 ));
          end
          if (res_state == REP_REPAIRED && !word_covers(exp_res.fails, res_word)) begin
            fail($sformatf("cycle %0d: word %h leaves a fail uncovered", cycle, res_word));
          end
        end
      end
      if (pending.size() != 0 && pending[0].due < cycle) begin
        fail($sformatf("cycle %0d: result due in cycle %0d missing", cycle, pending[0].due));
        void'(pending.pop_front());
      end

      if (clr) begin
        running.delete();
      end else begin
        if (evt_valid && en) running.push_back('{evt_addr[AW-1:CW], evt_bits});
        if (end_mem) begin
          exp_res = model(running, avail);
          least   = search_min(running, avail);
          if (running.size() != 0 && (least < 0) != (exp_res.state == REP_UNREP)) begin
            fail($sformatf(
                 "cycle %0d: search gives %0d spares, model state %0d", cycle, least, exp_res.state
                 ));
          end
          if (exp_res.state == REP_REPAIRED && exp_res.count != least) begin
            fail($sformatf(
                 "cycle %0d: model takes %0d spares, search %0d", cycle, exp_res.count, least));
          end
          exp_res.due   = cycle + 3;
          exp_res.fails = running;
          exp_res.avail = avail;
          pending.push_back(exp_res);
          running.delete();
        end
      end
    end
  end

  // STIMULUS
  task automatic idle_inputs();
    clr       = 1'b0;
    evt_valid = 1'b0;
    evt_addr  = '0;
    evt_bits  = '0;
    end_mem   = 1'b0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  function automatic logic [DW-1:0] pick_bits(const ref int pool[$]);
    logic [DW-1:0] bits = '0;
    int n = 1 + $urandom_range(2);
    if ($urandom_range(40) == 0) begin
      for (int w = 0; w < DW; w += 32) bits |= DW'($urandom) << w;
      if (bits != '0) return bits;
    end
    repeat (n) bits[pool[$urandom_range(pool.size()-1)]] = 1'b1;
    return bits;
  endfunction

  // One memory: fails on a few rows and bits, with gaps of zero to four cycles.
  task automatic run_memory(bit abort);
    int rows[$];
    int bit_pool[$];
    int nfail;
    int style = $urandom_range(9);
    logic [3:0] slots = ($urandom_range(9) < 7) ? 4'hF : 4'($urandom);
    bit analyze = $urandom_range(19) != 0;

    if (slots != 4'hF) partial_avail++;
    repeat (1 + $urandom_range(4)) rows.push_back($urandom_range((1 << ROW_W) - 1));
    repeat (1 + $urandom_range(4)) bit_pool.push_back($urandom_range(DW - 1));
    nfail = (style < 2) ? 0 : 1 + $urandom_range((style < 6) ? 4 : 12);

    for (int f = 0; f < nfail; f++) begin
      bit last = (f == nfail - 1);
      @(negedge clk);
      idle_inputs();
      avail     = slots;
      en        = analyze;
      evt_valid = 1'b1;
      evt_addr  = {ROW_W'(rows[$urandom_range(rows.size()-1)]), CW'($urandom)};
      evt_bits  = pick_bits(bit_pool);
      if ($countones(evt_bits) > 3) wide_words++;
      if (abort && f == nfail / 2) begin
        clr = 1'b1;
        return;
      end
      if (last && $urandom_range(3) == 0) begin
        end_mem = 1'b1;
        return;
      end
      if ($urandom_range(1)) wait_cycles($urandom_range(1, 4));
    end
    wait_cycles($urandom_range(3));
    @(negedge clk);
    idle_inputs();
    avail   = slots;
    en      = analyze;
    end_mem = 1'b1;
    clr     = abort || ($urandom_range(99) == 0);
  endtask

  initial begin
    int memories;
    $display("tb_bira: start");
    if (!$value$plusargs("memories=%d", memories)) memories = 20000;
    rst_n = 1'b0;
    en    = 1'b1;
    avail = 4'hF;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int m = 0; m < memories; m++) begin
      run_memory($urandom_range(29) == 0);
      // A clear just after an end must not lose the result.
      if ($urandom_range(19) == 0) begin
        @(negedge clk);
        idle_inputs();
        clr = 1'b1;
      end
      if ($urandom_range(1)) wait_cycles($urandom_range(5));
    end
    wait_cycles(8);

    $display("results %0d: none %0d, repaired %0d, unrepairable %0d", results, by_state[0],
             by_state[1], by_state[2]);
    $display("repaired with 1 to 4 spares: %0d %0d %0d %0d, partial slots %0d, wide words %0d",
             by_count[1], by_count[2], by_count[3], by_count[4], partial_avail, wide_words);
    if (pending.size() != 0) fail($sformatf("%0d results never came", pending.size()));
    if (by_state[0] == 0 || by_state[1] == 0 || by_state[2] == 0 || by_count[4] == 0 ||
        by_count[1] == 0) begin
      fail("a kind of result was never reached");
    end
    if (errors == 0) $display("PASS tb_bira");
    else $display("FAIL tb_bira: %0d errors", errors);
    $finish;
  end

endmodule
