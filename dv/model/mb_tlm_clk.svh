// CLOCK MONITOR
localparam int CLK_NMAX = 4;
localparam int CLK_EVAL_DELAY = 2;  // boundary to evaluation cycle
localparam int CLK_LOCK_SYNC = 2;  // port rise in cycle c is seen in cycle c+2
localparam int CLK_LOSS_FAIL_EDGES = 4;  // last mclk edge to FAIL is LOSS+4 clk_ref edges
localparam int CLK_LOSS_LIMIT = 64;  // flag within 64 clk_ref cycles of the stop
localparam int CLK_NEVER = -1;
localparam int CLK_DONE_REF_MAX = 4;  // end of the run to post_done_o with clk at 96 MHz
localparam int CLK_ABORT_EDGES = 4;  // clk_ref edges from the abort's send to the end of the run
localparam int CLK_DONE_EDGES = 4;  // clk edges from the result's send to done

// clk_expected(period_ps, window): edges of a clock in one window
function automatic int clk_expected(input longint period_ps, input int window);
  return int'((longint'(window) * 62_500 + period_ps / 2) / period_ps);
endfunction

// clk_band(count, exp, fail, drift): 0 in band, 1 drift only, 2 out of the fail band
function automatic int clk_band(input int count, input int exp, input int fail, input int drift);
  int distance;
  distance = (count > exp) ? count - exp : exp - count;
  if (distance > fail) return 2;
  if (distance > drift) return 1;
  return 0;
endfunction

// clk_last_abort(settle, edge_cycle): last clk cycle in which a rising abort
// gives ABORTED. settle is the clk_ref edge at which the last clock leaves WAIT
// or CHECK, and edge_cycle[n] the clk cycle in which clk_ref edge n falls. The
// abort is sent at the clk edge that ends its first cycle, and it must end the
// run at settle or earlier, so that the core sees it while a clock is still
// in WAIT or CHECK.
function automatic longint clk_last_abort(input longint settle, input longint edge_cycle[longint]);
  return edge_cycle[settle-CLK_ABORT_EDGES+1] - 1;
endfunction

// clk_done(settle, edge_cycle): done of a run that keeps its own result. The
// result is queued at the settle edge and sent at the next clk_ref edge.
function automatic longint clk_done(input longint settle, input longint edge_cycle[longint]);
  return edge_cycle[settle+1] + CLK_DONE_EDGES;
endfunction

// Outcome of one clock's lock and ready checks, ages counted from its entry into CHECK.
typedef struct {
  bit         pass;
  logic [7:0] code;
  int         end_age;  // last cycle in CHECK: the evaluation that passed, or the failing cycle
} clk_check_t;

// clk_check(window, first_boundary, pll, lock_seen, good_from, ready, lock):
// first_boundary is the age of the first boundary at or after age 0, lock_seen
// the age in which the synchronized lock is first high (CLK_NEVER if never,
// negative ages count as 0), good_from the age from which a window that opens
// there is in band (CLK_NEVER if none is).
function automatic clk_check_t clk_check(input int window, input int first_boundary,
                                         input bit pll, input int lock_seen, input int good_from,
                                         input int ready, input int lock);
  clk_check_t outcome;
  int lock_fail_age;
  int ready_fail_age;
  int seen;

  outcome.pass = 1'b0;
  outcome.code = MB_CODE_NONE;
  outcome.end_age = 0;
  seen = (lock_seen == CLK_NEVER) ? CLK_NEVER : ((lock_seen < 0) ? 0 : lock_seen);

  // lock check
  lock_fail_age = CLK_NEVER;
  if (pll && (seen == CLK_NEVER || seen > lock)) lock_fail_age = lock;

  // ready check: first qualified in-band window closing by READY
  ready_fail_age = ready + CLK_EVAL_DELAY;
  if (good_from != CLK_NEVER) begin
    for (int open = first_boundary; open + window <= ready; open += window) begin
      if (pll && (seen == CLK_NEVER || seen >= open)) continue;
      if (open < good_from) continue;
      outcome.end_age = open + window + CLK_EVAL_DELAY;
      outcome.pass = 1'b1;
      break;
    end
  end

  // A lock that comes too late rules out a pass, because a qualified window
  // opens only after the lock. The earlier timeout wins, the lock on a tie.
  if (lock_fail_age != CLK_NEVER) outcome.pass = 1'b0;
  if (!outcome.pass) begin
    if (lock_fail_age != CLK_NEVER && lock_fail_age <= ready_fail_age) begin
      outcome.code = MB_CODE_CLK_LOCK_TO;
      outcome.end_age = lock_fail_age;
    end else begin
      outcome.code = MB_CODE_CLK_READY_TO;
      outcome.end_age = ready_fail_age;
    end
  end
  return outcome;
endfunction

