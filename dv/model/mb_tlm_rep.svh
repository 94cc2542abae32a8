// MEMORY REPAIR
localparam int REP_W = MB_REP_WORD_W;
localparam int REP_ROW_WORDS = 8;  // words of one row, addr >> 3 is the row
localparam int REP_LOAD_SLACK = 64;  // request to the first shift and last shift to the update
localparam int REP_MARCH_SLACK = 400;  // lane start, holding time and drain of one March step

// A collar that is not under test holds fn_ready_o low from this many cycles
// before rep_upd_o through the cycle of rep_upd_o. A request it took earlier
// reaches its macro one cycle later, so no functional access reaches a macro
// from REP_UPD_HOLD - 1 cycles before the update to the cycle after it.
localparam int REP_UPD_HOLD = 2;

typedef enum int {
  REP_SLOT_NONE,
  REP_SLOT_ROW,
  REP_SLOT_COL
} rep_slot_kind_t;

typedef enum int {
  REP_PHASE_EMPTY_LOAD,
  REP_PHASE_ANALYSIS,
  REP_PHASE_LOAD,
  REP_PHASE_RERUN,
  REP_PHASE_RETRY_LOAD,
  REP_PHASE_RETRY_ANALYSIS,
  REP_PHASE_RETRY_RELOAD,
  REP_PHASE_RETRY_RERUN,
  REP_PHASE_REPAIR_LOAD
} rep_phase_kind_t;

typedef enum int {
  REP_SPARE_ROW,
  REP_SPARE_COL
} rep_spare_kind_t;

// A stuck cell of a spare: for a row, addr is the word in the row and
// bit_index the data bit; for a column, addr is the word address.
typedef struct {
  rep_spare_kind_t kind;
  int              spare;
  int              addr;
  int              bit_index;
  bit              value;
} rep_spare_fault_t;

// One step of a flow as the tests can cut it. The file and the macros'
// active words are those in force while the step runs.
typedef struct {
  rep_phase_kind_t kind;
  logic [15:0]     memories;  // memories of a March step
  longint unsigned shifts_before;  // rep_shift_o cycles of the run before the step
  longint unsigned ops_before[16];  // test accesses of each memory before the step
  longint unsigned start;  // cycles from the run start, least
  longint unsigned length;  // least length
  logic [REP_W-1:0] file_word[16];
  logic [1:0]      file_state[16];
  logic [REP_W-1:0] active[16];
} rep_phase_t;

typedef struct {
  longint unsigned when;
  logic [7:0]      code;
  logic [7:0]      item;
} rep_event_t;

// Stuck array cells of every address a with (a & addr_mask) == addr, in the
// data bits set in bits (a whole row or column in one entry)
typedef struct {
  int          addr;
  int          addr_mask;
  logic [63:0] bits;
  bit          value;
} rep_region_t;

function automatic string rep_phase_name(input rep_phase_kind_t kind);
  case (kind)
    REP_PHASE_EMPTY_LOAD: return "empty_load";
    REP_PHASE_ANALYSIS: return "analysis";
    REP_PHASE_LOAD: return "load";
    REP_PHASE_RERUN: return "rerun";
    REP_PHASE_RETRY_LOAD: return "retry_load";
    REP_PHASE_RETRY_ANALYSIS: return "retry_analysis";
    REP_PHASE_RETRY_RELOAD: return "retry_reload";
    REP_PHASE_RETRY_RERUN: return "retry_rerun";
    default: return "repair_load";
  endcase
endfunction

// REPAIR WORD FIELDS
function automatic logic [REP_W-1:0] rep_word(input int row0 = -1, input int row1 = -1,
                                              input int bit0 = -1, input int bit1 = -1);
  logic [REP_W-1:0] word;
  word = '0;
  if (row0 >= 0) word[MB_REP_ROW0+:MB_REP_ROW_W+1] = {1'b1, 12'(row0)};
  if (row1 >= 0) word[MB_REP_ROW1+:MB_REP_ROW_W+1] = {1'b1, 12'(row1)};
  if (bit0 >= 0) word[MB_REP_COL0+:MB_REP_BIT_W+1] = {1'b1, 7'(bit0)};
  if (bit1 >= 0) word[MB_REP_COL1+:MB_REP_BIT_W+1] = {1'b1, 7'(bit1)};
  return word;
