// WINDOW 10 REGISTERS
localparam logic [15:0] W10_CTRL = 16'hA000;
localparam logic [15:0] W10_STATUS = 16'hA004;
localparam logic [15:0] W10_STATE = 16'hA008;
localparam logic [15:0] W10_ROWS0 = 16'hA100;  // ROWS of memory m at 0xA100 + 8m, COLS 4 above

localparam int W10_ST_REPAIRED = 0;
localparam int W10_ST_CHAIN_FAULT = 1;
localparam int W10_ST_WR_REFUSED = 2;
localparam int W10_ST_BUSY = 8;

localparam int REP_RANDOM_LIMIT = 1_500_000;  // cycles of one flow, far above the worst case

// CASE FILE
typedef struct {
  int          mem;
  int          addr;
  int          mask;
  logic [63:0] bits;
  bit          value;
  string       kind;
} rep_region_t;

typedef struct {
  int state;
  int spares;   // -1 when no repair fits
  int cells;
  int retired;  // slot retired by the retry: 0 and 1 rows, 2 and 3 columns, -1 none
} rep_verdict_t;

typedef struct {
  int mem;
  bit column;
  int slot;
  int addr;  // word in the row for a spare row
  int bit_index;
  bit value;
} rep_spare_cell_t;

rep_region_t     rep_regions [$];
rep_spare_cell_t rep_spare_cells[$];
rep_verdict_t rep_verdicts[MB_NMEM];
logic [ 2:0]  rep_result_status;
logic [ 7:0]  rep_result_code;
logic [ 7:0]  rep_result_item;

// rep_read_case(path): faults, per-memory verdicts and the run's result
task automatic rep_read_case(input string path);
  int fd;
  int build;
  int fields;
  int verdicts;
  bit result_seen;
  string line;
  string key;
  rep_regions.delete();
  rep_spare_cells.delete();
  foreach (rep_verdicts[m]) rep_verdicts[m] = '{-1, -1, 0, -1};
  build = -1;
  verdicts = 0;
  result_seen = 1'b0;
  fd = $fopen(path, "r");
  check(fd != 0, {"cannot open the repair case ", path});
  if (fd == 0) return;
  while (!$feof(
      fd
  )) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(line, "%s", key) != 1) continue;
    if (key == "build") begin
      void'($sscanf(line, "%s %d", key, build));
    end else if (key == "fault") begin
      rep_region_t region;
      int value;
      fields = $sscanf(line, "%s %d %h %h %h %d %s", key, region.mem, region.addr, region.mask,
                       region.bits, value, region.kind);
      region.value = value[0];
      check(fields == 7 && region.mem < MB_NMEM, {"bad fault line: ", line});
      if (fields == 7 && region.mem < MB_NMEM) rep_regions.push_back(region);
    end else if (key == "memory") begin
      int m;
      rep_verdict_t verdict;
      verdict.retired = -1;
      fields = $sscanf(line, "%s %d %d %d %d", key, m, verdict.state, verdict.spares,
                       verdict.cells);
      check(fields == 5 && m < MB_NMEM, {"bad memory line: ", line});
      if (fields == 5 && m < MB_NMEM) begin
        rep_verdicts[m] = verdict;
        verdicts++;
      end
    end else if (key == "spare") begin
      rep_spare_cell_t spare;
      string kind;
      int value;
      fields = $sscanf(line, "%s %d %s %d %h %d %d", key, spare.mem, kind, spare.slot, spare.addr,
                       spare.bit_index, value);
      spare.column = kind == "col";
      spare.value = value[0];
      check(fields == 7 && spare.mem < MB_NMEM && (kind == "row" || kind == "col"), {
            "bad spare line: ", line});
      if (fields == 7 && spare.mem < MB_NMEM) rep_spare_cells.push_back(spare);
    end else if (key == "retire") begin
      int m;
      int slot;
      fields = $sscanf(line, "%s %d %d", key, m, slot);
      check(fields == 3 && m < MB_NMEM, {"bad retire line: ", line});
      if (fields == 3 && m < MB_NMEM) rep_verdicts[m].retired = slot;
    end else if (key == "result") begin
      int status;
      int code;
      int item;
      fields = $sscanf(line, "%s %d %h %d", key, status, code, item);
      check(fields == 4, {"bad result line: ", line});
      rep_result_status = 3'(status);
      rep_result_code = 8'(code);
      rep_result_item = 8'(item);
      result_seen = 1'b1;
    end
  end
  $fclose(fd);
  check_eq({path, ": build"}, build, BUILD);
  check_eq({path, ": memory verdicts"}, verdicts, MB_NMEM);
  check(result_seen, {path, ": no result line"});
endtask

// REPAIR WORDS
function automatic logic [41:0] rep_word_of(input logic [31:0] rows, input logic [31:0] cols);
  return {cols[15], cols[14:8], cols[7], cols[6:0], rows[28], rows[27:16], rows[12], rows[11:0]};
