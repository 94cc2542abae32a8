// MEMORY TEST
localparam int MEM_DEPTH = 4096;
localparam int MEM_LOG_DEPTH = 16;
localparam int MEM_PROGRAM_MAX = 8;
localparam int MEM_MARCH_C_LEN = 6;
localparam int MEM_GAP_CYCLES = 40;  // allowance per memory beyond its operations
localparam int MEM_CFG_DONE_CYCLES = 3;  // start to done of a configuration error
localparam int MEM_TR_WORD_CYCLES = 7;
localparam int MEM_LOG_LATENCY = 3;  // macro data to LOG_STAT.COUNT

// RUN-TIME SCHEDULER
localparam int RTS_REQ_CYCLES = 4;  // window seen open to rts_req_o
localparam int RTS_GNT_TO_BUSY = 2;  // request to rts_busy_o rise, granted at once
localparam int RTS_NEXT_CYCLES = 6;  // rts_done_i to the next request
localparam int RTS_RELEASE_LIMIT = 64;  // window closed to rts_busy_o low
localparam int RTS_FIRST_MEM_ITEM = 16;

typedef enum int {
  MEM_FAULT_STUCK,
  MEM_FAULT_TRANSITION,
  MEM_FAULT_COUPLING_INV,
  MEM_FAULT_COUPLING_SET
} mem_fault_kind_t;

typedef struct {
  mem_fault_kind_t kind;
  int              addr;
  int              bit_index;
  bit              value;
  int              victim_addr;
  int              victim_bit;
  bit              set_value;
} mem_fault_t;

typedef struct {
  int              mem;
  int              addr;
  int              element;
  int              operation;
  logic [71:0]     bits;
  longint unsigned when;  // operation count from the start of the run
} mem_log_entry_t;

// PROGRAM AND ADDRESSING
function automatic logic [31:0] mem_march_c_element(input int e);
  case (e)
    0: return 32'h0002_1002;
    1: return 32'h0000_200C;
    2: return 32'h0000_2009;
    3: return 32'h0001_200C;
    4: return 32'h0001_2009;
    5: return 32'h0002_1000;
    default: return 32'h0;
  endcase
endfunction

// mem_element(write[k], inverse[k], count, direction): one microcode word
function automatic logic [31:0] mem_element(input bit write[6], input bit inverse[6],
                                            input int count, input int direction);
  logic [31:0] word;
  word = '0;
  for (int k = 0; k < 6; k++) word[2*k+:2] = {write[k], inverse[k]};
  word[14:12] = 3'(count);
  word[17:16] = 2'(direction);
  return word;
endfunction

function automatic int mem_address(input int index, input bit row_fast);
  logic [11:0] k;
  k = 12'(index);
  return row_fast ? int'({k[8:0], k[11:9]}) : int'(k);
endfunction

function automatic logic [63:0] mem_background(input int bg, input int addr);
  logic [11:0] a;
  a = 12'(addr);
  case (bg)
    1: return (a[3] ^ a[0]) ? 64'hAAAA_AAAA_AAAA_AAAA : 64'h5555_5555_5555_5555;
    2: return a[3] ? '1 : '0;
    3: return a[0] ? '1 : '0;
    default: return '0;
  endcase
endfunction

