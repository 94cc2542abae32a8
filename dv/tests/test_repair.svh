// WINDOW 10
localparam logic [15:0] REP_CTRL = 16'hA000;
localparam logic [15:0] REP_STATUS = 16'hA004;
localparam logic [15:0] REP_STATE = 16'hA008;
localparam logic [15:0] REP_ROWS0 = 16'hA100;
localparam logic [15:0] REP_COLS0 = 16'hA104;
localparam int REP_BUSY_BIT = 8;

localparam logic [15:0] REP_SUP_ORDER = 16'h3004;
localparam logic [15:0] REP_SUP_TIMEOUT = 16'h3008;
localparam logic [31:0] REP_SUP_TWO_RAILS = 32'h0200_0008;  // rails 0 and 1, in that order

localparam int REP_RAIL_HIGH = 'h8A4;  // 80 per mil above nominal, out of every window
localparam int REP_RAIL_NOMINAL = 'h800;
localparam int REP_CHAIN = 42 * MB_NMEM;
localparam int REP_LANE = MB_NMEM / MB_NGRP;

typedef enum int {
  REP_CUT_WARM,
  REP_CUT_STOP,
  REP_CUT_SUPPLY
} rep_cut_t;

int unsigned rep_updates_base;
int unsigned rep_shifts_base;
longint unsigned rep_ops_base[MB_NMEM];
logic [15:0] rep_flt_irq_en = '0;  // IRQ_EN of the fault collector