endfunction

function automatic int rep_spares_of(input logic [41:0] word);
  return int'(word[MB_REP_ROW0+12]) + int'(word[MB_REP_ROW1+12]) + int'(word[MB_REP_COL0+7]) +
      int'(word[MB_REP_COL1+7]);
endfunction

// rep_uncovered(region, word): failing cells of the region left by the repair
function automatic int rep_uncovered(input rep_region_t region, input logic [41:0] word);
  logic [63:0] columns;
  int left;
  columns = '0;
  if (word[MB_REP_COL0+7] && word[MB_REP_COL0+:7] < 64) columns[6'(word[MB_REP_COL0+:7])] = 1'b1;
  if (word[MB_REP_COL1+7] && word[MB_REP_COL1+:7] < 64) columns[6'(word[MB_REP_COL1+:7])] = 1'b1;
  left = 0;
  for (int a = 0; a < 4096; a++) begin
    int row;
    if ((a & region.mask) != region.addr) continue;
    row = a >> MB_MEM_CW;
    if (word[MB_REP_ROW0+12] && int'(word[MB_REP_ROW0+:12]) == row) continue;
    if (word[MB_REP_ROW1+12] && int'(word[MB_REP_ROW1+:12]) == row) continue;
    left += $countones(region.bits & ~columns);
  end
  return left;
endfunction

function automatic int rep_slot_enable(input int slot);
  case (slot)
    0: return MB_REP_ROW0 + MB_REP_ROW_W;
    1: return MB_REP_ROW1 + MB_REP_ROW_W;
    2: return MB_REP_COL0 + MB_REP_BIT_W;
    default: return MB_REP_COL1 + MB_REP_BIT_W;
  endcase
endfunction

// FUNCTIONAL CHECK OF A REPAIRED MEMORY
// Every faulty address first reads the background that March C- leaves
// (unless the memory was left alone since the last check), and then takes
// random data and gives it back.
function automatic void rep_fault_addresses(input int m, ref int addrs[$]);
  addrs.delete();
  foreach (rep_regions[i]) begin
    if (rep_regions[i].mem != m) continue;
    if (rep_regions[i].mask == 12'hFFF) begin
      addrs.push_back(rep_regions[i].addr);
    end else if (rep_regions[i].mask == 0) begin
      addrs.push_back(0);
      addrs.push_back(4095);
      repeat (6) addrs.push_back($urandom_range(4095));
    end else begin
      for (int w = 0; w < 8; w++) addrs.push_back(rep_regions[i].addr | w);
    end
  end
endfunction

task automatic rep_functional_check(input int m, input string what, input int bg = 0,
                                    input bit fresh = 1'b1);
  int addrs[$];
  mem_sb_forget(m);
  rep_fault_addresses(m, addrs);
  if (fresh) begin
    foreach (addrs[i]) begin
      mem_sb_set(m, addrs[i], mb_tlm_pkg::mem_background(bg, addrs[i]));
      mem_fn_push(m, 1'b0, addrs[i]);
    end
  end
  foreach (addrs[i]) begin
    mem_fn_push(m, 1'b1, addrs[i], {$urandom, $urandom}, '1, $urandom_range(2));
    mem_fn_push(m, 1'b0, addrs[i], '0, '0, $urandom_range(2));
    if ($urandom_range(1)) mem_fn_push(m, 1'b1, addrs[i], {$urandom, $urandom}, {$urandom, $urandom});
    mem_fn_push(m, 1'b0, addrs[i]);
  end
  mem_fn_drain(20 * addrs.size() + 200, what);
endtask

// SET-UP AND FLOW
logic [41:0] rep_file_words [MB_NMEM];  // solution file after the latest flow
logic [ 1:0] rep_file_states[MB_NMEM];
bit          rep_irq_en;

task automatic rep_case_begin(input string path);
  int repaired;
  int unrepairable;
  mem_begin();
  rep_read_case(path);
  repaired = 0;
  unrepairable = 0;
  foreach (rep_verdicts[m]) begin
    if (rep_verdicts[m].state == MB_REP_REPAIRED) repaired++;
    if (rep_verdicts[m].state == MB_REP_UNREP) unrepairable++;
  end
  foreach (rep_regions[i]) begin
    sram_stuck_region(rep_regions[i].mem, rep_regions[i].addr, rep_regions[i].mask,
                      rep_regions[i].bits, rep_regions[i].value);
  end
  foreach (rep_spare_cells[i]) begin
    if (rep_spare_cells[i].column) begin
      sram_spare_col_stuck(rep_spare_cells[i].mem, rep_spare_cells[i].slot,
                           rep_spare_cells[i].addr, rep_spare_cells[i].value);
    end else begin
      sram_spare_row_stuck(rep_spare_cells[i].mem, rep_spare_cells[i].slot,
                           rep_spare_cells[i].addr, rep_spare_cells[i].bit_index,
                           rep_spare_cells[i].value);
    end
  end
  note($sformatf("%s: %0d fault regions, %0d faulty spare cells, %0d memories to repair, %0d unrepairable",
                 path, rep_regions.size(), rep_spare_cells.size(), repaired, unrepairable));

  // interrupt on a repair in every other run
  rep_irq_en = 1'($urandom_range(1));
  if (rep_irq_en) wr(W10_CTRL, 32'h3);
  rd_check(W10_CTRL, rep_irq_en ? 32'h3 : 32'h1, '1, "window 10 CTRL");
endtask

// rep_flow(what, mem_en, tested, ctrl): a software MBIST with repair on,
// checked against the verdicts of the tested memories. Untested memories
// must keep their file entries and their macros' repair.
task automatic rep_flow(input string what, input logic [15:0] mem_en,
                        input logic [31:0] ctrl = 32'h50, input logic [15:0] skipped = '0);
  logic [31:0] data;
  logic [31:0] rows;
  logic [31:0] cols;
  logic [41:0] kept_words[MB_NMEM];
  logic [ 1:0] kept_states[MB_NMEM];
  logic [ 2:0] status;
  logic [ 7:0] code;
  logic [ 7:0] item;
  longint unsigned from;
  int unsigned checker_updates;
  int repaired;
  int unrepairable;  // memories that end in MB_REP_UNREP or MB_REP_SPARE
  int spare_failed;
  int retried;
  int retried_took;
  int loads;
  int checked;
  int bg;

  kept_words = rep_file_words;
  kept_states = rep_file_states;
  bg = int'(ctrl[3:2]);
  wr(MBI_CTRL, ctrl);
  wr(MBI_MEM_EN, {16'd0, mem_en});

  // expected result, from the result table
  repaired = 0;
  unrepairable = 0;
  spare_failed = 0;
  retried = 0;
  retried_took = 0;
  status = MB_ST_PASS;
  code = MB_CODE_NONE;
  item = 8'd0;
  for (int m = MB_NMEM - 1; m >= 0; m--) begin
    if (!mem_en[m] || skipped[m]) continue;
    if (rep_verdicts[m].state == MB_REP_REPAIRED) repaired++;
    if (rep_verdicts[m].state == MB_REP_SPARE) spare_failed++;
    if (rep_verdicts[m].retired >= 0) begin
      retried++;
      if (rep_verdicts[m].state inside {MB_REP_REPAIRED, MB_REP_SPARE}) retried_took++;
    end
    if (rep_verdicts[m].state inside {MB_REP_UNREP, MB_REP_SPARE}) begin
      unrepairable++;
      item = 8'(m);
      code = (rep_verdicts[m].state == MB_REP_UNREP) ? MB_CODE_MEM_UNREP : MB_CODE_MEM_SPARE;
    end
  end
  if (unrepairable != 0) begin
    status = MB_ST_FAIL;
  end else if (skipped != 0) begin
    status = MB_ST_FAIL;
    code = MB_CODE_MEM_BUDGET;
    for (int m = MB_NMEM - 1; m >= 0; m--) if (skipped[m]) item = 8'(m);
  end else if (repaired != 0) begin
    code = MB_CODE_MEM_REPAIRED;
    item = 8'(repaired);
  end
  if (mem_en == 16'((1 << MB_NMEM) - 1) && skipped == 0) begin
    check_eq({what, ": result of the case file"}, {rep_result_status, rep_result_code,
                                                    rep_result_item}, {status, code, item});
  end

  // run
  rep_count_clear();
  checker_updates = 0;
`ifndef MB_TB_GATE
  checker_updates = dut.u_tb_rep_chain_chk.updates;
`endif
  err_falls = 0;
  wr(REG_STATUS, 32'h0000_00FF);
  wr(W10_STATUS, 32'h0000_0007);
  wr(FLT_STATUS, 32'h0000_FFFF);
  wr(FLT_CTRL, 32'h1);
  wr(FLT_FIRST, 32'h8000_0000);
  run_key(MB_TGT_MBIST);
  from = cycle;

  // In the first load the flow is busy and refuses a file write.
  clocks(MEM_POLL_CYCLES);
  rd(W10_STATUS, data);
  check_eq({what, ": STATUS.BUSY in the first load"}, data[W10_ST_BUSY], 1'b1);
  begin
    int m;
    m = $urandom_range(MB_NMEM - 1);
    wr(W10_ROWS0 + 16'(8 * m), $urandom);
    wr(W10_ROWS0 + 16'(8 * m + 4), $urandom);
    wr(W10_STATE, $urandom);
  end

  do begin
    clocks(MEM_POLL_CYCLES);
    rd(REG_STATUS, data);
  end while (data[ST_SW_DONE] !== 1'b1 && cycle - from < REP_RANDOM_LIMIT);
  check(data[ST_SW_DONE] === 1'b1, $sformatf("%s: the repair flow did not end within %0d cycles",
                                             what, REP_RANDOM_LIMIT));
  figure({what, "_flow_cycles"}, cycle - from);
  figure({what, "_updates"}, rep_updates);
  clocks(8);

  // result
  check_eq({what, ": SW_FAIL"}, data[ST_SW_FAIL], status != MB_ST_PASS);
  rd_check(MBI_RESULT, {9'd0, status, MB_UNIT_MBIST, code, item}, '1, {what, ": RESULT"});
  rd(W10_STATUS, data);
  // A flow whose only repair failed again is left open.
  if (repaired != 0 || spare_failed == 0) begin
    check_eq({what, ": window 10 STATUS.REPAIRED"}, data[W10_ST_REPAIRED], repaired != 0);
  end
  check_eq({what, ": window 10 STATUS.CHAIN_FAULT"}, data[W10_ST_CHAIN_FAULT], 1'b0);
  check_eq({what, ": window 10 STATUS.WR_REFUSED"}, data[W10_ST_WR_REFUSED], 1'b1);
  check_eq({what, ": window 10 STATUS.BUSY"}, data[W10_ST_BUSY], 1'b0);

  // One load before the March and one more when a memory took spares. A
  // retry loads twice more, but the second of these may be left out when
  // no retried memory took spares again.
  loads = (repaired != 0 || retried != 0) ? 2 : 1;
  if (retried != 0) loads = 4;
  if (retried != 0 && retried_took == 0 && rep_updates == 3) loads = 3;
  check_eq({what, ": repair updates"}, rep_updates, loads);
  check_eq({what, ": repair shifts"}, rep_shifts, loads * 2 * 42 * MB_NMEM);

  // solution file against the brute-force verdicts
  rd(W10_STATE, data);
  for (int m = 0; m < MB_NMEM; m++) begin
    string name;
    name = $sformatf("%s: memory %0d", what, m);
    rep_file_states[m] = data[2*m+:2];
    rd(W10_ROWS0 + 16'(8 * m), rows);
    rd(W10_ROWS0 + 16'(8 * m + 4), cols);
    rep_file_words[m] = rep_word_of(rows, cols);
    check_eq({name, ": ROWS reserved bits"}, rows & ~32'h1FFF_1FFF, 0);
    check_eq({name, ": COLS reserved bits"}, cols & ~32'h0000_FFFF, 0);
    if (!mem_en[m]) begin
      check_eq({name, ": STATE of an untested memory"}, rep_file_states[m], kept_states[m]);
      check(rep_file_words[m] === kept_words[m], $sformatf(
            "%s: untested memory's word %h, was %h", name, rep_file_words[m], kept_words[m]));
    end else if (skipped[m]) begin
      check_eq({name, ": STATE of a skipped memory"}, rep_file_states[m], MB_REP_NONE);
      check_eq({name, ": spares of a skipped memory"}, rep_spares_of(rep_file_words[m]), 0);
    end else begin
      check_eq({name, ": STATE"}, rep_file_states[m], rep_verdicts[m].state);
      if (rep_verdicts[m].state == MB_REP_REPAIRED) begin
        check_eq({name, ": spares used"}, rep_spares_of(rep_file_words[m]),
                 rep_verdicts[m].spares);
        if (rep_verdicts[m].retired >= 0) begin
          check_eq({name, ": retired slot in use"}, rep_file_words[m][rep_slot_enable(
                   rep_verdicts[m].retired)], 1'b0);
        end
      end else if (rep_verdicts[m].state != MB_REP_SPARE) begin
        check_eq({name, ": ROWS of an entry without repair"}, rows, 0);
        check_eq({name, ": COLS of an entry without repair"}, cols, 0);
      end
    end

    // The entry of a memory whose spare failed again need not be the word
    // its macro holds.
    if (rep_file_states[m] != MB_REP_SPARE) begin
      check(sram_rep_word(m) === rep_file_words[m], $sformatf(
            "%s: macro repair word %h, solution file %h", name, sram_rep_word(m),
            rep_file_words[m]));
    end
  end

  // entries beyond the build's memories
  if (MB_NMEM < 16) check_eq({what, ": STATE beyond the last memory"}, data >> (2 * MB_NMEM), 0);
  for (int m = MB_NMEM; m < 16; m++) begin
    rd_check(W10_ROWS0 + 16'(8 * m), 0, '1, $sformatf("%s: ROWS%0d", what, m));
    rd_check(W10_ROWS0 + 16'(8 * m + 4), 0, '1, $sformatf("%s: COLS%0d", what, m));
  end

  // every injected cell of a repaired memory is replaced
  checked = 0;
  foreach (rep_regions[i]) begin
    int m;
    int left;
    m = rep_regions[i].mem;
    if (rep_file_states[m] != MB_REP_REPAIRED) continue;
    left = rep_uncovered(rep_regions[i], rep_file_words[m]);
    checked++;
    check(left == 0, $sformatf("%s: memory %0d: %0d cells of %s %03h/%03h bits %h left by %h",
                               what, m, left, rep_regions[i].kind, rep_regions[i].addr,
                               rep_regions[i].mask, rep_regions[i].bits, rep_file_words[m]));
  end
  figure({what, "_regions_covered"}, checked);

  // error output, fault collector and interrupt
  rd(FLT_STATUS, data);
  if (unrepairable == 0) begin
    check(err_falls == 0, {what, ": err_n_o fell in a run that repaired every memory"});
    check_eq({what, ": flt STATUS"}, data & 32'hFFFF, skipped != 0 ? 32'(1 << MB_SRC_MEM_CFG) : 0);
    if (skipped != 0) begin
      rd_check(FLT_FIRST, {1'b1, 7'd0, item, MB_CODE_MEM_BUDGET, 4'd0, 4'(MB_SRC_MEM_CFG)}, '1, {
               what, ": flt FIRST"});
    end
    check_eq({what, ": irq_o"}, irq, rep_irq_en && repaired != 0);
    if (rep_irq_en && repaired != 0) begin
      wr(W10_STATUS, 32'h1 << W10_ST_REPAIRED);
      clocks(3);
      check_eq({what, ": irq_o after STATUS.REPAIRED is cleared"}, irq, 1'b0);
    end
  end else begin
    logic [31:0] first;
    logic [7:0] first_code;
    check(err_n === 1'b0, {what, ": err_n_o high after a run with an unrepairable memory"});
    check_eq({what, ": flt STATUS.MEM"}, data[MB_SRC_MEM], 1'b1);
    rd(FLT_COUNT0 + 16'(4 * (MB_SRC_MEM / 4)), data);
    check_eq({what, ": MEM events"}, data[8*(MB_SRC_MEM%4)+:8], unrepairable);
    rd(FLT_FIRST, first);
    first_code = (rep_verdicts[int'(first[19:16])].state == MB_REP_SPARE) ? MB_CODE_MEM_SPARE :
        MB_CODE_MEM_UNREP;
    // a budget skip may come first
    if (first[3:0] == 4'(MB_SRC_MEM_CFG)) begin
      check(first[31] && first[15:8] == MB_CODE_MEM_BUDGET && skipped[first[19:16]], $sformatf(
            "%s: flt FIRST %h is not the event of a skipped memory", what, first));
    end else begin
      check(first[31] && first[3:0] == 4'(MB_SRC_MEM) && first[15:8] == first_code &&
            rep_verdicts[int'(first[19:16])].state inside {MB_REP_UNREP, MB_REP_SPARE} &&
            mem_en[first[19:16]] && !skipped[first[19:16]], $sformatf(
            "%s: flt FIRST %h is not the event of an unrepairable memory", what, first));
    end
  end

  // functional traffic through the repairs
  checked = 0;
  for (int m = 0; m < MB_NMEM; m++) begin
    if (rep_file_states[m] != MB_REP_REPAIRED) continue;
    rep_functional_check(m, $sformatf("%s: memory %0d through its repair", what, m), bg,
                         mem_en[m]);
    checked++;
  end
  figure({what, "_memories_read_back"}, checked);

`ifndef MB_TB_GATE
  check_eq({what, ": chain checker violations"}, dut.u_tb_rep_chain_chk.violations, 0);
  check_eq({what, ": updates seen by the chain checker"},
           dut.u_tb_rep_chain_chk.updates - checker_updates, rep_updates);
`endif
endtask

function automatic string rep_case_path();
  string path;
  if (!$value$plusargs("REP_CASE=%s", path)) begin
    path = $sformatf("dv/tests/cases/repair/%0s_%0d.txt", BUILD == 1 ? "small" : "large", seed);
  end
  return path;
endfunction

// TESTS
// rep_random: every memory, the reset configuration. In the large build a
// software transparent run then tests the lowest repaired memory whole,
// through its repair and without a load, and the words written by the
// functional check must read back unchanged.
task automatic test_rep_random();
  int addrs[$];
  int m;
  rep_case_begin(rep_case_path());
  rep_flow("rep_random", 16'((1 << MB_NMEM) - 1));
  if (BUILD == 1) return;
  m = -1;
  for (int k = MB_NMEM - 1; k >= 0; k--) if (rep_file_states[k] == MB_REP_REPAIRED) m = k;
  if (m < 0) return;
  wr(MBI_TR_MEM, m);
  wr(MBI_TR_ADDR, 0);
  wr(MBI_TR_WORDS, 4096);
  rep_start(MB_TGT_MBIST, 6'b000001);
  rep_wait_run("rep_transparent");
  rd_check(MBI_RESULT, {9'd0, MB_ST_PASS, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0}, '1,
           "transparent run of a repaired memory: RESULT");
  rd_check(MBI_TR_NEXT, 0, '1, "transparent run of a repaired memory: TR_NEXT");
  check_eq("transparent run of a repaired memory: updates", rep_updates, 0);
  check(sram_rep_word(m) === rep_file_words[m], "transparent run changed the macro's repair");
  rep_fault_addresses(m, addrs);
  foreach (addrs[i]) mem_fn_push(m, 1'b0, addrs[i]);
  mem_fn_drain(20 * addrs.size() + 200, "reads after the transparent run");
endtask

// rep_random_order: the same maps with the row field stepping fastest and
// another background, so the analyzers see the fails in another order
task automatic test_rep_random_order();
  int bg;
  bg = 1 + $urandom_range(2);
  rep_case_begin(rep_case_path());
  rep_flow("rep_random_order", 16'((1 << MB_NMEM) - 1), 32'h50 | 32'(bg << 2) | 32'h2);
endtask

// rep_random_spares: maps whose memories have faulty spare rows or columns,
// so that the rerun fails, a slot is retired and the retry ends repaired,
// unrepairable or with a faulty spare
task automatic test_rep_random_spares();
  rep_case_begin(rep_case_path());
  rep_flow("rep_random_spares", 16'((1 << MB_NMEM) - 1));
endtask

// STUCK LINK OF THE REPAIR CHAIN
// Every bit of the second pass leaves the chain through the stuck link, so
// the first mismatch is the first bit sent that differs from the stuck
// value, and its memory is the highest one whose word holds such a bit.
function automatic int rep_chain_item(input bit value, input logic [41:0] words[MB_NMEM]);
  for (int m = MB_NMEM - 1; m >= 0; m--) if (words[m] !== {42{value}}) return m;
  return -1;
endfunction

// rep_wait_run(what): a started software run to SW_DONE
task automatic rep_wait_run(input string what);
  logic [31:0] data;
  longint unsigned from;
  from = cycle;
  do begin
    clocks(MEM_POLL_CYCLES);
    rd(REG_STATUS, data);
  end while (data[ST_SW_DONE] !== 1'b1 && cycle - from < REP_RANDOM_LIMIT);
  check(data[ST_SW_DONE] === 1'b1, {what, ": the run did not end"});
  figure({what, "_cycles"}, cycle - from);
  clocks(8);
endtask

task automatic rep_start(input logic [3:0] target, input logic [5:0] mode = '0);
  rep_count_clear();
  wr(REG_STATUS, 32'h0000_00FF);
  wr(W10_STATUS, 32'h0000_0007);
  wr(FLT_STATUS, 32'h0000_FFFF);
  wr(FLT_FIRST, 32'h8000_0000);
  run_key(target, MB_KEY_START, mode);
endtask

// rep_check_chain_fault(what, item, macros): the result of a run cut by
// the chain and the macros' words, which the failed load must not change
task automatic rep_check_chain_fault(input string what, input int item,
                                     input logic [41:0] macros[MB_NMEM], input int updates = 0);
  logic [31:0] data;
  rd_check(MBI_RESULT, {9'd0, MB_ST_FAIL, MB_UNIT_MBIST, MB_CODE_MEM_CHAIN, 8'(item)}, '1, {
           what, ": RESULT"});
  rd(REG_STATUS, data);
  check_eq({what, ": SW_FAIL"}, data[ST_SW_FAIL], 1'b1);
  rd(W10_STATUS, data);
  check_eq({what, ": STATUS.CHAIN_FAULT"}, data[W10_ST_CHAIN_FAULT], 1'b1);
  check_eq({what, ": STATUS.BUSY"}, data[W10_ST_BUSY], 1'b0);
  check_eq({what, ": updates"}, rep_updates, updates);
  for (int m = 0; m < MB_NMEM; m++) begin
    check(sram_rep_word(m) === macros[m], $sformatf("%s: memory %0d holds %h, kept %h", what, m,
                                                     sram_rep_word(m), macros[m]));
  end
  rd_check(FLT_FIRST, {1'b1, 7'd0, 8'(item), MB_CODE_MEM_CHAIN, 4'd0, 4'(MB_SRC_MEM)}, '1, {
           what, ": flt FIRST"});
  check(err_n === 1'b0, {what, ": err_n_o high after a chain fault"});
endtask

// rep_random_link: after a flow that repairs its memories, one random link
// of the chain is held at 0 or 1. A repair-load run and a software MBIST
// must end in a chain fault, with the item the load's first mismatch gives
// and every macro keeping the repair of its last complete load. Once the
// link is released a repair-load run restores the file to the macros.
task automatic test_rep_random_link();
  logic [41:0] macros[MB_NMEM];
  logic [41:0] file[MB_NMEM];
  logic [31:0] data;
  logic [31:0] rows;
  logic [31:0] cols;
  int link;
  bit value;
  int item;
  int repaired;
  string what;

  rep_case_begin(rep_case_path());
  rep_flow("rep_link_flow", 16'((1 << MB_NMEM) - 1));
  for (int m = 0; m < MB_NMEM; m++) macros[m] = sram_rep_word(m);
  link = $urandom_range(MB_NMEM) - 1;
  value = 1'($urandom_range(1));
  note($sformatf("link after memory %0d held at %0b", link, value));
  rep_link_stuck(link, value);

  // repair-load run of the file as it stands
  what = "rep_link_load";
  item = rep_chain_item(value, rep_file_words);
  check(item >= 0, {what, ": no bit of the file differs from the stuck value"});
  rep_start(MB_TGT_REPLOAD);
  rep_wait_run(what);
  rep_check_chain_fault(what, item, macros);

  // Software MBIST. A link at 1 breaks the first load, of empty words. A
  // link at 0 lets that load through and breaks the load of the solutions.
  what = "rep_link_mbist";
  repaired = 0;
  foreach (rep_verdicts[m]) if (rep_verdicts[m].state == MB_REP_REPAIRED) repaired++;
  if (!value) check(repaired != 0, {what, ": the case repairs nothing, so no load can fail"});
  rep_start(MB_TGT_MBIST);
  rep_wait_run(what);
  if (value) begin
    for (int m = 0; m < MB_NMEM; m++) file[m] = '0;
    rep_check_chain_fault(what, MB_NMEM - 1, macros);
  end else begin
    for (int m = 0; m < MB_NMEM; m++) begin
      macros[m] = '0;
      file[m] = '0;
      if (rep_verdicts[m].state == MB_REP_REPAIRED) file[m] = rep_file_words[m];
    end
    rep_check_chain_fault(what, rep_chain_item(1'b0, file), macros, 1);
  end

  // the file: entries emptied by the first load, and solutions written
  // by the March when that load went through
  rd(W10_STATE, data);
  for (int m = 0; m < MB_NMEM; m++) begin
    rd(W10_ROWS0 + 16'(8 * m), rows);
    rd(W10_ROWS0 + 16'(8 * m + 4), cols);
    if (value) begin
      check_eq($sformatf("%s: memory %0d STATE", what, m), data[2*m+:2], MB_REP_NONE);
      check(rep_word_of(rows, cols) === '0, $sformatf("%s: memory %0d word not emptied", what, m));
    end else begin
      check_eq($sformatf("%s: memory %0d STATE", what, m), data[2*m+:2], rep_verdicts[m].state);
      check_eq($sformatf("%s: memory %0d spares", what, m), rep_spares_of(rep_word_of(rows, cols)),
               rep_verdicts[m].state == MB_REP_REPAIRED ? rep_verdicts[m].spares : 0);
    end
    file[m] = rep_word_of(rows, cols);
  end

  // released: a repair-load run brings the file to the macros
  what = "rep_link_released";
  rep_link_release();
  rep_start(MB_TGT_REPLOAD);
  rep_wait_run(what);
  rd_check(MBI_RESULT, {9'd0, MB_ST_PASS, MB_UNIT_MBIST, MB_CODE_NONE, 8'd0}, '1, {what,
                                                                                   ": RESULT"});
  check_eq({what, ": updates"}, rep_updates, 1);
  for (int m = 0; m < MB_NMEM; m++) begin
    check(sram_rep_word(m) === file[m], $sformatf("%s: memory %0d holds %h, file %h", what, m,
                                                   sram_rep_word(m), file[m]));
  end
`ifndef MB_TB_GATE
  check_eq({what, ": chain checker violations"}, dut.u_tb_rep_chain_chk.violations, 0);
`endif
endtask

// rep_random_budget: one memory heavier than the budget and random weights
// for the others, so lanes wait for each other between their steps. The
// heavy memory is skipped and never analyzed.
task automatic test_rep_random_budget();
  logic [31:0] weights[2];
  int heavy;
  rep_case_begin(rep_case_path());
  heavy = $urandom_range(MB_NMEM - 1);
  weights = '{0, 0};
  for (int m = 0; m < MB_NMEM; m++) begin
    weights[m/8][4*(m%8)+:4] = (m == heavy) ? 4'd4 : 4'($urandom_range(3));
  end
  wr(MBI_BUDGET, 3);
  wr(MBI_WEIGHT0, weights[0]);
  if (MB_NMEM > 8) wr(MBI_WEIGHT1, weights[1]);
  note($sformatf("memory %0d skipped, weights %h %h", heavy, weights[1], weights[0]));
  rep_flow("rep_random_budget", 16'((1 << MB_NMEM) - 1), 32'h50, 16'(1 << heavy));
endtask

// rep_random_subset: a second flow on some memories, faults kept. The
// tested ones are analyzed afresh on the raw array, the others keep their
// entries and repairs. Unrepairable memories are always tested again, so
// an old entry never decides the result.
task automatic test_rep_random_subset();
  logic [15:0] subset;
  rep_case_begin(rep_case_path());
  rep_flow("rep_subset_all", 16'((1 << MB_NMEM) - 1));
  subset = 16'($urandom) & 16'((1 << MB_NMEM) - 1);
  for (int m = 0; m < MB_NMEM; m++) if (rep_verdicts[m].state == MB_REP_UNREP) subset[m] = 1'b1;
  if (subset == 0) subset = 16'h1;
  note($sformatf("second flow on memories %h", subset));

  // Traffic to the untested memories runs on while the chain shifts, waits
  // only at the updates and is answered from the repaired words.
  mem_fn_wait_max = 0;
  rep_fn_clear();
  for (int m = 0; m < MB_NMEM; m++) begin
    if (!subset[m]) mem_fn_random(m, 1000, $urandom_range(4095), 16);
  end
  rep_flow("rep_subset_part", subset);
  mem_fn_drain(4_000, "traffic to the untested memories");
  figure("rep_subset_fn_wait_max_cycles", mem_fn_wait_max);
  if (subset != 16'((1 << MB_NMEM) - 1)) begin
    int unsigned taken;
    taken = 0;
    for (int m = 0; m < MB_NMEM; m++) begin
      if (subset[m]) continue;
      taken += rep_shift_accepts[m];
      check(mem_fn_wait_mem[m] <= mem_model.fn_load_wait(m), $sformatf(
            "memory %0d: a functional request waited %0d cycles, the model allows %0d", m,
            mem_fn_wait_mem[m], mem_model.fn_load_wait(m)));
    end
    check(taken != 0, "no functional request was taken while the chain shifted");
  end
endtask

// REPAIR HARDWARE OF THE MACRO MODEL
// Repair words are forced into two macros, without the chain, and the
// functional port must see the spares in place of the faulty array cells,
// the faults of the spare cells themselves, and the array again once the
// repair is gone.
task automatic rep_sram_case(input int m);
  logic [41:0] word;
  int addrs[$];
  string what;
  what = $sformatf("memory %0d", m);
  word = '0;
  word[MB_REP_ROW0+:13] = {1'b1, 12'd5};
  word[MB_REP_ROW1+:13] = {1'b1, 12'd300};
  word[MB_REP_COL0+:8] = {1'b1, 7'd9};
  word[MB_REP_COL1+:8] = {1'b1, 7'd63};
  sram_rep_force(m, word);
  check(sram_rep_word(m) === word, {what, ": forced repair word"});

  sram_stuck_region(m, 5 << 3, 12'hFF8, '1, 1'b1);
  sram_stuck_region(m, 0, 0, 64'(1) << 9, 1'b1);
  sram_stuck_region(m, 0, 0, 64'(1) << 63, 1'b0);
  sram_stuck_cell(m, 12'h800, 3, 1'b1);
  sram_spare_row_stuck(m, 1, 2, 17, 1'b1);
  sram_spare_col_stuck(m, 0, 12'h123, 1'b1);

  // repaired rows and columns, the spare cell faults and one array cell left
  addrs = '{40, 41, 47, 2400, 2402, 2407, 12'h123, 12'h124, 12'h800, 0, 4095, 1234};
  mem_sb_forget(m);
  foreach (addrs[i]) mem_fn_push(m, 1'b1, addrs[i], {$urandom, $urandom}, '1);
  mem_fn_drain(200, {what, ": writes"});
  mem_sb[m][2402][17] = 1'b1;
  mem_sb[m][12'h123][9] = 1'b1;
  mem_sb[m][12'h800][3] = 1'b1;
  foreach (addrs[i]) mem_fn_push(m, 1'b0, addrs[i]);
  mem_fn_drain(200, {what, ": reads through the repair"});

  // spare faults cleared: every address correct but the one left in the array
  sram_clear_spare_faults(m);
  foreach (addrs[i]) mem_fn_push(m, 1'b1, addrs[i], {$urandom, $urandom}, {$urandom, $urandom});
  mem_fn_drain(200, {what, ": masked writes"});
  mem_sb[m][12'h800][3] = 1'b1;
  foreach (addrs[i]) mem_fn_push(m, 1'b0, addrs[i]);
  mem_fn_drain(200, {what, ": reads without spare faults"});

  // no repair: the array faults show again
  sram_rep_force(m, '0);
  mem_sb_forget(m);
  foreach (addrs[i]) mem_fn_push(m, 1'b1, addrs[i], '0, '1);
  mem_fn_drain(200, {what, ": writes without repair"});
  foreach (addrs[i]) begin
    if (addrs[i] >> 3 == 5) mem_sb[m][addrs[i]] = '1;
    mem_sb[m][addrs[i]][9] = 1'b1;
    mem_sb[m][addrs[i]][63] = 1'b0;
  end
  mem_sb[m][12'h800][3] = 1'b1;
  foreach (addrs[i]) mem_fn_push(m, 1'b0, addrs[i]);
  mem_fn_drain(200, {what, ": reads without repair"});
endtask

task automatic test_rep_sram_model();
  mem_begin();
  rep_sram_case(1);
  rep_sram_case(MB_NMEM - 1);
  sram_clear_faults();
endtask
