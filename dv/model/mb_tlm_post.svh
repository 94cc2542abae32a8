// WHOLE POWER-ON TEST
localparam int POST_SAMPLES = 16;
localparam int POST_SUP_START = 3;  // start to the first conversion
localparam int POST_SUP_GAP = 2;  // adc_done_i to the next start
localparam int POST_SUP_EVAL = 23;  // last adc_done_i of a passing run to done
localparam int POST_SUP_QUIET = 255;  // no conversion after a reset
localparam int POST_MEM_WORDS = 4096;
localparam int POST_MEM_RELEASE = 64;  // per memory: holding time, budget release, start
localparam int POST_IMG_TAIL = 3;
localparam int POST_LB_START = 5 + 3 + 2;  // iso_req, clamp, scan_en rise, ack not counted
localparam int POST_LB_EXIT = 6;  // leave to done, without the domain reset

// One failing memory cell as the March log records it
typedef struct {
  int          memory;
  int          element;
  int          operation;
  int          address;
  logic [71:0] bits;
} post_log_entry_t;

// One fault event that the whole test expects, with its time from the start
typedef struct {
  int          source;
  logic [7:0]  code;
  logic [7:0]  item;
  int unsigned count;
  int unsigned at;
} post_event_t;

// One interval record of the logic program
typedef struct {
  int patterns;
  int pre;
  int post;
  int pulses;
  bit low_power;
} post_record_t;