endfunction

function automatic string rep_word_text(input logic [REP_W-1:0] word);
  string text;
  text = "";
  if (word[MB_REP_ROW0+MB_REP_ROW_W]) text = {text, $sformatf(" row0=%0d", word[MB_REP_ROW0+:12])};
  if (word[MB_REP_ROW1+MB_REP_ROW_W]) text = {text, $sformatf(" row1=%0d", word[MB_REP_ROW1+:12])};
  if (word[MB_REP_COL0+MB_REP_BIT_W]) text = {text, $sformatf(" bit0=%0d", word[MB_REP_COL0+:7])};
  if (word[MB_REP_COL1+MB_REP_BIT_W]) text = {text, $sformatf(" bit1=%0d", word[MB_REP_COL1+:7])};
  return (text == "") ? " empty" : text;
endfunction

function automatic int rep_spares_used(input logic [REP_W-1:0] word);
  return int'(word[MB_REP_ROW0+MB_REP_ROW_W]) + int'(word[MB_REP_ROW1+MB_REP_ROW_W]) +
      int'(word[MB_REP_COL0+MB_REP_BIT_W]) + int'(word[MB_REP_COL1+MB_REP_BIT_W]);
endfunction

// ROWS and COLS registers of window 10
function automatic logic [31:0] rep_rows_reg(input logic [REP_W-1:0] word);
  return {3'd0, word[25], word[24:13], 3'd0, word[12], word[11:0]};
endfunction