// SET-UP
// The macros' latches have no reset, so every case starts them empty.
task automatic rep_begin();
  mem_begin();
  mem_model.rep_power_on();
  mem_model.en = 1'b1;
  sram_clear_faults();
  for (int m = 0; m < MB_NMEM; m++) sram_rep_force(m, '0);
  rep_link_release();
  rep_flt_irq_en = '0;
  rep_mark();
endtask

task automatic rep_mark();
  rep_updates_base = rep_updates;
  rep_shifts_base = rep_shifts;
  for (int m = 0; m < MB_NMEM; m++) rep_ops_base[m] = mem_test_ops[m];
endtask

// rep_config(): March and repair registers from the model
task automatic rep_config();
  wr(MBI_CTRL, mem_model.ctrl_word());
  wr(MBI_MEM_EN, {16'd0, mem_model.mem_en});
  wr(MBI_BUDGET, 32'(mem_model.budget));
  wr(MBI_WEIGHT0, mem_model.weight_word(0));
  if (MB_NMEM > 8) wr(MBI_WEIGHT1, mem_model.weight_word(1));
  for (int e = 0; e < 8; e++) wr(MBI_UCODE0 + 16'(4 * e), mem_model.ucode[e]);
  wr(REP_CTRL, mem_model.ctrl_reg());
endtask

// FAULTS IN THE MACROS AND THE MODEL
task automatic rep_cell(input int m, input int a, input int b, input bit value = 1'b1);
  mem_stuck(m, a, b, value);
endtask

task automatic rep_region(input int m, input int a, input int addr_mask, input logic [63:0] bits,
                          input bit value = 1'b1);
  sram_stuck_region(m, a, addr_mask, bits, value);
  mem_model.add_region(m, a, addr_mask, bits, value);
endtask

task automatic rep_spare_row(input int m, input int spare, input int w, input int b,
                             input bit value = 1'b1);
  sram_spare_row_stuck(m, spare, w, b, value);
  mem_model.add_spare_fault(m, '{mb_tlm_pkg::REP_SPARE_ROW, spare, w, b, value});
endtask

task automatic rep_spare_col(input int m, input int spare, input int a, input bit value = 1'b1);
  sram_spare_col_stuck(m, spare, a, value);
  mem_model.add_spare_fault(m, '{mb_tlm_pkg::REP_SPARE_COL, spare, a, 0, value});
endtask

task automatic rep_link_fault(input int k, input bit value);
  rep_link_stuck(k, value);
  mem_model.link_on = 1'b1;
  mem_model.link_mem = k;
  mem_model.link_value = value;
endtask

task automatic rep_link_clear();
  rep_link_release();
  mem_model.link_on = 1'b0;
endtask

// RUNS
// The log is cleared before every run, because the specification does not
// say whether a run start clears it.
task automatic rep_log_clear();
  wr(MBI_LOG_STAT, 32'h0000_0100);
endtask

// rep_time(what, took): the run's length against the model's bounds
task automatic rep_time(input string what, input longint unsigned took, input bit polled = 1'b0);
  longint unsigned low;
  longint unsigned high;
  low = mem_model.run_ops();
  high = low + mem_model.run_slack() + (polled ? 2 * MEM_POLL_CYCLES : 0);
  figure({what, "_cycles"}, took);
  check(took + mem_model.marches * REP_LANE * mb_tlm_pkg::MEM_GAP_CYCLES >= low && took <= high,
        $sformatf("%s: the run took %0d cycles, model %0d to %0d", what, took, low, high));
endtask

// rep_post(what): keyed POST of the MEM stage alone
task automatic rep_post(input string what, input logic [4:0] stages = 5'b00100);
  bit done;
  longint unsigned took;
  tlm.stg_en = stages;
  seq_configure();
  for (int m = 0; m < MB_NMEM; m++) mem_destructive[m] = mem_model.mem_en[m];
  mem_model.run_destructive();
  mem_model.print_flow(what);
  rep_log_clear();
  rep_mark();
  post_start_key();
  wait_post_done(mem_model.run_ops() + mem_model.run_slack() + 20_000, done);
  check(done, {what, ": POST did not finish"});
  took = post_done_cycle - post_start_cycle;
  rep_time(what, took);
  mem_model.stage(tlm, 32'(took));
  tlm.post();
  mem_model.events(tlm);
  check_eq({what, ": post_pass_o"}, post_pass, tlm.post_pass);
  check_bank(what);
  clocks(8);
  tlm.reg_status = tlm.reg_status & 8'h03;
endtask

// rep_sw_run(what): keyed software March run with the repair flow
task automatic rep_sw_run(input string what);
  longint unsigned took;
  for (int m = 0; m < MB_NMEM; m++) mem_destructive[m] = mem_model.mem_en[m];
  mem_model.run_destructive();
  mem_model.print_flow(what);
  wr(REG_STATUS, 32'h0000_00FF);
  tlm.reg_status = '0;
  rep_log_clear();
  rep_mark();
  run_key(MB_TGT_MBIST);
  mem_wait_idle(mem_model.run_ops() + mem_model.run_slack() + 20_000, what, took);
  rep_time(what, took, 1'b1);
  tlm.reg_status[ST_SW_DONE] = 1'b1;
  if (mem_model.status != MB_ST_PASS) tlm.reg_status[ST_SW_FAIL] = 1'b1;
  mem_model.events(tlm);
endtask

// CHECKS
task automatic rep_check_file(input string what);
  rd_check(REP_STATE, mem_model.state_reg(), '1, {what, ": STATE"});
  for (int m = 0; m < 16; m++) begin
    logic [41:0] word;
    word = (m < MB_NMEM) ? mem_model.file_word[m] : '0;
    rd_check(REP_ROWS0 + 16'(8 * m), mb_tlm_pkg::rep_rows_reg(word), '1, $sformatf(
             "%s: ROWS%0d", what, m));
    rd_check(REP_COLS0 + 16'(8 * m), mb_tlm_pkg::rep_cols_reg(word), '1, $sformatf(
             "%s: COLS%0d", what, m));
  end
endtask

task automatic rep_check_macros(input string what);
  for (int m = 0; m < MB_NMEM; m++) begin
    tb_checks++;
    if (sram_rep_word(m) !== mem_model.active[m]) begin
      fail($sformatf("%s: memory %0d repairs%s, expected%s", what, m, mb_tlm_pkg::rep_word_text(
                     sram_rep_word(m)), mb_tlm_pkg::rep_word_text(mem_model.active[m])));
    end
  end
endtask

// rep_check(what): engine result, log, file, macros, chain traffic and faults
task automatic rep_check(input string what);
  mem_check_result(what);
  rep_check_file(what);
  rd_check(REP_STATUS, mem_model.status_reg(), '1, {what, ": rep STATUS"});
  rd_check(REP_CTRL, mem_model.ctrl_reg(), '1, {what, ": rep CTRL"});
  rep_check_macros(what);
  check_eq({what, ": rep_upd_o pulses"}, rep_updates - rep_updates_base, mem_model.updates);
  // The loader may shift once more after the mismatch it stops on.
  if (mem_model.chain_fault)
    check(rep_shifts - rep_shifts_base >= mem_model.shift_count &&
            rep_shifts - rep_shifts_base <= mem_model.shift_count + 1, $sformatf(
          "%s: %0d rep_shift_o cycles, the chain fault needs %0d", what,
          rep_shifts - rep_shifts_base, mem_model.shift_count));
  else
    check_eq({what, ": rep_shift_o cycles"}, rep_shifts - rep_shifts_base, mem_model.shift_count);
  check_eq({what, ": irq_o"}, irq, mem_model.irq() || (tlm.flt_status & rep_flt_irq_en) != 0);
endtask

// rep_expect(what, m, state, word): one memory's solution as the case intends
task automatic rep_expect(input string what, input int m, input logic [1:0] state,
                          input logic [41:0] word);
  check(mem_model.file_state[m] == state && mem_model.file_word[m] == word, $sformatf(
        "%s: the model gives memory %0d state %0d%s, the case intends state %0d%s", what, m,
        mem_model.file_state[m], mb_tlm_pkg::rep_word_text(mem_model.file_word[m]), state,
        mb_tlm_pkg::rep_word_text(word)));
endtask

// ONE FAULT MAP IN ONE MEMORY, AS A POST
task automatic rep_map_case(input string what, input int m, input logic [41:0] word,
                            input bit software = 1'b0);
  check_eq({what, ": err_n_o before"}, err_n, 1'b1);
  err_falls = 0;
  if (software) rep_sw_run(what);
  else rep_post(what);
  rep_expect(what, m, MB_REP_REPAIRED, word);
  rep_check(what);
  check_eq({what, ": err_n_o falls"}, err_falls, 0);
endtask

// SINGLE CELL, ROW, COLUMN, WIDE WORD, CELL PAIRS
task automatic test_rep_maps();
  int m;
  m = (MB_NMEM > 4) ? 6 : 2;

  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h155, 41);
  rep_map_case("cell", m, mb_tlm_pkg::rep_word(12'h155 >> 3));

  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_region(m, 77 << 3, 12'hFF8, '1, 1'b0);
  rep_map_case("row", m, mb_tlm_pkg::rep_word(77));

  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_region(m, 0, 0, 64'(1) << 50, 1'b1);
  rep_map_case("column", m, mb_tlm_pkg::rep_word(-1, -1, 50), 1'b1);

  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h9A3, 2);
  rep_cell(m, 12'h9A3, 33);
  rep_cell(m, 12'h9A3, 60);
  rep_map_case("wide_word", m, mb_tlm_pkg::rep_word(12'h9A3 >> 3));

  // two cells of one row, then two of one column
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h480, 5);
  rep_cell(m, 12'h487, 9, 1'b0);
  rep_map_case("row_pair", m, mb_tlm_pkg::rep_word(12'h480 >> 3));

  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h100, 7);
  rep_cell(m, 12'hE01, 7, 1'b0);
  rep_map_case("column_pair", m, mb_tlm_pkg::rep_word(-1, -1, 7));

  // two rows and two columns, all four spares
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h010, 1);
  rep_cell(m, 12'h010, 2);
  rep_cell(m, 12'h300, 20);
  rep_cell(m, 12'h700, 20);
  rep_cell(m, 12'hB00, 20);
  rep_cell(m, 12'h400, 40);
  rep_cell(m, 12'h800, 40);
  rep_cell(m, 12'hC00, 40);
  rep_cell(m, 12'hF08, 1);
  rep_cell(m, 12'hF08, 9);
  rep_map_case("all_spares", m, mb_tlm_pkg::rep_word(12'h010 >> 3, 12'hF08 >> 3, 20, 40));
endtask

// FAILS IN BACK-TO-BACK CYCLES
// Single-read elements put the fails of neighbouring words in adjacent
// cycles. Order 3 takes bit 3 on the first fail, so the next two fails in
// the following cycles must see it covered.
task automatic test_rep_back_to_back();
  int m;
  bit w[6];
  bit inv[6];
  m = (MB_NMEM > 4) ? 9 : 1;
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  mem_model.ucode_sel = 1'b1;
  w = '{1, 0, 0, 0, 0, 0};
  inv = '{0, 0, 0, 0, 0, 0};
  mem_model.ucode[0] = mb_tlm_pkg::mem_element(w, inv, 1, 0);
  w = '{0, 0, 0, 0, 0, 0};
  mem_model.ucode[1] = mb_tlm_pkg::mem_element(w, inv, 1, 0);
  w = '{1, 0, 0, 0, 0, 0};
  inv = '{1, 0, 0, 0, 0, 0};
  mem_model.ucode[2] = mb_tlm_pkg::mem_element(w, inv, 1, 1);
  w = '{0, 0, 0, 0, 0, 0};
  mem_model.ucode[3] = mb_tlm_pkg::mem_element(w, inv, 1, 1);
  for (int e = 4; e < 8; e++) mem_model.ucode[e] = '0;
  mem_model.ucode_len = 3;
  rep_config();
  rep_cell(m, 12'h007, 3);
  rep_cell(m, 12'h008, 3);
  rep_cell(m, 12'h009, 3);
  rep_cell(m, 12'h00A, 3, 1'b0);
  rep_map_case("back_to_back", m, mb_tlm_pkg::rep_word(-1, -1, 3));

  // a row taken in one cycle covers the next word of the same row
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  mem_model.ucode_sel = 1'b1;
  w = '{1, 0, 0, 0, 0, 0};
  inv = '{0, 0, 0, 0, 0, 0};
  mem_model.ucode[0] = mb_tlm_pkg::mem_element(w, inv, 1, 0);
  w = '{0, 0, 0, 0, 0, 0};
  mem_model.ucode[1] = mb_tlm_pkg::mem_element(w, inv, 1, 0);
  for (int e = 2; e < 8; e++) mem_model.ucode[e] = '0;
  mem_model.ucode_len = 1;
  rep_config();
  rep_cell(m, 12'h2F0, 11);
  rep_cell(m, 12'h2F1, 12);
  rep_cell(m, 12'h2F2, 13);
  rep_cell(m, 12'h2F3, 14);
  rep_map_case("back_to_back_row", m, mb_tlm_pkg::rep_word(12'h2F0 >> 3));
endtask

// MEMORIES ENDING BACK TO BACK IN A LANE
// The last read of one memory fails and the next memory fails on its
// first reads, so one solution must not leak into the other.
task automatic test_rep_lane_ends();
  int first;
  string what;
  what = "lane_ends";
  rep_begin();
  first = 0;
  mem_model.mem_en = '0;
  for (int g = 0; g < MB_NGRP; g++) begin
    mem_model.mem_en[g*REP_LANE+:2] = 2'b11;
    rep_cell(g * REP_LANE, 12'hFFF, 63 - g);
    rep_cell(g * REP_LANE + 1, 12'h000, g);
    rep_cell(g * REP_LANE + 1, 12'h000, g + 8);
    rep_cell(g * REP_LANE + 1, 12'h008, g);
  end
  rep_config();
  err_falls = 0;
  rep_post(what);
  for (int g = 0; g < MB_NGRP; g++) begin
    rep_expect(what, g * REP_LANE, MB_REP_REPAIRED, mb_tlm_pkg::rep_word(511));
    rep_expect(what, g * REP_LANE + 1, MB_REP_REPAIRED, mb_tlm_pkg::rep_word(0, 1));
  end
  check_eq({what, ": item is the count"}, mem_model.item, 2 * MB_NGRP);
  rep_check(what);
  check_eq({what, ": err_n_o falls"}, err_falls, 0);
endtask

// RP2: REPAIRABLE FAULTS KEEP THE ERROR OUTPUT HIGH, AN UNREPAIRABLE
// MEMORY RAISES ONE FATAL EVENT
task automatic test_rep_rp2();
  logic [31:0] data;
  int a;
  int b;
  int bad;
  a = 0;
  b = (MB_NMEM > 4) ? 13 : 3;
  bad = (MB_NMEM > 4) ? 10 : 2;

  rep_begin();
  mem_model.mem_en = 16'(1 << a) | 16'(1 << b);
  rep_config();
  rep_cell(a, 12'h321, 0);
  rep_cell(b, 12'h5A5, 17, 1'b0);
  rep_cell(b, 12'hA5A, 17);
  err_falls = 0;
  rep_post("rp2_repairable");
  rep_check("rp2_repairable");
  check_eq("rp2_repairable: err_n_o falls", err_falls, 0);
  check_eq("rp2_repairable: code", mem_model.code, MB_CODE_MEM_REPAIRED);
  check_eq("rp2_repairable: count", mem_model.item, 2);
  rd(FLT_COUNT0 + 16'(MB_SRC_MEM / 4 * 4), data);
  check_eq("rp2_repairable: MEM events", data[8*(MB_SRC_MEM%4)+:8], 0);

  // five cells on a diagonal need five spares
  rep_begin();
  mem_model.mem_en = 16'(1 << a) | 16'(1 << bad);
  rep_config();
  rep_cell(a, 12'h321, 0);
  for (int k = 0; k < 5; k++) rep_cell(bad, 12'h040 * (k + 1), 10 + k);
  err_falls = 0;
  rep_post("rp2_unrepairable");
  rep_expect("rp2_unrepairable", bad, MB_REP_UNREP, '0);
  rep_check("rp2_unrepairable");
  check_eq("rp2_unrepairable: err_n_o", err_n, 1'b0);
  check_eq("rp2_unrepairable: err_n_o falls", err_falls, 1);
  rd(FLT_COUNT0 + 16'(MB_SRC_MEM / 4 * 4), data);
  check_eq("rp2_unrepairable: MEM events", data[8*(MB_SRC_MEM%4)+:8], 1);
  rd_check(FLT_FIRST, {1'b1, 7'd0, 8'(bad), MB_CODE_MEM_UNREP, 4'd0, 4'(MB_SRC_MEM)}, '1,
           "rp2_unrepairable: flt FIRST");

  // Three failing memories as a software run. The highest ends first in
  // time, and the events still go in memory order.
  begin
    int first;
    int second;
    int spare;
    first = 1;
    second = (MB_NMEM > 4) ? 4 : 2;
    spare = (MB_NMEM > 4) ? 8 : 3;
    rep_begin();
    mem_model.mem_en = 16'(1 << first) | 16'(1 << second) | 16'(1 << spare);
    rep_config();
    for (int k = 0; k < 5; k++) rep_cell(first, 12'h101 * (k + 1), 20 + k);
    for (int k = 0; k < 5; k++) rep_cell(second, 12'h0C3 * (k + 1), 30 + k, 1'b0);
    rep_cell(spare, 12'h208, 7);
    rep_spare_row(spare, 0, 0, 0);
    rep_spare_row(spare, 1, 7, 63, 1'b0);
    rep_sw_run("rp2_three");
    rep_expect("rp2_three", first, MB_REP_UNREP, '0);
    rep_expect("rp2_three", second, MB_REP_UNREP, '0);
    rep_expect("rp2_three", spare, MB_REP_SPARE, mb_tlm_pkg::rep_word(-1, 12'h208 >> 3));
    rep_check("rp2_three");
    rd(FLT_COUNT0 + 16'(MB_SRC_MEM / 4 * 4), data);
    check_eq("rp2_three: MEM events", data[8*(MB_SRC_MEM%4)+:8], 3);
    rd_check(FLT_FIRST, {1'b1, 7'd0, 8'(first), MB_CODE_MEM_UNREP, 4'd0, 4'(MB_SRC_MEM)}, '1,
             "rp2_three: flt FIRST");
  end
endtask

// RP3: A STORED SOLUTION NEVER HIDES THE RAW ARRAY
// Six cells whose only cover within two rows and two columns is columns 4
// and 5 with row 40. Five cells cannot force all three spares.
task automatic test_rep_rp3();
  int m;
  m = (MB_NMEM > 4) ? 11 : 3;
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 10 << 3, 4);
  rep_cell(m, (20 << 3) + 2, 5);
  rep_post("rp3_first");
  rep_expect("rp3_first", m, MB_REP_REPAIRED, mb_tlm_pkg::rep_word(10, 20));
  rep_check("rp3_first");

  // new cells, then a warm reset keeps the file and the macros' repair
  rep_cell(m, (30 << 3) + 5, 4);
  rep_cell(m, 40 << 3, 9);
  rep_cell(m, (40 << 3) + 1, 10);
  rep_cell(m, (50 << 3) + 7, 5);
  warm_reset();
  mem_model.rep_warm_reset();
  rep_check_file("rp3_after_reset");
  rep_check_macros("rp3_after_reset");

  rep_config();
  begin
    mb_tlm_pkg::mem_log_entry_t cells[$];
    int addr[6] = '{10 << 3, (20 << 3) + 2, (30 << 3) + 5, 40 << 3, (40 << 3) + 1, (50 << 3) + 7};
    int bits[6] = '{4, 5, 4, 9, 10, 5};
    foreach (addr[i]) cells.push_back('{m, addr[i], 1, 0, 72'(1) << bits[i], 0});
    check(mb_tlm_pkg::rep_cover_exists(cells, 1, 2), "rp3: the map has no cover of one row and two columns");
    check(!mb_tlm_pkg::rep_cover_exists(cells, 2, 1) && !mb_tlm_pkg::rep_cover_exists(cells, 0, 2),
          "rp3: the map has a cover without columns 4 and 5");
  end
  rep_post("rp3_second");
  rep_expect("rp3_second", m, MB_REP_REPAIRED, mb_tlm_pkg::rep_word(40, -1, 4, 5));
  rep_check("rp3_second");
  check_eq("rp3_second: err_n_o", err_n, 1'b1);
endtask

// RP4: A DEFECTIVE SPARE ROW
// One bad cell takes spare row 0, whose own stuck cell fails the rerun.
// The retry retires row slot 0 and takes spare row 1.
task automatic test_rep_rp4();
  int m;
  logic [31:0] data;
  m = (MB_NMEM > 4) ? 5 : 1;

  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h6C4, 30);
  rep_spare_row(m, 0, 3, 12);
  err_falls = 0;
  rep_post("rp4_retry");
  rep_expect("rp4_retry", m, MB_REP_REPAIRED, mb_tlm_pkg::rep_word(-1, 12'h6C4 >> 3));
  check_eq("rp4_retry: retried", mem_model.retried[m], 1);
  check_eq("rp4_retry: loads", mem_model.loads, 4);
  rep_check("rp4_retry");
  check_eq("rp4_retry: err_n_o falls", err_falls, 0);

  // spare row 1 bad as well: the memory ends with a failed spare
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h6C4, 30);
  rep_spare_row(m, 0, 3, 12);
  rep_spare_row(m, 1, 6, 61, 1'b0);
  rep_post("rp4_spare");
  rep_expect("rp4_spare", m, MB_REP_SPARE, mb_tlm_pkg::rep_word(-1, 12'h6C4 >> 3));
  rep_check("rp4_spare");
  check_eq("rp4_spare: err_n_o", err_n, 1'b0);
  rd(FLT_COUNT0 + 16'(MB_SRC_MEM / 4 * 4), data);
  check_eq("rp4_spare: MEM events", data[8*(MB_SRC_MEM%4)+:8], 1);

  // a defective spare column retires column slot 0
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_region(m, 0, 0, 64'(1) << 22, 1'b0);
  rep_spare_col(m, 0, 12'h777, 1'b1);
  rep_post("rp4_column");
  rep_expect("rp4_column", m, MB_REP_REPAIRED, mb_tlm_pkg::rep_word(-1, -1, -1, 22));
  rep_check("rp4_column");
endtask

// RP5: A STUCK LINK IN THE CHAIN
// The first flow repairs two neighbours. With the link between them stuck,
// the next flow's load fails, no update pulses and the macros keep what
// they had.
task automatic test_rep_rp5();
  int k;
  k = (MB_NMEM > 4) ? 7 : 1;
  for (int value = 0; value < 2; value++) begin
    string what;
    what = $sformatf("rp5_stuck%0d", value);
    rep_begin();
    mem_model.mem_en = 16'(3 << k);
    rep_config();
    rep_cell(k, 12'h0C0, 1);
    rep_cell(k + 1, 12'h1C1, 2);
    rep_cell(k + 1, 12'h3C1, 2);
    rep_post({what, "_first"});
    rep_check({what, "_first"});

    rep_link_fault(k, value);
    mem_model.mem_en = (MB_NMEM > 4) ? 16'hFFFF : 16'h000F;
    mem_model.mem_en[k] = 1'b0;
    rep_config();
    rep_post(what);
    check_eq({what, ": chain fault"}, mem_model.chain_fault, 1);
    check_eq({what, ": no update"}, mem_model.updates, 0);
    check_eq({what, ": code"}, mem_model.code, MB_CODE_MEM_CHAIN);
    rep_check(what);
    check_eq({what, ": err_n_o"}, err_n, 1'b0);
    rep_link_clear();
  end

  // A link stuck at 0 passes the empty load of a full flow and fails the
  // load of the solutions, so the flow ends after the analysis with the
  // entries written and the macros empty.
  begin
    string what;
    what = "rp5_solution_load";
    rep_begin();
    rep_config();
    rep_cell(k, 12'h0C0, 1);
    rep_cell(k + 1, 12'h1C1, 2);
    rep_link_fault(k, 1'b0);
    rep_post(what);
    check_eq({what, ": loads"}, mem_model.loads, 2);
    check_eq({what, ": chain item"}, mem_model.chain_item, k + 1);
    rep_check(what);
    rep_link_clear();
  end
endtask

// CUTS AT EVERY STEP OF A FLOW WITH A RETRY
// A warm reset, the stop key or a rail out of its window ends the flow in
// one step. The cut load must not update, the entries already written
// stay, and a functional access at the first cycle after the cut waits
// and completes.
function automatic string rep_cut_name(input rep_cut_t kind);
  case (kind)
    REP_CUT_WARM: return "warm";
    REP_CUT_STOP: return "stop";
    default: return "supply";
  endcase
endfunction

// rep_cut_phase(m): the step the counters of memory m show, from the model
function automatic int rep_cut_phase(input int m, input longint unsigned shifts,
                                     input longint unsigned ops);
  int found;
  found = -1;
  foreach (mem_model.phases[i]) begin
    if (mem_model.phases[i].shifts_before <= shifts && mem_model.phases[i].ops_before[m] <= ops)
      found = i;
  end
  return found;
endfunction

// SUPPLY STOP INSIDE A LOAD
// Monitoring judges a rail only after 16 samples, far longer than a load
// pass, so a rail out of its window cannot be timed into one. A
// conversion timeout on rail 0 is the same supply stop and can: an
// uncut run of the same flow gives the cycles of the loads and of the
// rail 0 starts, the start before the target is dropped (a dead channel),
// and SUP_TIMEOUT is set so the timeout lands in the middle of the pass.
// Rail 1 is monitored next, which leaves time to revive rail 0 before its
// next start, so exactly one timeout is raised.
bit              rep_trace;
longint unsigned rep_trace_from;
longint unsigned rep_load_starts[$];
longint unsigned rep_rail0_starts[$];
logic            rep_shift_seen;

always @(posedge clk) begin
  if (rep_trace) begin
    if (rep_shift === 1'b1 && rep_shift_seen !== 1'b1) rep_load_starts.push_back(cycle - rep_trace_from);
    if (adc_start === 1'b1 && adc_chan === 3'd0) rep_rail0_starts.push_back(cycle - rep_trace_from);
  end
  rep_shift_seen <= rep_shift;
end

// rep_cut_setup(kind, m, other): the flow with a retry, before the key
task automatic rep_cut_setup(input rep_cut_t kind, input int m, input int other,
                             input bit two_rails);
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h2B2, 45);
  rep_spare_row(m, 0, 1, 3);
  mem_fill(other, 64'h0F1E_2D3C_4B5A_6978);
  tlm.stg_en = (kind == REP_CUT_SUPPLY) ? 5'b00101 : 5'b00100;
  if (kind == REP_CUT_SUPPLY) tlm.set_engine(MB_STG_SUP, MB_ST_PASS, MB_UNIT_SUP, MB_CODE_NONE, 8'd0, 1000);
  if (two_rails) wr(REP_SUP_ORDER, REP_SUP_TWO_RAILS);
  seq_configure();
  mem_model.run_destructive();
  mem_destructive[m] = 1'b1;
  rep_log_clear();
  rep_mark();
endtask

// rep_timeout_plan(target, pass, from_cycle, timeout): from an uncut run,
// the rail 0 start to drop and the SUP_TIMEOUT that ends in the pass
task automatic rep_timeout_plan(input int target, input int pass, output longint unsigned drop,
                                output longint unsigned previous, output int unsigned timeout);
  int load;
  longint unsigned middle;
  bit done;
  load = 0;
  for (int i = 0; i < target; i++) if (mem_model.phases[i].memories == 0) load++;
  rep_load_starts.delete();
  rep_rail0_starts.delete();
  rep_trace = 1'b1;
  post_start_key();
  rep_trace_from = post_start_cycle;
  wait_post_done(mem_model.run_ops() + mem_model.run_slack() + 40_000, done);
  rep_trace = 1'b0;
  check(done && rep_load_starts.size() > load, "supply plan: the uncut run did not finish its loads");
  drop = 0;
  previous = 0;
  timeout = 0;
  if (rep_load_starts.size() <= load) return;
  middle = rep_load_starts[load] + REP_CHAIN * pass + REP_CHAIN / 2;

  // the SUP stage's own 16 conversions of rail 0 are never dropped
  for (int i = 17; i < rep_rail0_starts.size(); i++) begin
    if (rep_rail0_starts[i] + 110 > middle) break;
    drop = rep_rail0_starts[i];
    previous = rep_rail0_starts[i-1];
  end
  timeout = 32'(middle - drop);
  figure("supply_plan_timeout_cycles", timeout);
  check(drop != 0 && timeout < 65_536, "supply plan: no rail 0 start to drop before the pass");
endtask

task automatic rep_cut_case(input rep_cut_t kind, input int target, input int pass);
  string what;
  int m;
  int other;
  int phase;
  bit done;
  longint unsigned shifts;
  longint unsigned ops;
  mb_tlm_pkg::rep_phase_t step;
  longint unsigned drop;
  longint unsigned previous;
  int unsigned timeout;
  bit in_load;
  m = (MB_NMEM > 4) ? 14 : 3;
  other = (MB_NMEM > 4) ? 2 : 0;

  rep_cut_setup(kind, m, other, 1'b0);
  step = mem_model.phases[target];
  in_load = step.memories == 0;
  what = $sformatf("cut_%s_%s%s", rep_cut_name(kind), mb_tlm_pkg::rep_phase_name(step.kind),
                   in_load ? $sformatf("_pass%0d", pass + 1) : "");
  if (kind == REP_CUT_SUPPLY && in_load) begin
    rep_cut_setup(kind, m, other, 1'b1);
    rep_timeout_plan(target, pass, drop, previous, timeout);
    rep_cut_setup(kind, m, other, 1'b1);
  end
  post_start_key();

  // the cut point
  if (kind == REP_CUT_SUPPLY && in_load) begin
    wr(REP_SUP_TIMEOUT, timeout);
    wait (cycle - post_start_cycle > previous);
    adc.dead[0] = 1'b1;
  end else if (in_load) begin
    wait (rep_shifts - rep_shifts_base >= step.shifts_before + REP_CHAIN * pass + REP_CHAIN / 2 ||
          post_done === 1'b1);
  end else begin
    wait (mem_test_ops[m] - rep_ops_base[m] >= step.ops_before[m] + 5_000 || post_done === 1'b1);
  end
  check(post_done !== 1'b1, {what, ": the run ended before the cut"});
  mem_fn_push(other, 1'b0, 12'h0A5);

  case (kind)
    REP_CUT_WARM: begin
      @(negedge clk);
      rst_n = 1'b0;
      clocks(6);
      @(negedge clk);
      rst_n = 1'b1;
      shifts = rep_shifts - rep_shifts_base;
      ops = mem_test_ops[m] - rep_ops_base[m];
      mem_model.stage(tlm, 100_000);
      tlm.post();
      tlm.interrupt(MB_STG_MEM, 1'b1);
      tlm.warm_reset();
      mem_model.rep_warm_reset();
      mem_sb_forget(m);
      mem_overwritten[m] = 1'b0;
      mem_destructive[m] = 1'b0;
      mem_fn_push(m, 1'b1, 12'h001, 64'h1234_5678_9ABC_DEF0);
      mem_fn_push(m, 1'b0, 12'h001);
      mem_fn_push(other, 1'b0, 12'h0A6);
      clocks(12);
    end
    REP_CUT_STOP: begin
      run_key(MB_TGT_POST, KEY_STOP);
      wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 400, done);
      check(done, {what, ": POST did not stop"});
      shifts = rep_shifts - rep_shifts_base;
      ops = mem_test_ops[m] - rep_ops_base[m];
      mem_model.stage(tlm, 100_000);
      tlm.post(MB_STG_MEM, MB_CODE_ABORT_KEY);
    end
    default: begin
      if (!in_load) adc.set_rail(0, REP_RAIL_HIGH, 0);
      wait_post_done(40_000, done);
      check(done, {what, ": POST did not stop on the supply"});
      shifts = rep_shifts - rep_shifts_base;
      ops = mem_test_ops[m] - rep_ops_base[m];
      adc.dead[0] = 1'b0;
      mem_model.stage(tlm, 100_000);
      tlm.post(MB_STG_MEM, MB_CODE_ABORT_SUPPLY);
      if (in_load) tlm.flt_event(MB_SRC_SUP, MB_CODE_SUP_ADC_TO, 8'd0);
      else tlm.flt_event(MB_SRC_SUP, MB_CODE_SUP_HIGH, 8'd0);
      adc.set_rail(0, REP_RAIL_NOMINAL, 0);
    end
  endcase

  // the file and the macros as they stood in the cut step
  phase = rep_cut_phase(m, shifts, ops);
  figure({what, "_shifts"}, shifts);
  figure({what, "_test_ops"}, ops);
  check_eq({what, ": step cut"}, phase, target);
  if (phase < 0) phase = 0;
  step = mem_model.phases[phase];
  foreach (mem_model.file_word[k]) begin
    mem_model.file_word[k]  = step.file_word[k];
    mem_model.file_state[k] = step.file_state[k];
    mem_model.active[k]     = step.active[k];
  end
  mem_model.updates = 0;
  for (int i = 0; i < phase; i++) if (mem_model.phases[i].memories == 0) mem_model.updates++;
  mem_model.st_repaired = 1'b0;
  if (kind != REP_CUT_WARM) begin
    mem_sb_forget(m);
    mem_overwritten[m] = 1'b0;
    mem_destructive[m] = 1'b0;
    mem_fn_push(m, 1'b1, 12'h001, 64'h1234_5678_9ABC_DEF0);
    mem_fn_push(m, 1'b0, 12'h001);
  end
  mem_fn_drain(2_000, what);
  clocks(8);

  check_bank(what);
  check_flt(what);
  rep_check_file(what);
  rep_check_macros(what);
  check_eq({what, ": rep_upd_o pulses"}, rep_updates - rep_updates_base, mem_model.updates);
  rd_check(REP_STATUS, 32'h0, 32'h0000_0103, {what, ": rep STATUS"});
endtask

task automatic rep_cut_all(input rep_cut_t kind);
  for (int target = 0; target < 8; target++) begin
    bit load;
    load = !(target inside {1, 3, 5, 7});
    // In the small build the empty load's first pass ends before monitoring
    // has started a conversion that could be dropped for it.
    if (kind == REP_CUT_SUPPLY && target == 0 && BUILD == 1) begin
      note("no supply stop in the first pass of the empty load in the small build");
      rep_cut_case(kind, target, 1);
      continue;
    end
    rep_cut_case(kind, target, 0);
    if (load) rep_cut_case(kind, target, 1);
  end
endtask

task automatic test_rep_cut_warm();
  rep_cut_all(REP_CUT_WARM);
endtask

task automatic test_rep_cut_stop();
  rep_cut_all(REP_CUT_STOP);
endtask

task automatic test_rep_cut_supply();
  rep_cut_all(REP_CUT_SUPPLY);
endtask

// FUNCTIONAL REQUESTS DURING A LOAD
// A memory under test is held through every load of its run, and any other
// memory only around the update pulse. Back-to-back requests to another
// memory run on while the chain shifts and wait at the update.
int unsigned rep_shift_accepts[MB_NMEM];

always @(posedge clk) begin
  for (int k = 0; k < MB_NMEM; k++) begin
    if (rep_shift === 1'b1 && fn_valid[k] === 1'b1 && fn_ready[k] === 1'b1) begin
      rep_shift_accepts[k] <= rep_shift_accepts[k] + 1;
    end
  end
end

// rep_fn_stream(m, count, what): writes and reads with no gap, until every
// answer of memory m is back
task automatic rep_fn_stream(input int m, input int count, input string what);
  int unsigned waited;
  for (int i = 0; i < count; i++) begin
    if (i % 2 == 0) mem_fn_push(m, 1'b1, 12'h300 + i % 64, {$urandom, $urandom}, {$urandom, $urandom});
    else mem_fn_push(m, 1'b0, 12'h300 + (i / 2) % 64);
  end
  waited = 0;
  while ((mem_fn_queue[m].size() != 0 || mem_fn_reads[m].size() != 0) && waited < 2 * count + 100) begin
    @(posedge clk);
    waited++;
  end
  check(mem_fn_queue[m].size() == 0 && mem_fn_reads[m].size() == 0, $sformatf(
        "%s: memory %0d still holds %0d requests and %0d reads", what, m, mem_fn_queue[m].size(),
        mem_fn_reads[m].size()));
endtask

task automatic rep_fn_clear();
  foreach (rep_shift_accepts[k]) rep_shift_accepts[k] = 0;
  foreach (mem_fn_wait_mem[k]) mem_fn_wait_mem[k] = 0;
endtask

task automatic test_rep_fn_load();
  int m;
  int other;
  int count;
  string what;
  what = "fn_load";
  m = (MB_NMEM > 4) ? 4 : 0;
  other = (MB_NMEM > 4) ? 12 : 2;
  count = 2 * REP_CHAIN + 64;  // from the first shift to beyond the update
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h111, 11);
  mem_fill(other, 64'hC3C3_3C3C_A5A5_5A5A);
  tlm.stg_en = 5'b00100;
  seq_configure();
  mem_model.run_destructive();
  rep_mark();
  rep_fn_clear();
  mem_destructive[m] = 1'b1;
  post_start_key();

  // the empty load, with a read of the memory under test that waits for its March
  wait (rep_shift === 1'b1);
  mem_fn_push(m, 1'b0, 12'h222);
  rep_fn_stream(other, count, {what, "_empty_load"});

  // the load of the solution
  wait (rep_shifts - rep_shifts_base > 2 * REP_CHAIN);
  rep_fn_stream(other, count, {what, "_load"});
  check_eq({what, ": requests to the memory under test taken while shifting"},
           rep_shift_accepts[m], 0);
  check(rep_shift_accepts[other] >= 2 * REP_CHAIN, $sformatf(
        "%s: only %0d requests to memory %0d taken while shifting", what,
        rep_shift_accepts[other], other));
  check_eq({what, ": longest wait of memory not under test"}, mem_fn_wait_mem[other],
           mem_model.fn_load_wait(other));
  figure("fn_load_wait_max_cycles", mem_fn_wait_mem[other]);
  begin
    bit done;
    wait_post_done(mem_model.run_ops() + mem_model.run_slack() + 20_000, done);
    check(done, {what, ": POST did not finish"});
  end
  mem_fn_drain(100, {what, "_under_test"});
  mem_model.stage(tlm, 100_000);
  tlm.post();
  mem_model.events(tlm);
  check_bank(what);
  clocks(8);
  tlm.reg_status = tlm.reg_status & 8'h03;
  rep_check(what);
  mem_compare_macro(other, what);

  // a repair-load run tests no memory, so both are held only at the update
  rep_fn_clear();
  fork
    rep_load_run({what, "_run"});
    begin
      wait (rep_shift === 1'b1);
      fork
        rep_fn_stream(m, count, {what, "_run"});
        rep_fn_stream(other, count, {what, "_run"});
      join
    end
  join
  rep_check({what, "_run"});
  for (int i = 0; i < 2; i++) begin
    int k;
    k = (i == 0) ? m : other;
    check(rep_shift_accepts[k] >= REP_CHAIN, $sformatf(
          "%s_run: only %0d requests to memory %0d taken while shifting", what,
          rep_shift_accepts[k], k));
    check_eq($sformatf("%s_run: longest wait of memory %0d", what, k), mem_fn_wait_mem[k],
             mem_model.fn_load_wait(k));
  end
  figure("fn_load_run_wait_max_cycles", mem_fn_wait_mem[other]);
  check_flt(what);
  mem_compare_macro(other, {what, "_run"});
endtask

// REPAIR-LOAD RUN FROM SOFTWARE'S SOLUTIONS
task automatic rep_write_entry(input int m, input logic [41:0] word, input bit busy = 1'b0);
  wr(REP_ROWS0 + 16'(8 * m), mb_tlm_pkg::rep_rows_reg(word));
  mem_model.sw_write_rows(m, mb_tlm_pkg::rep_rows_reg(word), busy);
  wr(REP_COLS0 + 16'(8 * m), mb_tlm_pkg::rep_cols_reg(word));
  mem_model.sw_write_cols(m, mb_tlm_pkg::rep_cols_reg(word), busy);
endtask

task automatic rep_load_run(input string what);
  longint unsigned took;
  mem_model.run_repair_load();
  wr(REG_STATUS, 32'h0000_00FF);
  tlm.reg_status = '0;
  rep_log_clear();
  rep_mark();
  run_key(MB_TGT_REPLOAD);
  mem_wait_idle(mem_model.run_ops() + mem_model.run_slack() + 2_000, what, took);
  rep_time(what, took, 1'b1);
  tlm.reg_status[ST_SW_DONE] = 1'b1;
  if (mem_model.status != MB_ST_PASS) tlm.reg_status[ST_SW_FAIL] = 1'b1;
  mem_model.events(tlm);
endtask

task automatic test_rep_load_run();
  logic [31:0] state;
  rep_begin();
  state = '0;
  for (int m = 0; m < MB_NMEM; m++) begin
    logic [41:0] word;
    word = mb_tlm_pkg::rep_word((m % 3 == 0) ? 100 + m : -1, (m % 2 == 0) ? 4095 - m : -1,
                                (m % 4 == 1) ? m : -1, (m % 5 != 0) ? 63 - m : -1);
    rep_write_entry(m, word);
    state[2*m+:2] = (word != 0) ? MB_REP_REPAIRED : MB_REP_NONE;
  end
  wr(REP_STATE, state);
  mem_model.sw_write_state(state, 1'b0);
  rep_write_entry(MB_NMEM < 16 ? MB_NMEM : 15, (MB_NMEM < 16) ? mb_tlm_pkg::rep_word(5) :
                  mem_model.file_word[15]);
  rep_check_file("load_run_written");
  rep_load_run("load_run");
  rep_check("load_run");
  check_eq("load_run: result", mem_model.result_word(), {9'd0, MB_ST_PASS, MB_UNIT_MBIST, 16'd0});

  // a memory's faults stay hidden behind the loaded spares
  mem_model.mem_en = (MB_NMEM > 4) ? 16'h0008 : 16'h0001;
  mem_model.en = 1'b0;
  rep_config();
  rep_cell(MB_NMEM > 4 ? 3 : 0, 12'((100 + (MB_NMEM > 4 ? 3 : 0)) << 3), 17);
  mem_model.run_destructive();
  mem_sw_run("load_run_hidden");
  mem_check_result("load_run_hidden");

  // a stop key and a warm reset in the middle of a repair-load run: no
  // update, the macros keep their words
  for (int cut = 0; cut < 2; cut++) begin
    string what;
    logic [31:0] data;
    what = cut ? "load_run_warm" : "load_run_stop";
    rep_write_entry(0, mb_tlm_pkg::rep_word(11 + cut, 22, 33, 44));
    rep_log_clear();
    rep_mark();
    run_key(MB_TGT_REPLOAD);
    wait (rep_shifts - rep_shifts_base >= REP_CHAIN + REP_CHAIN / 2);
    if (cut) begin
      @(negedge clk);
      rst_n = 1'b0;
      clocks(6);
      @(negedge clk);
      rst_n = 1'b1;
      tlm.warm_reset();
      mem_model.rep_warm_reset();
      mem_model.st_chain_fault = 1'b0;
      mem_fn_push(0, 1'b0, 12'h058);
      mem_fn_drain(500, what);
    end else begin
      run_key(MB_TGT_MBIST, KEY_STOP);
      clocks(20);
      rd(MBI_RESULT, data);
      check_eq({what, ": RESULT status"}, data[22:20], MB_ST_ABORTED);
    end
    clocks(8);
    rep_check_file(what);
    check_eq({what, ": rep_upd_o pulses"}, rep_updates - rep_updates_base, 0);
    rep_check_macros(what);
    rd_check(REP_STATUS, 32'h0, 32'h0000_0100, {what, ": rep STATUS.BUSY"});
    check_flt(what);
  end

  // the same run through a stuck link
  rep_link_fault(MB_NMEM / 2, 1'b0);
  rep_load_run("load_run_chain");
  rep_check("load_run_chain");
  check_eq("load_run_chain: code", mem_model.code, MB_CODE_MEM_CHAIN);
  rep_link_clear();
endtask

// REPAIR LOAD WITH BAD MICROCODE
// rep_bad_ucode_file(first): a repaired entry for every memory, rows from first
task automatic rep_bad_ucode_file(input int first);
  logic [31:0] state;
  state = '0;
  for (int m = 0; m < MB_NMEM; m++) begin
    rep_write_entry(m, mb_tlm_pkg::rep_word(first + 7 * m, -1, (first + m) % 64, -1));
    state[2*m+:2] = MB_REP_REPAIRED;
  end
  wr(REP_STATE, state);
  mem_model.sw_write_state(state, 1'b0);
endtask

// rep_cfg_events(what, count): the MB_SRC_MEM_CFG count of the fault collector
task automatic rep_cfg_events(input string what, input int count);
  int events;
  flt_count(MB_SRC_MEM_CFG, events);
  check_eq({what, ": MEM_CFG events"}, events, count);
endtask

// rep_bad_ucode_load(what, events): a repair-load run that must load,
// update and pass with no configuration event
task automatic rep_bad_ucode_load(input string what, input int events);
  check(!mem_model.program_valid(), {what, ": the microcode is meant to be bad"});
  rep_load_run(what);
  rep_check(what);
  check_eq({what, ": result"}, mem_model.result_word(), {9'd0, MB_ST_PASS, MB_UNIT_MBIST, 16'd0});
  check_eq({what, ": modelled updates"}, mem_model.updates, 1);
  rep_cfg_events(what, events);
endtask

task automatic test_rep_load_bad_ucode();
  rep_begin();
  err_falls = 0;
  rep_flt_irq_en = 16'h1 << MB_SRC_MEM_CFG;
  wr(FLT_IRQ_EN, {16'd0, rep_flt_irq_en});
  flt_first_empty();
  rep_bad_ucode_file(20);

  // one element of no operation
  mem_model.ucode_sel = 1'b1;
  mem_model.ucode_len = 0;
  mem_model.ucode[0] = 32'h0;
  rep_config();
  rep_bad_ucode_load("bad_ucode_empty", 0);

  // an operation count of seven in the third element
  mem_model.ucode_len = 2;
  mem_model.ucode[0] = mb_tlm_pkg::mem_march_c_element(0);
  mem_model.ucode[1] = mb_tlm_pkg::mem_march_c_element(1);
  mem_model.ucode[2] = 32'h0001_7002;
  rep_config();
  rep_bad_ucode_file(100);
  rep_bad_ucode_load("bad_ucode_seven", 0);

  // the software March stops at its configuration check
  rep_sw_run("bad_ucode_march");
  rep_check("bad_ucode_march");
  check_eq("bad_ucode_march: result", mem_model.result_word(), {
           9'd0, MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_CFG, 8'hFF});
  rep_cfg_events("bad_ucode_march", 1);
  check_eq("bad_ucode_march: irq_o", irq, 1'b1);

  // a load with the same program after it
  wr(FLT_STATUS, 32'h1 << MB_SRC_MEM_CFG);
  tlm.flt_clear(16'h1 << MB_SRC_MEM_CFG);
  flt_first_empty();
  rep_bad_ucode_file(300);
  rep_bad_ucode_load("bad_ucode_after_march", 1);

  // The configuration check ends the MEM stage of a POST three cycles after
  // its start, before the empty load, so no load runs and the file keeps its
  // entries.
  wr(REG_STATUS, 32'h0000_00FF);
  tlm.reg_status = '0;
  rep_log_clear();
  rep_mark();
  mem_post("bad_ucode_post");
  rep_check("bad_ucode_post");
  check_eq("bad_ucode_post: result", mem_model.result_word(), {
           9'd0, MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_CFG, 8'hFF});
  rep_cfg_events("bad_ucode_post", 2);
  check_eq("bad_ucode_post: err_n_o falls", err_falls, 0);
endtask

// SOFTWARE WRITES TO THE FILE DURING AND AFTER A FLOW
task automatic test_rep_sw_writes();
  int m;
  logic [31:0] data;
  string what;
  what = "sw_writes";
  m = (MB_NMEM > 4) ? 8 : 1;
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'hCC0, 60);
  tlm.stg_en = 5'b00100;
  seq_configure();
  mem_model.run_destructive();
  rep_mark();
  mem_destructive[m] = 1'b1;
  post_start_key();
  clocks(2_000);
  rd(REP_STATUS, data);
  check_eq({what, ": BUSY during the flow"}, data[REP_BUSY_BIT], 1'b1);
  rd(REP_STATUS, data);
  wr(REP_ROWS0 + 16'(8 * m), 32'h0000_1FFF);
  wr(REP_COLS0 + 16'(8 * m), 32'h0000_FFFF);
  wr(REP_STATE, 32'hFFFF_FFFF);
  mem_model.st_wr_refused = 1'b1;
  begin
    bit done;
    wait_post_done(mem_model.run_ops() + mem_model.run_slack() + 20_000, done);
    check(done, {what, ": POST did not finish"});
  end
  mem_model.stage(tlm, 100_000);
  tlm.post();
  mem_model.events(tlm);
  check_bank(what);
  clocks(8);
  tlm.reg_status = tlm.reg_status & 8'h03;
  rep_check(what);

  // once idle, software's writes are taken
  wr(REP_STATUS, 32'h0000_0004);
  mem_model.st_wr_refused = 1'b0;
  rep_write_entry(m, mb_tlm_pkg::rep_word(-1, 7, 8, -1));
  wr(REP_STATE, 32'(MB_REP_SPARE) << (2 * m));
  mem_model.sw_write_state(32'(MB_REP_SPARE) << (2 * m), 1'b0);
  rep_check_file({what, "_after"});
  rd_check(REP_STATUS, mem_model.status_reg(), '1, {what, "_after: rep STATUS"});
  rep_check_macros({what, "_after"});
endtask

// TRANSPARENT RUN ON A REPAIRED MEMORY
task automatic test_rep_transparent();
  int m;
  logic [63:0] original[4096];
  if (BUILD == 1) begin
    check(1'b1, "no transparent mode in the small build");
    return;
  end
  m = 9;
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h404, 4);
  rep_cell(m, 12'h808, 8);
  rep_cell(m, 12'hC0C, 8);
  rep_post("transparent_flow");
  rep_check("transparent_flow");

  // functional contents through the repair, then the transparent element
  mem_destructive[m] = 1'b0;
  mem_fill_random(m);
  for (int a = 0; a < 4096; a++) mem_model.words[m][a] = mem_sb[m][a];
  mem_command(MEM_CMD_COPY, m);
  foreach (original[a]) original[a] = mem_view[a];
  wr(MBI_TR_MEM, m);
  wr(MBI_TR_ADDR, 0);
  wr(MBI_TR_WORDS, 4096);
  mem_model.run_transparent(m, 0, 4096);
  mem_model.clear_flow();
  rep_log_clear();
  rep_mark();
  mem_sw_run("transparent_repaired", 1'b1);
  mem_check_result("transparent_repaired");
  check_eq("transparent_repaired: no load", rep_shifts - rep_shifts_base, 0);
  mem_command(MEM_CMD_COPY, m);
  begin
    int wrong;
    wrong = 0;
    foreach (original[a]) if (mem_view[a] !== original[a]) wrong++;
    check_eq("transparent_repaired: words changed", wrong, 0);
  end
  rep_check_macros("transparent_repaired");

  // slices of the scheduler over the same memory, one window of 1,024 words;
  // a functional read first ends the invariance checker's episode of the
  // destructive flow
  mem_fn_push(m, 1'b0, 12'h000);
  mem_fn_drain(200, "transparent_slice: read before the slices");
  rep_mark();
  wr(SCHED_ITEM_EN, 32'(1) << (mb_tlm_pkg::RTS_FIRST_MEM_ITEM + m));
  wr(SCHED_MEM_WORDS, 32'd1024);
  run_key(MB_TGT_SCHED);
  clocks(3);
  rts_window(1'b1);
  clocks(1024 * mb_tlm_pkg::MEM_TR_WORD_CYCLES + 2_000);
  rts_window(1'b0);
  clocks(200);
  run_key(MB_TGT_SCHED, KEY_STOP);
  clocks(20);
  begin
    logic [31:0] data;
    int wrong;
    rd(SCHED_SLICES, data);
    figure("transparent_slices", data);
    check(data != 0, "transparent_slice: no slice ran");
    rd(SCHED_LAST, data);
    note($sformatf("transparent_slice: LAST 0x%08h", data));
    mem_command(MEM_CMD_COPY, m);
    wrong = 0;
    foreach (original[a]) if (mem_view[a] !== original[a]) wrong++;
    check_eq("transparent_slice: words changed", wrong, 0);
  end
  check_eq("transparent_slice: no load", rep_shifts - rep_shifts_base, 0);
  rd_check(MBI_LOG_STAT, 32'h0, 32'h0000_001F, "transparent_slice: no miscompare logged");
  check_flt("transparent_slice");
  rep_check_macros("transparent_slice");
`ifndef MB_TB_GATE
  check_eq("transparent_slice: slice episodes that changed memory", dut.u_tb_mem_inv_chk.violations, 0);
`endif
endtask

// STATUS.REPAIRED, THE INTERRUPT AND W1C
task automatic test_rep_irq();
  int m;
  m = (MB_NMEM > 4) ? 15 : 3;
  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  mem_model.irq_en = 1'b1;
  rep_config();
  rep_cell(m, 12'h0F0, 0);
  check_eq("irq: irq_o before", irq, 1'b0);
  rep_post("irq");
  rep_check("irq");
  check_eq("irq: irq_o", irq, 1'b1);

  // the enable masks the output, W1C clears the bit
  wr(REP_CTRL, 32'h1);
  mem_model.irq_en = 1'b0;
  clocks(2);
  check_eq("irq: masked", irq, 1'b0);
  wr(REP_CTRL, 32'h3);
  mem_model.irq_en = 1'b1;
  clocks(2);
  check_eq("irq: unmasked", irq, 1'b1);
  wr(REP_STATUS, 32'h0000_0002);
  rd_check(REP_STATUS, mem_model.status_reg(), '1, "irq: W1C of another bit");
  wr(REP_STATUS, 32'h0000_0001);
  mem_model.st_repaired = 1'b0;
  rd_check(REP_STATUS, mem_model.status_reg(), '1, "irq: after W1C");
  clocks(2);
  check_eq("irq: irq_o after W1C", irq, 1'b0);

  // a clean flow sets nothing
  mem_clear_faults();
  rep_post("irq_clean");
  rep_check("irq_clean");
  check_eq("irq_clean: irq_o", irq, 1'b0);
endtask

// STOP KEY ACROSS THE END OF A REPAIRING FLOW
// A reference run dates done from the first shift by irq_o on SW_DONE. The
// sweep runs keep SW_DONE masked, so any irq_o there is STATUS.REPAIRED.
localparam int REP_STOP_BEFORE = 6;

longint rep_stop_shift;  // first rep_shift_o cycle of the latest run
logic   rep_stop_prev_shift;

always @(posedge clk) begin
  if (rep_shift === 1'b1 && rep_stop_prev_shift !== 1'b1 && rep_stop_shift < 0)
    rep_stop_shift <= cycle;
  rep_stop_prev_shift <= rep_shift;
end

// rep_stop_start(what): software March with repair, up to its first shift
task automatic rep_stop_start(input string what);
  int unsigned waited;
  for (int m = 0; m < MB_NMEM; m++) mem_destructive[m] = mem_model.mem_en[m];
  mem_model.run_destructive();
  wr(REG_STATUS, 32'h0000_00FF);
  tlm.reg_status = '0;
  rep_log_clear();
  rep_mark();
  rep_stop_shift = -1;
  irq_rise_cycle = -1;
  run_key(MB_TGT_MBIST);
  waited = 0;
  while (rep_stop_shift < 0 && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  check(rep_stop_shift >= 0, {what, ": no shift of the empty load"});
endtask

// rep_stop_end(what, took): waits for the run's end and notes SW_DONE and SW_FAIL
task automatic rep_stop_end(input string what, output longint unsigned took);
  mem_wait_idle(mem_model.run_ops() + mem_model.run_slack() + 20_000, what, took);
  clocks(8);
  tlm.reg_status[ST_SW_DONE] = 1'b1;
  if (mem_model.status != MB_ST_PASS) tlm.reg_status[ST_SW_FAIL] = 1'b1;
  mem_model.events(tlm);
endtask

task automatic test_rep_repaired_stop();
  int m;
  longint span;
  longint unsigned took;
  int aborted;
  int kept;
  m = (MB_NMEM > 4) ? 15 : 3;

  rep_begin();
  mem_model.mem_en = 16'(1 << m);
  rep_config();
  rep_cell(m, 12'h0F0, 0);
  stop_key_calibrate();

  // reference run with the repair interrupt masked
  wr(REG_IRQ_EN, 32'h1 << ST_SW_DONE);
  rep_stop_start("repaired_stop_reference");
  rep_stop_end("repaired_stop_reference", took);
  rep_time("repaired_stop_reference", took, 1'b1);
  rep_expect("repaired_stop_reference", m, MB_REP_REPAIRED, mb_tlm_pkg::rep_word(12'h0F0 >> 3));
  check_eq("repaired_stop_reference: model result", mem_model.result_word(), {
           9'd0, MB_ST_PASS, MB_UNIT_MBIST, MB_CODE_MEM_REPAIRED, 8'd1});
  check(irq_rise_cycle > rep_stop_shift, "repaired_stop_reference: no irq_o on SW_DONE");
  span = irq_rise_cycle - SW_DONE_TO_IRQ - rep_stop_shift;
  figure("repaired_stop_shift_to_done_cycles", span);
  wr(REG_IRQ_EN, 32'h0);
  clocks(2);
  rep_check("repaired_stop_reference");
  check_eq("repaired_stop_reference: test accesses", mem_test_ops[m] - rep_ops_base[m],
           mem_model.ops_count[m]);

  // the repair interrupt alone from here on
  wr(REP_STATUS, 32'h0000_0001);
  mem_model.st_repaired = 1'b0;
  mem_model.irq_en = 1'b1;
  wr(REP_CTRL, mem_model.ctrl_reg());
  clocks(2);
  check_eq("repaired_stop: irq_o before the sweep", irq, 1'b0);

  aborted = 0;
  kept = 0;
  for (int offset = -REP_STOP_BEFORE; offset <= 1; offset++) begin
    string what;
    longint done;
    bit finished;
    what = $sformatf("repaired_stop done %0d", offset);
    rep_stop_start(what);
    done = rep_stop_shift + span;
    stop_key_at(MB_TGT_MBIST, done + offset, what);
    finished = (offset >= 0);

    // an abort up to the cycle before done keeps the entries, with no repair flag
    if (!finished) begin
      mem_model.status = MB_ST_ABORTED;
      mem_model.code = MB_CODE_NONE;
      mem_model.item = 8'd0;
      mem_model.st_repaired = 1'b0;
    end
    rep_stop_end(what, took);
    rep_check(what);
    if (finished) begin
      kept++;
      check_eq({what, ": test accesses"}, mem_test_ops[m] - rep_ops_base[m],
               mem_model.ops_count[m]);
      check_eq({what, ": done to irq_o"}, 32'(irq_rise_cycle - done), 1);
    end else begin
      aborted++;
      check(irq_rise_cycle < 0, $sformatf("%s: irq_o rose %0d cycles after the reference done",
                                          what, irq_rise_cycle - done));
    end

    wr(REP_STATUS, 32'h0000_0001);
    mem_model.st_repaired = 1'b0;
  end
  figure("repaired_stop_aborted", aborted);
  figure("repaired_stop_kept", kept);
  check_eq("repaired_stop: stops that gave ABORTED", aborted, REP_STOP_BEFORE);
endtask