class mb_tlm_post;
  int                build;
  int                ndom;
  int                nmem;
  int                ngrp;
  int                nrail;
  int                nclk;
  bit                repair_en;  // CTRL.EN of window 10: the MEM stage loads the chain first

  // EXPECTED ENGINE RESULTS AND CYCLE BOUNDS
  logic        [2:0] status[NSTG];
  logic        [3:0] unit  [NSTG];
  logic        [7:0] code  [NSTG];
  logic        [7:0] item  [NSTG];
  int unsigned       low   [NSTG];
  int unsigned       high  [NSTG];

  // MARCH LOG AND FAULT EVENTS
  post_log_entry_t   log   [$];
  post_event_t       events[$];

  function new(int build_sel = 0);
    build = build_sel;
    ndom  = (build == 1) ? 1 : 4;
    nmem  = (build == 1) ? 4 : 16;
    ngrp  = (build == 1) ? 1 : 4;
    nrail = (build == 1) ? 4 : 8;
    nclk  = (build == 1) ? 2 : 4;
    repair_en = 1'b1;
    clear();
  endfunction

  function void clear();
    for (int s = 0; s < NSTG; s++) begin
      status[s] = MB_ST_PASS;
      code[s]   = MB_CODE_NONE;
      item[s]   = 8'd0;
      low[s]    = 0;
      high[s]   = 0;
    end
    unit[MB_STG_SUP]   = MB_UNIT_SUP;
    unit[MB_STG_CLK]   = MB_UNIT_CLK;
    unit[MB_STG_MEM]   = MB_UNIT_MBIST;
    unit[MB_STG_LOGIC] = MB_UNIT_LBIST;
    unit[MB_STG_IMG]   = MB_UNIT_CRC;
    log.delete();
    events.delete();
  endfunction

  // SUPPLY STAGE
  // sup_pass(rails, latency, quiet): every rail inside its window; quiet adds
  // the wait for the first conversion after a reset, monitoring the wait for
  // the conversion in flight.
  function void sup_pass(int rails, int latency, bit quiet = 1'b0, bit monitoring = 1'b0);
    int unsigned length;
    length = POST_SUP_START + (POST_SAMPLES * rails - 1) * (latency + POST_SUP_GAP) + latency +
        POST_SUP_EVAL;
    status[MB_STG_SUP] = MB_ST_PASS;
    code[MB_STG_SUP]   = MB_CODE_NONE;
    item[MB_STG_SUP]   = 8'd0;
    low[MB_STG_SUP]    = length;
    high[MB_STG_SUP]   = length + (quiet ? POST_SUP_QUIET : 0) +
        (monitoring ? latency + POST_SUP_GAP + 4 : 0) + 8;
  endfunction

  // sup_fail(position, rail, fail_code, latency): the rail at that position of
  // the order is out of its window; one more conversion may still be in flight
  function void sup_fail(int position, int rail, logic [7:0] fail_code, int latency);
    int unsigned length;
    length = POST_SUP_START + (POST_SAMPLES * (position + 1) - 1) * (latency + POST_SUP_GAP) +
        latency;
    status[MB_STG_SUP] = MB_ST_FAIL;
    code[MB_STG_SUP]   = fail_code;
    item[MB_STG_SUP]   = 8'(rail);
    low[MB_STG_SUP]    = length;
    high[MB_STG_SUP]   = length + latency + POST_SUP_GAP + POST_SUP_EVAL + 16;
    add_event(MB_SRC_SUP, fail_code, 8'(rail), 1, length);
  endfunction

  // CLOCK STAGE
  // clk_first(window): every clock checked from scratch with clk on the
  // oscillator until the source clock passes, then at 96 MHz
  function void clk_first(int window);
    status[MB_STG_CLK] = MB_ST_PASS;
    code[MB_STG_CLK]   = MB_CODE_NONE;
    item[MB_STG_CLK]   = 8'd0;
    low[MB_STG_CLK]    = 2 * window + 6 * window;
    high[MB_STG_CLK]   = (3 * window + 16) + 6 * (3 * window + 16) + 64;
  endfunction

  // clk_again(): every clock already monitored, so the run ends at once
  function void clk_again();
    status[MB_STG_CLK] = MB_ST_PASS;
    code[MB_STG_CLK]   = MB_CODE_NONE;
    item[MB_STG_CLK]   = 8'd0;
    low[MB_STG_CLK]    = 8;
    high[MB_STG_CLK]   = 160;
  endfunction

  // clk_lock_timeout(clock, lock, window): a PLL never locks while clk stays
  // on the oscillator; the stage ends DEGRADED at the lock timeout
  function void clk_lock_timeout(int clock, int lock, int window);
    status[MB_STG_CLK] = MB_ST_DEGRADED;
    code[MB_STG_CLK]   = MB_CODE_CLK_LOCK_TO;
    item[MB_STG_CLK]   = 8'(clock);
    low[MB_STG_CLK]    = lock;
    high[MB_STG_CLK]   = lock + 3 * window + 64;
    add_event(MB_SRC_CLK, MB_CODE_CLK_LOCK_TO, 8'(clock), 1, lock);
  endfunction

  // MEMORY STAGE
  function int unsigned march_cycles(int memories_per_lane);
    return memories_per_lane * (10 * POST_MEM_WORDS);
  endfunction

  function void mem_pass();
    status[MB_STG_MEM] = MB_ST_PASS;
    code[MB_STG_MEM]   = MB_CODE_NONE;
    item[MB_STG_MEM]   = 8'd0;
    low[MB_STG_MEM]    = march_cycles(nmem / ngrp) + (repair_en ? 2 * REP_W * nmem : 0);
    high[MB_STG_MEM]   = low[MB_STG_MEM] + (nmem / ngrp) * POST_MEM_RELEASE + 32 +
        (repair_en ? REP_LOAD_SLACK : 0);
  endfunction

  // mem_stuck(memory, address, bit, value): March C- on a solid background
  // reads the cell wrongly in elements 1, 3 and 5 (stuck at 1) or 2 and 4
  // (stuck at 0), always in the first operation of the element.
  function void mem_stuck(int memory, int address, int bit_index, bit value);
    int elements[$];
    int position;
    mem_pass();
    elements = value ? '{1, 3, 5} : '{2, 4};
    foreach (elements[i]) begin
      post_log_entry_t entry;
      entry.memory    = memory;
      entry.element   = elements[i];
      entry.operation = 0;
      entry.address   = address;
      entry.bits      = 72'd1 << bit_index;
      log.push_back(entry);
    end
    position = memory % (nmem / ngrp);
    status[MB_STG_MEM] = MB_ST_FAIL;
    code[MB_STG_MEM]   = MB_CODE_MEM_FAIL;
    item[MB_STG_MEM]   = 8'(memory);
    add_event(MB_SRC_MEM, MB_CODE_MEM_FAIL, 8'(memory), elements.size(),
              march_cycles(position) + 2 * POST_MEM_WORDS);
  endfunction

  function logic [31:0] log_info(int index);
    post_log_entry_t entry;
    entry = log[index];
    return {4'(entry.memory), 1'b0, 3'(entry.element), 1'b0, 3'(entry.operation), 8'd0,
            12'(entry.address)};
  endfunction

  // LOGIC STAGE
  // logic_cycles(records, segments, chain): POST over its two pairs, or
  // domain 0 alone in the small build, from the timeline of the logic test
  function int unsigned logic_pair_cycles(post_record_t records[$], int segment_ends, int chain,
                                          int ack, int reset_length);
    int unsigned length;
    int interval_gap;
    int segment_gap;
    int first_shift;
    interval_gap = (build == 1) ? 11 : 13;
    segment_gap = (build == 1) ? 23 : 23 + 5;
    first_shift = (build == 1) ? 13 : 17;
    length = POST_LB_START + ack + first_shift;
    foreach (records[r]) begin
      int shift;
      shift = records[r].low_power ? 2 * chain : chain;
      length += shift + records[r].patterns *
          (2 + records[r].pre + records[r].pulses + records[r].post + shift);
    end
    length += (records.size() - segment_ends) * (interval_gap - 1);
    length += (segment_ends - 1) * (segment_gap - 1);
    length += POST_LB_EXIT + reset_length;
    return length;
  endfunction

  function void logic_pass(post_record_t records[$], int segment_ends, int chain, int ack,
                           int reset_length);
    int unsigned pair;
    int pairs;
    pairs = (build == 1) ? 1 : 2;
    pair = logic_pair_cycles(records, segment_ends, chain, ack, reset_length);
    status[MB_STG_LOGIC] = MB_ST_PASS;
    code[MB_STG_LOGIC]   = MB_CODE_NONE;
    item[MB_STG_LOGIC]   = 8'd0;
    low[MB_STG_LOGIC]    = pairs * pair - pairs * 16;
    high[MB_STG_LOGIC]   = pairs * pair + pairs * 64;
  endfunction

  // logic_misr(domain, first_pair_cycles): the signature of domain fails at
  // the end of the first POST segment, which ends the run
  function void logic_misr(int domain, post_record_t first_segment[$], int chain, int ack,
                           int reset_length, int unsigned pair_cycles);
    int unsigned earlier;
    int unsigned part;
    earlier = (domain >= 2) ? pair_cycles : 0;
    part = logic_pair_cycles(first_segment, 1, chain, ack, reset_length);
    status[MB_STG_LOGIC] = MB_ST_FAIL;
    code[MB_STG_LOGIC]   = MB_CODE_LB_MISR;
    item[MB_STG_LOGIC]   = 8'(domain);
    low[MB_STG_LOGIC]    = earlier + part - 32;
    high[MB_STG_LOGIC]   = earlier + part + 96;
    add_event(MB_SRC_LOGIC, MB_CODE_LB_MISR, 8'(domain), 1, earlier + part);
  endfunction

  // IMAGE STAGE
  function void img_run(int unsigned words, int waits, logic [31:0] crc, logic [31:0] trailer);
    status[MB_STG_IMG] = (crc == trailer) ? MB_ST_PASS : MB_ST_FAIL;
    code[MB_STG_IMG]   = (crc == trailer) ? MB_CODE_NONE : MB_CODE_IMG_CRC;
    item[MB_STG_IMG]   = 8'd0;
    low[MB_STG_IMG]    = words * (waits + 1) + POST_IMG_TAIL;
    high[MB_STG_IMG]   = low[MB_STG_IMG] + 4;
    if (crc != trailer) add_event(MB_SRC_IMG, MB_CODE_IMG_CRC, 8'd0, 1, low[MB_STG_IMG]);
  endfunction

  // FAULT EVENTS
  function void add_event(int source, logic [7:0] event_code, logic [7:0] event_item,
                          int unsigned count, int unsigned at);
    events.push_back('{source, event_code, event_item, count, at});
  endfunction

  // apply(model): the engines for mb_tlm.post(), each at its least length;
  // returns the spread to add to the latest finish
  function int unsigned apply(mb_tlm model);
    int unsigned spread;
    spread = 0;
    for (int s = 0; s < NSTG; s++) begin
      model.set_engine(s, status[s], unit[s], code[s], item[s], low[s]);
      if (s != MB_STG_IMG) spread += high[s] - low[s];
    end
    return spread;
  endfunction

  // raise(model, stages): the engine fault events of the stages that ran,
  // earliest stage first, into the fault collector of the model
  function void raise(mb_tlm model, logic [NSTG-1:0] stages);
    post_event_t ordered[$];
    ordered = events;
    for (int i = 1; i < ordered.size(); i++) begin
      for (int j = i; j > 0 && event_key(ordered[j]) < event_key(ordered[j-1]); j--) begin
        post_event_t swap;
        swap = ordered[j];
        ordered[j] = ordered[j-1];
        ordered[j-1] = swap;
      end
    end
    foreach (ordered[i]) begin
      if (!stages[event_stage(ordered[i].source)]) continue;
      for (int n = 0; n < ordered[i].count; n++)
        model.flt_event(ordered[i].source, ordered[i].code, ordered[i].item);
    end
  endfunction

  function longint unsigned event_key(post_event_t entry);
    return longint'(event_stage(entry.source)) * 64'd4_000_000 + entry.at;
  endfunction

  // IMG overlaps MEM and LOGIC but fails early, so it sorts with MEM.
  function int event_stage(int source);
    case (source)
      MB_SRC_SUP: return MB_STG_SUP;
      MB_SRC_CLK: return MB_STG_CLK;
      MB_SRC_MEM: return MB_STG_MEM;
      MB_SRC_LOGIC: return MB_STG_LOGIC;
      default: return MB_STG_MEM;
    endcase
  endfunction

  // post_window(model, spread): the latest finish with the spread of the engines
  function int unsigned post_window(mb_tlm model, int unsigned spread);
    return model.post_max + spread;
  endfunction

endclass