// Register state of mb_clk as the tests program it, and the rules of a stage run.
class mb_tlm_clk;
  int          build;
  int          nclk;

  // CONFIGURATION
  int          window;
  int          loss;
  int          source;
  bit          en           [CLK_NMAX];
  bit          pll          [CLK_NMAX];
  bit          pen          [CLK_NMAX];
  int          parent       [CLK_NMAX];
  int          exp          [CLK_NMAX];
  int          fail         [CLK_NMAX];
  int          drift        [CLK_NMAX];
  int          ready        [CLK_NMAX];
  int          lock         [CLK_NMAX];

  // STIMULUS OF A RUN, in run cycles (cycle S+1 is run cycle 0)
  int          first_boundary;  // run cycle of the first window boundary, 0 to WINDOW-1
  int          lock_seen    [CLK_NMAX];
  int          good_from    [CLK_NMAX];
  int          mon_fail_at  [CLK_NMAX];  // run cycle of a failure in MON, CLK_NEVER if none
  logic [7:0]  mon_fail_code[CLK_NMAX];

  // PREDICTION OF A RUN
  int          state        [CLK_NMAX];
  int          check_start  [CLK_NMAX];  // run cycle of age 0
  int          end_cycle    [CLK_NMAX];  // run cycle of entering MON, FAIL or SKIP
  logic [7:0]  code         [CLK_NMAX];
  int          run_end;  // first run cycle with no clock in WAIT or CHECK
  logic [31:0] result;  // record layout
  bit          fallback;
  bit          sticky;

  localparam int ST_OFF = 0;
  localparam int ST_WAIT = 1;
  localparam int ST_CHECK = 2;
  localparam int ST_MON = 3;
  localparam int ST_FAIL = 4;
  localparam int ST_SKIP = 5;

  function new(int build_sel = 0);
    build = build_sel;
    nclk  = (build == 1) ? 2 : 4;
    power_on_reset();
  endfunction

  // config_defaults(): the reference clock plan of the reset values
  function void config_defaults();
    int cfg_reset[CLK_NMAX] = '{'h03, 'h05, 'h07, 'h01};
    int exp_reset[CLK_NMAX] = '{768, 384, 1600, 320};
    int fail_reset[CLK_NMAX] = '{38, 19, 80, 16};
    int drift_reset[CLK_NMAX] = '{15, 7, 32, 6};
    int ready_reset[CLK_NMAX] = '{1536, 512, 1536, 2048};
    int lock_reset[CLK_NMAX] = '{1024, 0, 1024, 0};
    window = 128;
    loss   = 32;
    source = 0;
    for (int k = 0; k < CLK_NMAX; k++) begin
      set_cfg(k, (k < nclk) ? cfg_reset[k] : 0);
      exp[k]   = (k < nclk) ? exp_reset[k] : 0;
      fail[k]  = (k < nclk) ? fail_reset[k] : 0;
      drift[k] = (k < nclk) ? drift_reset[k] : 0;
      ready[k] = (k < nclk) ? ready_reset[k] : 0;
      lock[k]  = (k < nclk) ? lock_reset[k] : 0;
    end
  endfunction

  function void power_on_reset();
    config_defaults();
    clear_stimulus();
    foreach (state[k]) begin
      state[k] = ST_OFF;
      code[k]  = MB_CODE_NONE;
    end
    result   = '0;
    fallback = 1'b1;
    sticky   = 1'b0;
  endfunction

  // Only the clk_ref fatal flop, which the fault model keeps, survives a warm reset.
  function void warm_reset();
    power_on_reset();
  endfunction

  function void clear_stimulus();
    first_boundary = 0;
    foreach (lock_seen[k]) begin
      lock_seen[k]     = 0;
      good_from[k]     = 0;
      mon_fail_at[k]   = CLK_NEVER;
      mon_fail_code[k] = MB_CODE_NONE;
    end
  endfunction

  // REGISTER WORDS
  function void set_cfg(int k, logic [31:0] word);
    en[k]     = word[0];
    pll[k]    = word[1];
    pen[k]    = word[2];
    parent[k] = int'(word[5:4]);
  endfunction

  function logic [31:0] ctrl_word(bit hold = 1'b0);
    return {hold, 5'd0, 2'(source), 2'd0, 6'(loss), 4'd0, 12'(window)};
  endfunction

  function logic [31:0] cfg_word(int k);
    return {26'd0, 2'(parent[k]), 1'b0, pen[k], pll[k], en[k]};
  endfunction

  function logic [31:0] expect_word(int k);
    return {17'd0, 15'(exp[k])};
  endfunction

  function logic [31:0] band_word(int k);
    return {4'd0, 12'(drift[k]), 4'd0, 12'(fail[k])};
  endfunction

  function logic [31:0] timeout_word(int k);
    return {4'd0, 12'(lock[k]), 4'd0, 12'(ready[k])};
  endfunction

  // CONFIGURATION CHECK OF CYCLE S: -1 when clean, otherwise the item
  function int config_error();
    if (window < 16 || loss < 4 || loss > 56) return 'hFF;
    if (source >= nclk || !en[source]) return 'hFF;
    for (int k = 0; k < nclk; k++) begin
      int walk;
      if (!en[k] || !pen[k]) continue;
      if (parent[k] == k || parent[k] >= nclk || !en[parent[k]]) return k;
      walk = k;
      for (int step = 0; step <= nclk; step++) begin
        if (!pen[walk]) break;
        walk = parent[walk];
        if (walk >= nclk || !en[walk]) break;
        if (walk == k || step == nclk) return k;
      end
    end
    return -1;
  endfunction

  // wdog_min(): least watchdog limit that the specification's sizing rule allows
  function int wdog_min();
    int longest;
    longest = 0;
    for (int k = 0; k < nclk; k++) begin
      int sum;
      int walk;
      if (!en[k]) continue;
      sum  = 0;
      walk = k;
      for (int step = 0; step < nclk; step++) begin
        sum += ((ready[walk] + 3 > lock[walk] + 1) ? ready[walk] + 3 : lock[walk] + 1) +
            (step > 0 ? 1 : 0);
        if (!pen[walk]) break;
        walk = parent[walk];
      end
      if (sum > longest) longest = sum;
    end
    return longest;
  endfunction

  // STAGE RUN
  // run(wdog_limit): predicts the states, codes and result of one stage run
  // from the stimulus fields. Clocks already in MON stay there.
  function void run(int wdog_limit);
    int item;
    int first_fail;
    int first_fail_clock;
    bit settled[CLK_NMAX];
    int leave[CLK_NMAX];
    logic [7:0] code_before[CLK_NMAX];

    item = config_error();
    if (item >= 0) begin
      result  = record(MB_ST_FAIL, MB_UNIT_CLK, MB_CODE_CLK_CFG, 8'(item));
      run_end = 0;
      return;
    end

    // entry into CHECK along the parent chains
    for (int k = 0; k < CLK_NMAX; k++) begin
      code_before[k] = code[k];
      settled[k]     = 1'b0;
      check_start[k] = CLK_NEVER;
      end_cycle[k]   = CLK_NEVER;
      if (k >= nclk || !en[k]) begin
        state[k] = ST_OFF;
        settled[k] = 1'b1;
      end else if (state[k] == ST_MON) begin
        end_cycle[k] = -1;
        settled[k] = 1'b1;
      end else if (!pen[k]) begin
        check_start[k] = 0;
      end
    end
    for (int pass = 0; pass <= nclk; pass++) begin
      for (int k = 0; k < nclk; k++) begin
        clk_check_t outcome;
        int age_boundary;
        if (settled[k]) continue;
        if (check_start[k] == CLK_NEVER) begin
          if (!settled[parent[k]]) continue;
          if (state[parent[k]] == ST_MON) begin
            check_start[k] = end_cycle[parent[k]] + 1;
          end else begin
            state[k]     = ST_SKIP;
            end_cycle[k] = end_cycle[parent[k]] + 1;
            settled[k]   = 1'b1;
            continue;
          end
        end
        age_boundary = first_boundary - check_start[k];
        while (age_boundary < 0) age_boundary += window;
        outcome = clk_check(window, age_boundary, pll[k],
                            (lock_seen[k] == CLK_NEVER) ? CLK_NEVER : lock_seen[k] - check_start[k],
                            (good_from[k] == CLK_NEVER) ? CLK_NEVER : good_from[k] - check_start[k],
                            ready[k], lock[k]);
        if (outcome.pass) begin
          state[k]     = ST_MON;
          end_cycle[k] = check_start[k] + outcome.end_age + 1;
        end else begin
          state[k]     = ST_FAIL;
          code[k]      = outcome.code;
          end_cycle[k] = check_start[k] + outcome.end_age + 1;
        end
        settled[k] = 1'b1;
      end
    end

    // end of the run: the last clock to leave WAIT or CHECK
    run_end = 0;
    for (int k = 0; k < nclk; k++) begin
      leave[k] = CLK_NEVER;
      if (check_start[k] == CLK_NEVER && state[k] != ST_SKIP) continue;
      leave[k] = end_cycle[k];
      if (leave[k] > run_end) run_end = leave[k];
    end

    // failures in MON, during the run or after it
    for (int k = 0; k < nclk; k++) begin
      if (state[k] == ST_MON && mon_fail_at[k] != CLK_NEVER && mon_fail_at[k] > end_cycle[k]) begin
        state[k]     = ST_FAIL;
        code[k]      = mon_fail_code[k];
        end_cycle[k] = mon_fail_at[k];
      end
    end

    // watchdog: the counter equals the limit in run cycle wdog_limit
    if (run_end > wdog_limit) begin
      item = 'hFF;
      for (int k = nclk - 1; k >= 0; k--) begin
        if (leave[k] != CLK_NEVER && leave[k] > wdog_limit) item = k;
      end
      for (int k = 0; k < nclk; k++) begin
        if (leave[k] != CLK_NEVER && leave[k] > wdog_limit) begin
          state[k] = ST_OFF;
          code[k]  = code_before[k];
        end
      end
      result = record(MB_ST_FAIL, MB_UNIT_CLK, MB_CODE_WDOG, 8'(item));
      return;
    end

    // first failure during the run, lowest clock on a tie
    first_fail = CLK_NEVER;
    first_fail_clock = 0;
    for (int k = 0; k < nclk; k++) begin
      if (state[k] != ST_FAIL || end_cycle[k] > run_end) continue;
      if (first_fail == CLK_NEVER || end_cycle[k] < first_fail) begin
        first_fail = end_cycle[k];
        first_fail_clock = k;
      end
    end
    if (first_fail == CLK_NEVER) begin
      result = record(MB_ST_PASS, MB_UNIT_CLK, MB_CODE_NONE, 8'd0);
    end else begin
      result = record(MB_ST_DEGRADED, MB_UNIT_CLK, code[first_fail_clock], 8'(first_fail_clock));
    end
    update_fallback();
  endfunction

  // fail_clock(k, code): a clock in MON fails outside a run
  function void fail_clock(int k, logic [7:0] fail_code);
    state[k] = ST_FAIL;
    code[k]  = fail_code;
    update_fallback();
  endfunction

  function void update_fallback();
    if (state[source] == ST_FAIL) sticky = 1'b1;
    fallback = sticky || state[source] != ST_MON;
  endfunction

  // result_word(): RESULT register
  function logic [31:0] result_word();
    return {9'd0, result[2:0], result[7:4], result[15:8], result[23:16]};
  endfunction

  function logic [3:0] passed_mask();
    logic [3:0] mask;
    mask = '0;
    for (int k = 0; k < nclk; k++) mask[k] = (state[k] == ST_MON);
    return mask;
  endfunction

  function logic [3:0] failed_mask();
    logic [3:0] mask;
    mask = '0;
    for (int k = 0; k < nclk; k++) mask[k] = (state[k] == ST_FAIL);
    return mask;
  endfunction

  // fault_events(tlm): the fault events a run raises, clock failures in time order
  function void fault_events(mb_tlm tlm);
    int order[$];
    if (result[15:8] == MB_CODE_CLK_CFG) begin
      tlm.flt_event(MB_SRC_CLK_CFG, MB_CODE_CLK_CFG, result[23:16]);
      return;
    end
    for (int k = 0; k < nclk; k++) if (state[k] == ST_FAIL) order.push_back(k);
    order.sort() with (end_cycle[item] * 8 + item);
    foreach (order[i]) tlm.flt_event(MB_SRC_CLK, code[order[i]], 8'(order[i]));
  endfunction

  // TIMING BOUNDS
  // Edges of clk_ref from a stopped clock's last rising edge to the change of
  // the fatal flop and the fallback request, least and most
  function int loss_flag_min();
    return loss + CLK_LOSS_FAIL_EDGES + 1;
  endfunction

  function int loss_flag_max();
    return loss + CLK_LOSS_FAIL_EDGES + 2;
  endfunction

  // fatal_clear_ref_max(clk_per_ref): most clk_ref edges from the end of the
  // write-one-to-clear access to the fall of the fatal flop. The clear pulse
  // follows the access by one clk cycle, is sent at the second clk edge and
  // lands at the fourth clk_ref edge, each synchronizer one edge late at worst.
  function int fatal_clear_ref_max(int clk_per_ref);
    return (1 + 2 + 1 + clk_per_ref - 1) / clk_per_ref + 4 + 1;
  endfunction

  // First clk_ref cycle with fallback_req_o low, least and most, when the
  // source clock's lock rises at the port in cycle lock_rise and the clock is
  // in band from then on. MON follows the evaluation by one cycle and the
  // fallback request by one more.
  function longint fallback_drop_min(longint lock_rise);
    return lock_rise + CLK_LOCK_SYNC + 1 + window + CLK_EVAL_DELAY + 2;
  endfunction

  function longint fallback_drop_max(longint lock_rise);
    return lock_rise + CLK_LOCK_SYNC + 2 * window + CLK_EVAL_DELAY + 2;
  endfunction

  // Age 0 of a child of the source clock is the first cycle with fallback_req_o
  // low, four cycles after the boundary that closed the source clock's window.
  function int child_first_boundary_age();
    return window - CLK_EVAL_DELAY - 2;
  endfunction

endclass