function automatic logic [31:0] mem_info_word(input mem_log_entry_t entry);
  return {4'(entry.mem), 1'b0, 3'(entry.element), 1'b0, 3'(entry.operation), 8'h00,
          12'(entry.addr)};
endfunction

function automatic string mem_entry_text(input mem_log_entry_t entry);
  return $sformatf("mem %0d addr 0x%03h element %0d op %0d bits %h", entry.mem, entry.addr,
                   entry.element, entry.operation, entry.bits);
endfunction

// March engine, memory collars and failure log as software sees them, with
// an SRAM reference that applies the same fault kinds as the macro model.
class mb_tlm_mem;
  int          build;
  int          nmem;
  int          ngroup;

  // CONFIGURATION
  bit          ucode_sel;
  bit          row_fast;
  int          bg;
  int          ucode_len;
  logic [31:0] ucode        [MEM_PROGRAM_MAX];
  logic [15:0] mem_en;
  int          budget;
  int          weight       [16];
  int          pause;

  // SRAM REFERENCE
  logic [63:0] words        [16]              [MEM_DEPTH];
  mem_fault_t  faults       [16]              [$];

  // A cell that loses its value during one pause element (retention).
  int          decay_mem;
  int          decay_addr;
  int          decay_bit;
  int          decay_element;

  // RESULTS OF THE LATEST RUN
  mem_log_entry_t misses[$];
  mem_log_entry_t log[$];
  int unsigned    overflow;
  logic [15:0]    fail_map;
  logic [15:0]    skip_map;
  logic [2:0]     status;
  logic [7:0]     code;
  logic [7:0]     item;
  int             next_addr;
  longint unsigned lane_ops[4];
  bit             transparent_run;

  function new(int build_sel = 0);
    build  = build_sel;
    nmem   = (build == 1) ? 4 : 16;
    ngroup = (build == 1) ? 1 : 4;
    config_defaults();
    foreach (faults[m]) faults[m].delete();
    decay_mem = -1;
    clear_result();
  endfunction

  function void config_defaults();
    ucode_sel = 1'b0;
    row_fast  = 1'b0;
    bg        = 0;
    ucode_len = MEM_MARCH_C_LEN - 1;
    foreach (ucode[e]) ucode[e] = mem_march_c_element(e);
    mem_en = (nmem == 16) ? 16'hFFFF : 16'h000F;
    budget = 4;
    foreach (weight[m]) weight[m] = 1;
    pause = 'h400;
  endfunction

  function void clear_result();
    misses.delete();
    log.delete();
    overflow  = 0;
    fail_map  = '0;
    skip_map  = '0;
    status    = MB_ST_PASS;
    code      = MB_CODE_NONE;
    item      = 8'd0;
    next_addr = 0;
    foreach (lane_ops[g]) lane_ops[g] = 0;
    transparent_run = 1'b0;
  endfunction

  // REGISTER WORDS
  function logic [31:0] ctrl_word();
    return {25'd0, 3'(ucode_len), 2'(bg), row_fast, ucode_sel};
  endfunction

  function logic [31:0] weight_word(int half);
    logic [31:0] word;
    word = '0;
    for (int i = 0; i < 8; i++) word[4*i+:4] = 4'(weight[8*half+i]);
    return word;
  endfunction

  function logic [31:0] result_word();
    return {9'd0, status, MB_UNIT_MBIST, code, item};
  endfunction

  function logic [31:0] fail_map_word();
    return {skip_map, fail_map};
  endfunction

  function logic [31:0] log_stat_word();
    int unsigned sat;
    sat = (overflow > 32'hFFFF) ? 32'hFFFF : overflow;
    return {16'(sat), 11'd0, 5'(log.size())};
  endfunction

  // SRAM REFERENCE
  function void fill(int m, logic [63:0] data);
    for (int a = 0; a < MEM_DEPTH; a++) words[m][a] = data;
  endfunction

  function void add_fault(int m, mem_fault_t fault);
    faults[m].push_back(fault);
    if (fault.kind == MEM_FAULT_STUCK) words[m][fault.addr][fault.bit_index] = fault.value;
  endfunction

  virtual function void clear_faults();
    foreach (faults[m]) faults[m].delete();
    decay_mem = -1;
  endfunction

  virtual function void sram_write(int m, int a, logic [63:0] data);
    logic [63:0] old_word;
    logic [63:0] new_word;
    old_word = words[m][a];
    new_word = data;
    for (int i = 0; i < faults[m].size(); i++) begin
      if (faults[m][i].addr != a) continue;
      if (faults[m][i].kind == MEM_FAULT_STUCK) begin
        new_word[faults[m][i].bit_index] = faults[m][i].value;
      end else if (faults[m][i].kind == MEM_FAULT_TRANSITION) begin
        if (old_word[faults[m][i].bit_index] == !faults[m][i].value &&
            new_word[faults[m][i].bit_index] == faults[m][i].value) begin
          new_word[faults[m][i].bit_index] = !faults[m][i].value;
        end
      end
    end
    words[m][a] = new_word;

    // aggressor transitions
    for (int i = 0; i < faults[m].size(); i++) begin
      int v_addr;
      int v_bit;
      if (faults[m][i].addr != a) continue;
      if (faults[m][i].kind != MEM_FAULT_COUPLING_INV &&
          faults[m][i].kind != MEM_FAULT_COUPLING_SET) continue;
      if (old_word[faults[m][i].bit_index] == faults[m][i].value ||
          new_word[faults[m][i].bit_index] != faults[m][i].value) continue;
      v_addr = faults[m][i].victim_addr;
      v_bit  = faults[m][i].victim_bit;
      if (faults[m][i].kind == MEM_FAULT_COUPLING_INV) words[m][v_addr][v_bit] = !words[m][v_addr][v_bit];
      else words[m][v_addr][v_bit] = faults[m][i].set_value;
    end
  endfunction

  virtual function logic [63:0] sram_read(int m, int a);
    logic [63:0] word;
    word = words[m][a];
    for (int i = 0; i < faults[m].size(); i++) begin
      if (faults[m][i].kind == MEM_FAULT_STUCK && faults[m][i].addr == a) begin
        word[faults[m][i].bit_index] = faults[m][i].value;
      end
    end
    return word;
  endfunction

  // PROGRAM
  function int program_length();
    return ucode_sel ? ucode_len + 1 : MEM_MARCH_C_LEN;
  endfunction

  function logic [31:0] program_element(int e);
    return ucode_sel ? ucode[e] : mem_march_c_element(e);
  endfunction

  function bit program_valid();
    for (int e = 0; e < program_length(); e++) begin
      logic [31:0] word;
      word = program_element(e);
      if (word[17:16] != 2'd3 && (word[14:12] == 3'd0 || word[14:12] == 3'd7)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // program_ops(): operation and pause cycles of one memory
  function longint unsigned program_ops();
    longint unsigned total;
    total = 0;
    for (int e = 0; e < program_length(); e++) begin
      logic [31:0] word;
      word = program_element(e);
      if (word[17:16] == 2'd3) total += pause;
      else total += MEM_DEPTH * word[14:12];
    end
    return total;
  endfunction

  // march(m, when): applies the program to memory m, returns the count after it
  function longint unsigned march(int m, longint unsigned when);
    for (int e = 0; e < program_length(); e++) begin
      logic [31:0] word;
      word = program_element(e);
      if (word[17:16] == 2'd3) begin
        if (decay_mem == m && decay_element == e) begin
          words[m][decay_addr][decay_bit] = !words[m][decay_addr][decay_bit];
        end
        when += pause;
        continue;
      end
      for (int k = 0; k < MEM_DEPTH; k++) begin
        int a;
        logic [63:0] background;
        a = mem_address((word[17:16] == 2'd1) ? MEM_DEPTH - 1 - k : k, row_fast);
        background = mem_background(bg, a);
        for (int op = 0; op < word[14:12]; op++) begin
          logic [63:0] data;
          data = word[2*op] ? ~background : background;
          if (word[2*op+1]) begin
            sram_write(m, a, data);
          end else begin
            logic [63:0] diff;
            diff = sram_read(m, a) ^ data;
            if (diff != 0) misses.push_back('{m, a, e, op, {8'h00, diff}, when});
          end
          when++;
        end
      end
    end
    return when;
  endfunction

  // run_destructive(): a run of the selected program on every enabled memory
  virtual function void run_destructive();
    clear_result();
    if (!program_valid()) begin
      status = MB_ST_FAIL;
      code   = MB_CODE_MEM_CFG;
      item   = 8'hFF;
      return;
    end
    for (int g = 0; g < ngroup; g++) begin
      longint unsigned when;
      when = 0;
      for (int j = 0; j < nmem / ngroup; j++) begin
        int m;
        m = g * (nmem / ngroup) + j;
        if (!mem_en[m]) continue;
        if (weight[m] > budget) begin
          skip_map[m] = 1'b1;
          continue;
        end
        when = march(m, when) + MEM_GAP_CYCLES;
      end
      lane_ops[g] = when;
    end
    finish_log();
    if (fail_map != 0) begin
      status = MB_ST_FAIL;
      code   = MB_CODE_MEM_FAIL;
      item   = 8'(lowest(fail_map));
    end else if (skip_map != 0) begin
      status = MB_ST_FAIL;
      code   = MB_CODE_MEM_BUDGET;
      item   = 8'(lowest(skip_map));
    end
  endfunction

  // run_transparent(m, first, count): the transparent element on count words
  function void run_transparent(int m, int first, int count);
    clear_result();
    transparent_run = 1'b1;
    if (build == 1 || m >= nmem || !mem_en[m]) begin
      // no memory is at fault when the build has no transparent mode
      status = MB_ST_FAIL;
      code   = MB_CODE_MEM_CFG;
      item   = (build == 1) ? 8'hFF : 8'(m);
      next_addr = first;
      return;
    end
    for (int i = 0; i < count; i++) begin
      int a;
      logic [63:0] original;
      logic [63:0] diff;
      a = (first + i) % MEM_DEPTH;
      original = sram_read(m, a);
      sram_write(m, a, ~original);
      diff = sram_read(m, a) ^ ~original;
      if (diff != 0) misses.push_back('{m, a, 0, 2, {8'h00, diff}, 7 * i + 4});
      sram_write(m, a, original);
      diff = sram_read(m, a) ^ original;
      if (diff != 0) misses.push_back('{m, a, 0, 4, {8'h00, diff}, 7 * i + 6});
    end
    next_addr = (first + count) % MEM_DEPTH;
    lane_ops[m/(nmem/ngroup)] = MEM_TR_WORD_CYCLES * count;
    finish_log();
    if (fail_map != 0) begin
      status = MB_ST_FAIL;
      code   = MB_CODE_MEM_FAIL;
      item   = 8'(m);
    end
  endfunction

  // Misses of all lanes in time order; one cycle of several lanes is kept in
  // memory order, which the tests never depend on.
  function void finish_log();
    misses.sort(x) with ({x.when, 8'(x.mem)});
    foreach (misses[i]) begin
      fail_map[misses[i].mem] = 1'b1;
      if (log.size() < MEM_LOG_DEPTH) log.push_back(misses[i]);
      else overflow++;
    end
  endfunction

  function int lowest(logic [15:0] map);
    for (int m = 0; m < 16; m++) if (map[m]) return m;
    return 0;
  endfunction

  virtual function longint unsigned run_ops();
    longint unsigned longest;
    longest = 0;
    foreach (lane_ops[g]) if (lane_ops[g] > longest) longest = lane_ops[g];
    return longest;
  endfunction

  // events(top): the run's fault events, budget skips first
  virtual function void events(mb_tlm top);
    if (code == MB_CODE_MEM_CFG) begin
      top.flt_event(MB_SRC_MEM_CFG, MB_CODE_MEM_CFG, item);
      return;
    end
    for (int m = 0; m < 16; m++) if (skip_map[m]) top.flt_event(MB_SRC_MEM_CFG, MB_CODE_MEM_BUDGET, 8'(m));
    foreach (log[i]) top.flt_event(MB_SRC_MEM, MB_CODE_MEM_FAIL, 8'(log[i].mem));
  endfunction

  // stage(top, cycles): the MEM engine as the sequencer sees it
  function void stage(mb_tlm top, int unsigned cycles);
    top.set_engine(MB_STG_MEM, status, MB_UNIT_MBIST, code, item, cycles);
  endfunction
endclass

// Rotation, resume points and coverage of the run-time scheduler.
class mb_tlm_rts;
  logic [31:0] item_en;
  int          mem_words;
  int          prescale;
  int          period;

  int          current;
  bit          had_slice;  // the current item has had a slice
  bit          preempted;
  int          seg           [4];
  logic [3:0]  seg_done      [4];
  int          mem_addr      [16];
  int          mem_done      [16];
  logic [31:0] covered;
  int unsigned slices;
  int unsigned preempts;

  function new();
    reset();
  endfunction

  function void reset();
    item_en   = 32'hFFFF_000F;
    mem_words = 256;
    prescale  = 95_999;
    period    = 1000;
    current   = 0;
    had_slice = 1'b0;
    preempted = 1'b0;
    foreach (seg[d]) begin
      seg[d] = 0;
      seg_done[d] = '0;
    end
    foreach (mem_addr[m]) begin
      mem_addr[m] = 0;
      mem_done[m] = 0;
    end
    covered  = '0;
    slices   = 0;
    preempts = 0;
  endfunction

  // window_slice(open): an idle scheduler that sees the window open for that
  // many cycles starts a slice only if its request rises before the close
  static function bit window_slice(int open);
    return open > RTS_REQ_CYCLES;
  endfunction

  function bit eligible(int i, logic [3:0] svc_mask);
    if (!item_en[i]) return 1'b0;
    if (i < 4) return svc_mask != 0;
    return i >= RTS_FIRST_MEM_ITEM;
  endfunction

  // next_item(svc_mask): the item of the next slice, -1 if none is eligible.
  // The rotation moves on after every slice, a preempted one included, so a
  // domain whose interval never fits a window cannot hold it.
  function int next_item(logic [3:0] svc_mask);
    if (!had_slice && eligible(current, svc_mask)) return current;
    for (int i = current + 1; i < 32; i++) if (eligible(i, svc_mask)) return i;
    for (int i = 0; i < 32; i++) if (eligible(i, svc_mask)) return i;
    return -1;
  endfunction

  // prepare(svc_mask): takes the next item as the current one
  function int prepare(logic [3:0] svc_mask);
    int i;
    i = next_item(svc_mask);
    if (i >= 0 && i != current) begin
      current   = i;
      had_slice = 1'b0;
      preempted = 1'b0;
    end
    return i;
  endfunction

  // segment(d, svc_mask): service segment of a domain's next slice
  function int segment(int d, logic [3:0] svc_mask);
    for (int k = 0; k < 4; k++) if (svc_mask[(seg[d]+k)%4]) return (seg[d] + k) % 4;
    return seg[d];
  endfunction

  function int next_segment(int s, logic [3:0] svc_mask);
    for (int k = 1; k <= 4; k++) if (svc_mask[(s+k)%4]) return (s + k) % 4;
    return s;
  endfunction

  // slice_end(i, run_seg, words, result, next): applies one slice result
  function void slice_end(int i, int run_seg, int words, logic [22:0] result, int next,
                          logic [3:0] svc_mask);
    logic [2:0] st;
    st = result[22:20];
    had_slice = 1'b1;
    current = i;
    slices++;
    preempted = (st == MB_ST_ABORTED);
    if (preempted) preempts++;
    if (i < 4) begin
      if (st == MB_ST_ABORTED) return;
      if (st == MB_ST_PASS) seg_done[i][run_seg] = 1'b1;
      seg[i] = next_segment(run_seg, svc_mask);
      if ((seg_done[i] & svc_mask) == svc_mask) begin
        seg_done[i] = '0;
        covered[i]  = 1'b1;
      end
    end else begin
      int m;
      int moved;
      m = i - RTS_FIRST_MEM_ITEM;
      moved = (next - mem_addr[m] + MEM_DEPTH) % MEM_DEPTH;
      if (result[19:16] != MB_UNIT_MBIST || result[15:8] == MB_CODE_MEM_CFG || moved > words) return;
      mem_addr[m] = next;
      if (st != MB_ST_FAIL) mem_done[m] += moved;
      if (mem_done[m] >= MEM_DEPTH) begin
        mem_done[m] -= MEM_DEPTH;
        covered[i] = 1'b1;
      end
    end
  endfunction
endclass