function automatic logic [31:0] rep_cols_reg(input logic [REP_W-1:0] word);
  return {16'd0, word[41], word[40:34], word[33], word[32:26]};
endfunction

function automatic logic [REP_W-1:0] rep_word_of_regs(input logic [31:0] rows,
                                                      input logic [31:0] cols);
  return {cols[15], cols[14:8], cols[7], cols[6:0], rows[28], rows[27:16], rows[12], rows[11:0]};
endfunction

// ANALYSIS
// One sub-analyzer of the given order over the fail words of a memory, in
// the order the lane sent them. A retired slot shortens the order.
function automatic bit rep_sub_analyze(input int order, input mem_log_entry_t fails[$],
                                       input rep_slot_kind_t retired_kind, input int retired_slot,
                                       output logic [REP_W-1:0] word, output int used);
  string orders[6] = '{"RRCC", "RCRC", "RCCR", "CRRC", "CRCR", "CCRR"};
  string steps;
  int rows_left;
  int cols_left;
  int row_slots[$];
  int col_slots[$];
  int rows[$];
  int cols[$];
  logic [63:0] col_mask;
  int pos;

  rows_left = (retired_kind == REP_SLOT_ROW) ? 1 : 2;
  cols_left = (retired_kind == REP_SLOT_COL) ? 1 : 2;
  for (int s = 0; s < 2; s++) begin
    if (!(retired_kind == REP_SLOT_ROW && retired_slot == s)) row_slots.push_back(s);
    if (!(retired_kind == REP_SLOT_COL && retired_slot == s)) col_slots.push_back(s);
  end
  steps = "";
  begin
    int r;
    int c;
    r = 0;
    c = 0;
    for (int i = 0; i < 4; i++) begin
      if (orders[order][i] == "R" && r < rows_left) begin
        steps = {steps, "R"};
        r++;
      end else if (orders[order][i] == "C" && c < cols_left) begin
        steps = {steps, "C"};
        c++;
      end
    end
  end

  col_mask = '0;
  pos = 0;
  foreach (fails[i]) begin
    int row;
    logic [63:0] open_bits;
    bit row_done;
    row = fails[i].addr >> 3;
    row_done = 1'b0;
    foreach (rows[k]) if (rows[k] == row) row_done = 1'b1;
    if (row_done) continue;
    open_bits = fails[i].bits[63:0] & ~col_mask;
    while (open_bits != 0) begin
      if (pos >= steps.len()) begin
        word = '0;
        used = 5;
        return 1'b0;
      end
      if (steps[pos] == "R") begin
        rows.push_back(row);
        open_bits = '0;
      end else begin
        int b;
        b = 0;
        while (!open_bits[b]) b++;
        cols.push_back(b);
        col_mask[b] = 1'b1;
        open_bits[b] = 1'b0;
      end
      pos++;
    end
  end

  word = '0;
  foreach (rows[k]) begin
    if (row_slots[k] == 0) word[MB_REP_ROW0+:13] = {1'b1, 12'(rows[k])};
    else word[MB_REP_ROW1+:13] = {1'b1, 12'(rows[k])};
  end
  foreach (cols[k]) begin
    if (col_slots[k] == 0) word[MB_REP_COL0+:8] = {1'b1, 7'(cols[k])};
    else word[MB_REP_COL1+:8] = {1'b1, 7'(cols[k])};
  end
  used = rows.size() + cols.size();
  return 1'b1;
endfunction

// rep_analyze(fails, retired): the memory's state and solution word
function automatic logic [1:0] rep_analyze(input mem_log_entry_t fails[$],
                                           input rep_slot_kind_t retired_kind,
                                           input int retired_slot,
                                           output logic [REP_W-1:0] word);
  int best_used;
  word = '0;
  if (fails.size() == 0) return MB_REP_NONE;
  best_used = 99;
  for (int order = 0; order < 6; order++) begin
    logic [REP_W-1:0] candidate;
    int used;
    if (rep_sub_analyze(order, fails, retired_kind, retired_slot, candidate, used) &&
        used < best_used) begin
      best_used = used;
      word = candidate;
    end
  end
  return (best_used == 99) ? MB_REP_UNREP : MB_REP_REPAIRED;
endfunction

// rep_cover_exists(fails, retired): brute force over every choice of rows
// and columns among the failing ones, for the tests' own cross-check
function automatic bit rep_cover_exists(input mem_log_entry_t fails[$], input int rows_left = 2,
                                        input int cols_left = 2);
  int row_list[$];
  int col_list[$];
  logic [63:0] col_seen;
  col_seen = '0;
  foreach (fails[i]) begin
    int row;
    bit known;
    row = fails[i].addr >> 3;
    known = 1'b0;
    foreach (row_list[k]) if (row_list[k] == row) known = 1'b1;
    if (!known) row_list.push_back(row);
    col_seen |= fails[i].bits[63:0];
  end
  for (int b = 0; b < 64; b++) if (col_seen[b]) col_list.push_back(b);
  for (int rmask = 0; rmask < (1 << row_list.size()) && rmask < 4096; rmask++) begin
    if ($countones(rmask) > rows_left) continue;
    for (int cmask = 0; cmask < (1 << col_list.size()) && cmask < 4096; cmask++) begin
      bit covered;
      if ($countones(cmask) > cols_left) continue;
      covered = 1'b1;
      foreach (fails[i]) begin
        bit row_hit;
        logic [63:0] open_bits;
        row_hit = 1'b0;
        foreach (row_list[k]) if (rmask[k] && row_list[k] == (fails[i].addr >> 3)) row_hit = 1'b1;
        if (row_hit) continue;
        open_bits = fails[i].bits[63:0];
        foreach (col_list[k]) if (cmask[k]) open_bits[col_list[k]] = 1'b0;
        if (open_bits != 0) covered = 1'b0;
      end
      if (covered) return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Memory engine with the repair flow, solution file, macro spares and chain.
// The macro reference follows the spares the way the SRAM model decodes
// them: spare row 0 over row 1, spare column 0 over column 1, and a spare
// column also replaces its bit in a word that a spare row serves.
class mb_tlm_rep extends mb_tlm_mem;

  // WINDOW 10
  bit               en;
  bit               irq_en;
  logic [REP_W-1:0] file_word      [16];
  logic [      1:0] file_state     [16];
  bit               st_repaired;
  bit               st_chain_fault;
  bit               st_wr_refused;

  // MACROS
  logic [REP_W-1:0] active         [16];
  logic [     63:0] spare_row_words[16]       [2] [REP_ROW_WORDS];
  bit               spare_col_bits [16]       [2] [MEM_DEPTH];
  rep_spare_fault_t spare_faults   [16]       [$];
  rep_region_t      regions        [16]       [$];

  // CHAIN: with link_on, the link from memory link_mem to the next one is
  // stuck at link_value (-1 is rep_sdo_o, nmem - 1 is rep_sdi_i)
  bit               link_on;
  int               link_mem;
  bit               link_value;

  // RESULTS OF THE LATEST FLOW
  rep_phase_t       phases         [$];
  rep_event_t       rep_events     [$];
  int unsigned      loads;
  int unsigned      updates;
  int unsigned      marches;
  longint unsigned  flow_low;  // least cycles of the whole run
  longint unsigned  flow_high;
  longint unsigned  shift_count;
  longint unsigned  ops_count      [16];
  int               repaired_count;
  bit               chain_fault;
  int               chain_item;
  logic [      1:0] outcome        [16];  // state at the end of the run, memories under test
  bit               retried        [16];
  rep_slot_kind_t   retired_kind   [16];
  int               retired_slot   [16];
  bit               flow_run;  // the latest run went through the repair flow

  function new(int build_sel = 0);
    super.new(build_sel);
    rep_power_on();
  endfunction

  // RESETS
  function void rep_power_on();
    foreach (file_word[m]) begin
      file_word[m]  = '0;
      file_state[m] = MB_REP_NONE;
      active[m]     = '0;
    end
    rep_warm_reset();
    link_on = 1'b0;
    clear_spare_faults();
    clear_flow();
  endfunction

  function void rep_warm_reset();
    en = 1'b1;
    irq_en = 1'b0;
    st_repaired = 1'b0;
    st_chain_fault = 1'b0;
    st_wr_refused = 1'b0;
  endfunction

  function void clear_flow();
    phases.delete();
    rep_events.delete();
    loads = 0;
    updates = 0;
    marches = 0;
    flow_low = 0;
    flow_high = 0;
    shift_count = 0;
    foreach (ops_count[m]) ops_count[m] = 0;
    repaired_count = 0;
    chain_fault = 1'b0;
    chain_item = 0;
    flow_run = 1'b0;
    foreach (outcome[m]) begin
      outcome[m] = MB_REP_NONE;
      retried[m] = 1'b0;
      retired_kind[m] = REP_SLOT_NONE;
      retired_slot[m] = 0;
    end
  endfunction

  // SPARE CELLS
  function void clear_spare_faults();
    foreach (spare_faults[m]) spare_faults[m].delete();
  endfunction

  function void add_region(int m, int a, int addr_mask, logic [63:0] bits, bit value);
    regions[m].push_back('{a & addr_mask, addr_mask, bits, value});
    for (int i = 0; i < MEM_DEPTH; i++) begin
      if ((i & addr_mask) == (a & addr_mask))
        words[m][i] = value ? (words[m][i] | bits) : (words[m][i] & ~bits);
    end
  endfunction

  function logic [63:0] apply_regions(int m, int a, logic [63:0] word);
    for (int i = 0; i < regions[m].size(); i++) begin
      if ((a & regions[m][i].addr_mask) == regions[m][i].addr)
        word = regions[m][i].value ? (word | regions[m][i].bits) : (word & ~regions[m][i].bits);
    end
    return word;
  endfunction

  // Array access with the region faults on top of the single-cell ones
  function void array_write(int m, int a, logic [63:0] data);
    super.sram_write(m, a, data);
    words[m][a] = apply_regions(m, a, words[m][a]);
  endfunction

  function logic [63:0] array_read(int m, int a);
    return apply_regions(m, a, super.sram_read(m, a));
  endfunction

  virtual function void clear_faults();
    super.clear_faults();
    clear_spare_faults();
    foreach (regions[m]) regions[m].delete();
  endfunction

  function void add_spare_fault(int m, rep_spare_fault_t fault);
    spare_faults[m].push_back(fault);
  endfunction

  function int row_spare(int m, int a);
    logic [REP_W-1:0] w;
    w = active[m];
    if (w[MB_REP_ROW0+12] && int'(w[MB_REP_ROW0+:12]) == (a >> 3)) return 0;
    if (w[MB_REP_ROW1+12] && int'(w[MB_REP_ROW1+:12]) == (a >> 3)) return 1;
    return -1;
  endfunction

  function int col_bit(int m, int c);
    logic [REP_W-1:0] w;
    int base;
    w = active[m];
    base = (c == 0) ? MB_REP_COL0 : MB_REP_COL1;
    if (!w[base+7]) return -1;
    return (int'(w[base+:7]) < 64) ? int'(w[base+:7]) : -1;
  endfunction

  function logic [63:0] spare_row_read(int m, int s, int w);
    logic [63:0] word;
    word = spare_row_words[m][s][w];
    for (int i = 0; i < spare_faults[m].size(); i++) begin
      if (spare_faults[m][i].kind == REP_SPARE_ROW && spare_faults[m][i].spare == s &&
          spare_faults[m][i].addr == w)
        word[spare_faults[m][i].bit_index] = spare_faults[m][i].value;
    end
    return word;
  endfunction

  function bit spare_col_read(int m, int c, int a);
    bit value;
    value = spare_col_bits[m][c][a];
    for (int i = 0; i < spare_faults[m].size(); i++) begin
      if (spare_faults[m][i].kind == REP_SPARE_COL && spare_faults[m][i].spare == c &&
          spare_faults[m][i].addr == a)
        value = spare_faults[m][i].value;
    end
    return value;
  endfunction

  // MACRO ACCESS THROUGH THE ACTIVE REPAIR
  // Replaced array cells are not written, as in the SRAM model.
  virtual function void sram_write(int m, int a, logic [63:0] data);
    logic [63:0] col_mask;
    int s;
    if (active[m] == '0) begin
      array_write(m, a, data);
      return;
    end
    col_mask = '0;
    for (int c = 0; c < 2; c++) if (col_bit(m, c) >= 0) col_mask[col_bit(m, c)] = 1'b1;
    s = row_spare(m, a);
    if (s >= 0) begin
      spare_row_words[m][s][a%REP_ROW_WORDS] = data;
      spare_row_words[m][s][a%REP_ROW_WORDS] = spare_row_read(m, s, a % REP_ROW_WORDS);
    end else begin
      array_write(m, a, (data & ~col_mask) | (words[m][a] & col_mask));
    end
    for (int c = 0; c < 2; c++) begin
      if (col_bit(m, c) >= 0) begin
        spare_col_bits[m][c][a] = data[col_bit(m, c)];
        spare_col_bits[m][c][a] = spare_col_read(m, c, a);
      end
    end
  endfunction

  virtual function logic [63:0] sram_read(int m, int a);
    logic [63:0] word;
    int s;
    if (active[m] == '0) return array_read(m, a);
    s = row_spare(m, a);
    word = (s >= 0) ? spare_row_read(m, s, a % REP_ROW_WORDS) : array_read(m, a);
    for (int c = 1; c >= 0; c--) if (col_bit(m, c) >= 0) word[col_bit(m, c)] = spare_col_read(m, c, a);
    return word;
  endfunction

  // CHAIN
  function int load_cycles();
    return 2 * REP_W * nmem;
  endfunction

  // load(item): both passes through the chain; 1 when the update pulses
  function bit chain_load(output int item);
    int length;
    bit sent[$];
    bit chain[$];
    length = REP_W * nmem;
    for (int k = 0; k < length; k++) begin
      int position;
      position = length - 1 - k;
      sent.push_back(file_word[position/REP_W][position%REP_W]);
    end
    for (int i = 0; i < length; i++) chain.push_back(1'b0);
    loads++;
    item = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < length; k++) begin
        bit out;
        out = (link_on && link_mem == nmem - 1) ? link_value : chain[length-1];
        shift_count++;
        if (pass == 1 && out != sent[k]) begin
          item = nmem - 1 - k / REP_W;
          return 1'b0;
        end
        for (int i = length - 1; i > 0; i--) begin
          chain[i] = (link_on && i == REP_W * (link_mem + 1)) ? link_value : chain[i-1];
        end
        chain[0] = (link_on && link_mem == -1) ? link_value : sent[k];
      end
    end
    for (int m = 0; m < nmem; m++) begin
      for (int i = 0; i < REP_W; i++) active[m][i] = chain[REP_W*m+i];
    end
    updates++;
    return 1'b1;
  endfunction

  // FUNCTIONAL HOLD
  // load_held(): memories whose functional port is held through every load
  // of the latest run. A repair-load run tests nothing.
  function logic [15:0] load_held();
    return (flow_run && loads != 0) ? mem_en : '0;
  endfunction

  // fn_load_wait(m): longest wait of a request to memory m over a load that
  // ends with the update, in cycles
  function int fn_load_wait(int m);
    if (load_held()[m]) return load_cycles() + 7;
    return REP_UPD_HOLD + 1;
  endfunction

  // PHASES
  function void add_phase(rep_phase_kind_t kind, logic [15:0] memories, longint unsigned start,
                          longint unsigned length);
    rep_phase_t phase;
    phase.kind = kind;
    phase.memories = memories;
    phase.shifts_before = shift_count;
    foreach (ops_count[m]) phase.ops_before[m] = ops_count[m];
    phase.start = start;
    phase.length = length;
    foreach (file_word[m]) begin
      phase.file_word[m] = file_word[m];
      phase.file_state[m] = file_state[m];
      phase.active[m] = active[m];
    end
    phases.push_back(phase);
  endfunction

  function int find_phase(rep_phase_kind_t kind);
    foreach (phases[i]) if (phases[i].kind == kind) return i;
    return -1;
  endfunction

  // step_load(kind, now): one load of the flow; 0 ends the flow on a chain fault
  function bit step_load(rep_phase_kind_t kind, ref longint unsigned now);
    int item;
    longint unsigned shifts;
    add_phase(kind, '0, now, load_cycles());
    shifts = shift_count;
    flow_high += REP_LOAD_SLACK;
    if (chain_load(item)) begin
      now += load_cycles();
      return 1'b1;
    end
    now += shift_count - shifts;
    phases[phases.size()-1].length = shift_count - shifts;
    chain_fault = 1'b1;
    chain_item = item;
    st_chain_fault = 1'b1;
    rep_events.push_back('{now, MB_CODE_MEM_CHAIN, 8'(item)});
    return 1'b0;
  endfunction

  // step_march(kind, memories, analysis, retired, now, first_fail): one
  // March over the lanes; returns the misses of each memory
  function void step_march(rep_phase_kind_t kind, logic [15:0] memories, bit analysis,
                           ref longint unsigned now, ref mem_log_entry_t fails[16][$]);
    longint unsigned longest;
    add_phase(kind, memories, now, 0);
    longest = 0;
    foreach (fails[m]) fails[m].delete();
    for (int g = 0; g < ngroup; g++) begin
      longint unsigned when;
      when = now;
      for (int j = 0; j < nmem / ngroup; j++) begin
        int m;
        int first;
        m = g * (nmem / ngroup) + j;
        if (!memories[m]) continue;
        first = misses.size();
        when = march(m, when);
        ops_count[m] += program_ops();
        for (int i = first; i < misses.size(); i++) fails[m].push_back(misses[i]);
        if (analysis) begin
          logic [REP_W-1:0] word;
          file_state[m] = rep_analyze(fails[m], retired_kind[m], retired_slot[m], word);
          file_word[m] = word;
          if (file_state[m] == MB_REP_UNREP) rep_events.push_back('{when, MB_CODE_MEM_UNREP, 8'(m)});
        end
        when += MEM_GAP_CYCLES;
      end
      if (when - now > longest) longest = when - now;
    end
    phases[phases.size()-1].length = longest;
    now += longest;
    marches++;
    flow_high += REP_MARCH_SLACK;
  endfunction

  // retire(m, fail): the slot that the memory's first rerun fail retires
  function void retire(int m, mem_log_entry_t fail);
    int lowest_bit;
    retired_kind[m] = REP_SLOT_NONE;
    retired_slot[m] = 0;
    for (int s = 0; s < 2; s++) begin
      int base;
      base = (s == 0) ? MB_REP_ROW0 : MB_REP_ROW1;
      if (file_word[m][base+12] && int'(file_word[m][base+:12]) == (fail.addr >> 3)) begin
        retired_kind[m] = REP_SLOT_ROW;
        retired_slot[m] = s;
        return;
      end
    end
    lowest_bit = 0;
    while (lowest_bit < 64 && !fail.bits[lowest_bit]) lowest_bit++;
    for (int s = 0; s < 2; s++) begin
      int base;
      base = (s == 0) ? MB_REP_COL0 : MB_REP_COL1;
      if (file_word[m][base+7] && int'(file_word[m][base+:7]) == lowest_bit) begin
        retired_kind[m] = REP_SLOT_COL;
        retired_slot[m] = s;
        return;
      end
    end
  endfunction

  // RUNS
  // A destructive run with CTRL.EN set goes through the repair flow.
  virtual function void run_destructive();
    logic [15:0] under;
    logic [15:0] took;
    logic [15:0] failed;
    longint unsigned now;
    mem_log_entry_t fails[16][$];

    clear_flow();
    if (!en) begin
      super.run_destructive();
      return;
    end
    clear_result();
    if (!program_valid()) begin
      status = MB_ST_FAIL;
      code   = MB_CODE_MEM_CFG;
      item   = 8'hFF;
      return;
    end
    flow_run = 1'b1;
    under = '0;
    for (int m = 0; m < nmem; m++) begin
      if (!mem_en[m]) continue;
      if (weight[m] > budget) skip_map[m] = 1'b1;
      else under[m] = 1'b1;
    end
    now = 0;

    // step 1: empty entries, load
    for (int m = 0; m < nmem; m++) begin
      if (!mem_en[m]) continue;
      file_word[m]  = '0;
      file_state[m] = MB_REP_NONE;
    end
    if (step_load(REP_PHASE_EMPTY_LOAD, now)) begin

      // step 2: analysis
      step_march(REP_PHASE_ANALYSIS, under, 1'b1, now, fails);
      took = '0;
      for (int m = 0; m < nmem; m++) if (under[m] && file_state[m] == MB_REP_REPAIRED) took[m] = 1'b1;

      // step 3: load, rerun
      failed = '0;
      if (took != 0 && step_load(REP_PHASE_LOAD, now)) begin
        step_march(REP_PHASE_RERUN, took, 1'b0, now, fails);
        for (int m = 0; m < nmem; m++) begin
          if (took[m] && fails[m].size() != 0) begin
            failed[m] = 1'b1;
            retried[m] = 1'b1;
            retire(m, fails[m][0]);
          end
        end
      end

      // step 4: retry with the retired slots
      if (failed != 0 && !chain_fault) begin
        for (int m = 0; m < nmem; m++) begin
          if (!failed[m]) continue;
          file_word[m]  = '0;
          file_state[m] = MB_REP_NONE;
        end
        if (step_load(REP_PHASE_RETRY_LOAD, now)) begin
          step_march(REP_PHASE_RETRY_ANALYSIS, failed, 1'b1, now, fails);
          took = '0;
          for (int m = 0; m < nmem; m++) if (failed[m] && file_state[m] == MB_REP_REPAIRED) took[m] = 1'b1;
          if (took != 0 && step_load(REP_PHASE_RETRY_RELOAD, now)) begin
            step_march(REP_PHASE_RETRY_RERUN, took, 1'b0, now, fails);

            // step 5: a second rerun fail is a defective spare
            for (int m = 0; m < nmem; m++) begin
              if (took[m] && fails[m].size() != 0) begin
                file_state[m] = MB_REP_SPARE;
                rep_events.push_back('{now, MB_CODE_MEM_SPARE, 8'(m)});
              end
            end
          end
        end
      end
    end

    // outcome
    foreach (lane_ops[g]) lane_ops[g] = now;
    flow_low = now;
    flow_high += now;
    finish_log();
    // after a flow, FAIL_MAP holds the memories left unrepaired
    fail_map = '0;
    repaired_count = 0;
    for (int m = 0; m < nmem; m++) begin
      if (!under[m]) continue;
      outcome[m] = file_state[m];
      if (file_state[m] == MB_REP_REPAIRED) repaired_count++;
      if (file_state[m] == MB_REP_UNREP || file_state[m] == MB_REP_SPARE) fail_map[m] = 1'b1;
    end
    // the chain fault first, then the memories in memory order
    rep_events.sort(x) with ({x.code != MB_CODE_MEM_CHAIN, x.item});
    status = MB_ST_PASS;
    code   = MB_CODE_NONE;
    item   = 8'd0;
    if (chain_fault) begin
      status = MB_ST_FAIL;
      code   = MB_CODE_MEM_CHAIN;
      item   = 8'(chain_item);
    end else if (lowest_state(under, MB_REP_UNREP, MB_REP_SPARE) >= 0) begin
      int m;
      m = lowest_state(under, MB_REP_UNREP, MB_REP_SPARE);
      status = MB_ST_FAIL;
      code   = (file_state[m] == MB_REP_UNREP) ? MB_CODE_MEM_UNREP : MB_CODE_MEM_SPARE;
      item   = 8'(m);
    end else if (skip_map != 0) begin
      status = MB_ST_FAIL;
      code   = MB_CODE_MEM_BUDGET;
      item   = 8'(lowest(skip_map));
    end else if (repaired_count != 0) begin
      code = MB_CODE_MEM_REPAIRED;
      item = 8'(repaired_count);
    end
    if (!chain_fault && repaired_count != 0) st_repaired = 1'b1;
  endfunction

  function int lowest_state(logic [15:0] memories, logic [1:0] first_state,
                            logic [1:0] second_state);
    for (int m = 0; m < nmem; m++) begin
      if (memories[m] && (file_state[m] == first_state || file_state[m] == second_state)) return m;
    end
    return -1;
  endfunction

  // run_repair_load(): the keyed load of the file as it stands
  function void run_repair_load();
    longint unsigned now;
    clear_flow();
    clear_result();
    now = 0;
    if (!step_load(REP_PHASE_REPAIR_LOAD, now)) begin
      status = MB_ST_FAIL;
      code   = MB_CODE_MEM_CHAIN;
      item   = 8'(chain_item);
    end
    flow_low = now;
    flow_high += now;
  endfunction

  // run_ops(): least cycles of the latest run
  virtual function longint unsigned run_ops();
    if (flow_run || loads != 0) return flow_low;
    return super.run_ops();
  endfunction

  // run_slack(): what the run may take beyond run_ops()
  function longint unsigned run_slack();
    if (flow_run || loads != 0) return flow_high - flow_low;
    return 0;
  endfunction

  // The flow's own events; miscompares of analysis and reruns raise none.
  virtual function void events(mb_tlm top);
    if (!flow_run && loads == 0) begin
      super.events(top);
      return;
    end
    for (int m = 0; m < 16; m++) if (skip_map[m]) top.flt_event(MB_SRC_MEM_CFG, MB_CODE_MEM_BUDGET, 8'(m));
    foreach (rep_events[i]) top.flt_event(MB_SRC_MEM, rep_events[i].code, rep_events[i].item);
  endfunction

  // SOFTWARE ACCESS TO THE FILE
  function logic [31:0] state_reg();
    logic [31:0] word;
    word = '0;
    for (int m = 0; m < nmem; m++) word[2*m+:2] = file_state[m];
    return word;
  endfunction

  function logic [31:0] status_reg(bit busy = 1'b0);
    return {23'd0, busy, 5'd0, st_wr_refused, st_chain_fault, st_repaired};
  endfunction

  function logic [31:0] ctrl_reg();
    return {30'd0, irq_en, en};
  endfunction

  // sw_write_rows(m, data, busy) and the others: a write the file takes or refuses
  function void sw_write_rows(int m, logic [31:0] data, bit busy);
    if (busy) st_wr_refused = 1'b1;
    else if (m < nmem) file_word[m] = rep_word_of_regs(data, rep_cols_reg(file_word[m]));
  endfunction

  function void sw_write_cols(int m, logic [31:0] data, bit busy);
    if (busy) st_wr_refused = 1'b1;
    else if (m < nmem) file_word[m] = rep_word_of_regs(rep_rows_reg(file_word[m]), data);
  endfunction

  function void sw_write_state(logic [31:0] data, bit busy);
    if (busy) st_wr_refused = 1'b1;
    else for (int m = 0; m < nmem; m++) file_state[m] = data[2*m+:2];
  endfunction

  function bit irq();
    return irq_en && st_repaired;
  endfunction

  function void print_flow(string prefix = "rep");
    $display("%s: %0d loads, %0d updates, %0d Marches, %0d to %0d cycles, result %s", prefix, loads,
             updates, marches, flow_low, flow_high, record_text(record(status, MB_UNIT_MBIST, code, item)));
    foreach (phases[i])
      $display("%s:   %s from %0d, %0d cycles, %0d shifts before, memories %h", prefix,
               rep_phase_name(phases[i].kind), phases[i].start, phases[i].length,
               phases[i].shifts_before, phases[i].memories);
    for (int m = 0; m < nmem; m++)
      if (file_state[m] != MB_REP_NONE || file_word[m] != 0)
        $display("%s:   memory %0d state %0d%s", prefix, m, file_state[m], rep_word_text(file_word[m]));
  endfunction
endclass
