// SUPPLY DIGEST
localparam int SUP_GROUP = 16;
localparam int SUP_DEV_LIMIT = 2047;
localparam int SUP_START_CYCLES = 3;  // start to the first conversion
localparam int SUP_GAP_CYCLES = 2;  // adc_done_i to the next start
localparam int SUP_EVAL_CYCLES = 23;  // last adc_done_i of a passing run to done
localparam int SUP_QUIET_CYCLES = 255;  // no conversion after a reset

// sup_sum(samples): sum of the 8th and 9th smallest, twice the median
function automatic int sup_sum(input int samples[SUP_GROUP]);
  int sorted[SUP_GROUP];
  sorted = samples;
  sorted.sort();
  return sorted[7] + sorted[8];
endfunction

// sup_dev(sum, nom): per-mil deviation of sum/2 from nom, halves away from zero
function automatic int sup_dev(input int sum, input int nom);
  longint distance;
  longint magnitude;
  if (nom == 0) return 0;
  distance  = longint'(sum) - 2 * longint'(nom);
  magnitude = (1000 * (distance < 0 ? -distance : distance) + nom) / (2 * nom);
  if (magnitude > SUP_DEV_LIMIT) magnitude = SUP_DEV_LIMIT;
  return (distance > 0) ? int'(magnitude) : -int'(magnitude);
endfunction

function automatic bit sup_outside(input int dev, input int window);
  return ((dev < 0) ? -dev : dev) > window;
endfunction

function automatic logic [7:0] sup_window_code(input int dev);
  return (dev < 0) ? MB_CODE_SUP_LOW : MB_CODE_SUP_HIGH;
endfunction

// sup_monitor_out(was_out, dev, window, hyst): out flag after one monitored measurement
function automatic bit sup_monitor_out(input bit was_out, input int dev, input int window,
                                       input int hyst);
  int magnitude;
  magnitude = (dev < 0) ? -dev : dev;
  if (!was_out) return magnitude > window;
  if (hyst < window) return magnitude > window - hyst;
  return dev != 0;
endfunction

// sup_run_cycles(rails, latency): start to done of a passing run with nothing in flight
function automatic int unsigned sup_run_cycles(input int rails, input int unsigned latency);
  return SUP_START_CYCLES + (SUP_GROUP * rails - 1) * (latency + SUP_GAP_CYCLES) + latency +
      SUP_EVAL_CYCLES;
endfunction

// sup_last_done(first_start, conversions, latency): cycle of the run's last
// adc_done_i, from the start of its first conversion, nothing timing out
function automatic longint sup_last_done(input longint first_start, input int conversions,
                                         input int unsigned latency);
  return first_start + longint'(conversions - 1) * (latency + SUP_GAP_CYCLES) + latency;
endfunction

// sup_last_abort(last_done): last cycle in which a rising abort gives ABORTED
function automatic longint sup_last_abort(input longint last_done);
  return last_done - 1;
endfunction

// sup_done(last_done): done of a run that keeps its own passing result
function automatic longint sup_done(input longint last_done);
  return last_done + SUP_EVAL_CYCLES;
endfunction

// sup_timeout_cycles(conversion, latency, timeout): start to the timeout of
// the run's conversion with that index, all earlier ones answered
function automatic int unsigned sup_timeout_cycles(input int conversion, input int unsigned latency,
                                                   input int unsigned timeout);
  return SUP_START_CYCLES + conversion * (latency + SUP_GAP_CYCLES) + timeout;
endfunction

// sup_default_window(build, rail): reset WINDOW by rail type
function automatic int sup_default_window(input int build, input int rail);
  if (build == 1) return (rail == 0) ? 30 : (rail == 1) ? 50 : 20;
  return (rail <= 2) ? 30 : (rail <= 5) ? 50 : 20;
endfunction

// Register state of mb_sup as the tests set it, and the run and monitoring rules.
class mb_tlm_sup;
  int build;
  int nrail;

  // CONFIGURATION
  bit mon_en;
  int order[8];
  int count;
  int unsigned timeout;
  int nom[8];
  int window[8];
  int hyst[8];
  int parent[8];
  bit no_parent[8];

  // STATUS
  bit [7:0] passed;
  bit [7:0] out;
  bit [7:0] held;  // monitored conversion timed out, no good measurement since
  bit [7:0] mon;
  bit armed;
  int stat_sum[8];
  int stat_dev[8];
  bit stat_valid[8];
  bit stat_unknown[8];  // measured with NOM zero, DEV not defined
  int stall_entry;  // order entry whose conversion times out, or -1
  logic [2:0] result_status;
  logic [7:0] result_code;
  logic [7:0] result_item;

  function new(int build_sel = 0);
    build = build_sel;
    nrail = (build == 1) ? 4 : 8;
    power_on_reset();
  endfunction

  function void config_defaults();
    mon_en  = 1'b1;
    count   = nrail;
    timeout = 256;
    for (int r = 0; r < 8; r++) begin
      order[r]     = r;
      nom[r]       = 'h800;
      window[r]    = (r < nrail) ? sup_default_window(build, r) : 0;
      hyst[r]      = 5;
      parent[r]    = 0;
      no_parent[r] = 1'b1;
    end
  endfunction

  function void clear_status();
    passed = '0;
    mon    = '0;
    armed  = 1'b0;
    stall_entry = -1;
    foreach (stat_valid[r]) begin
      stat_valid[r] = 1'b0;
      stat_unknown[r] = 1'b0;
      stat_sum[r] = 0;
      stat_dev[r] = 0;
    end
    result_status = MB_ST_NOT_RUN;
    result_code   = MB_CODE_NONE;
    result_item   = 8'd0;
  endfunction

  function void power_on_reset();
    config_defaults();
    clear_status();
    out  = '0;
    held = '0;
  endfunction

  // OUT and the held timeouts survive a warm reset, everything else returns to reset
  function void warm_reset();
    config_defaults();
    clear_status();
  endfunction

  function logic [31:0] order_word();
    logic [31:0] word;
    word = '0;
    for (int k = 0; k < 8; k++) word[3*k+:3] = 3'(order[k]);
    word[27:24] = 4'(count);
    return word;
  endfunction

  function logic [31:0] win_word(int rail);
    return {6'd0, 10'(hyst[rail]), 6'd0, 10'(window[rail])};
  endfunction

  function logic [31:0] parent_word(int rail);
    return {28'd0, no_parent[rail], 3'(parent[rail])};
  endfunction

  function logic [31:0] status_word(bit busy, bit mon_active);
    return {mon, passed, out, 6'd0, mon_active, busy};
  endfunction

  function logic [31:0] stat_word(int rail);
    return {2'b00, out[rail], stat_valid[rail], 12'(stat_dev[rail]), 3'd0, 13'(stat_sum[rail])};
  endfunction

  function bit order_valid();
    if (count < 1 || count > 8) return 1'b0;
    for (int k = 0; k < count; k++) if (order[k] >= nrail) return 1'b0;
    return 1'b1;
  endfunction

  // measure(rail, sum): RAIL_STAT after a measurement
  function void measure(int rail, int sum);
    stat_unknown[rail] = 1'b0;
    stat_sum[rail] = sum;
    stat_dev[rail] = sup_dev(sum, nom[rail]);
    stat_valid[rail] = 1'b1;
  endfunction

  // run(sum): one SUP run from each rail's measured sum; returns how many
  // rails the run measures up to its result
  function int run(int sum[8]);
    int rail;
    passed = '0;
    if (!order_valid()) begin
      result_status = MB_ST_FAIL;
      result_code   = MB_CODE_SUP_CFG;
      result_item   = 8'hFF;
      return 0;
    end
    for (int k = 0; k < count; k++) begin
      rail = order[k];
      if (k == stall_entry) begin
        result_status = MB_ST_FAIL;
        result_code   = MB_CODE_SUP_ADC_TO;
        result_item   = 8'(rail);
        return k;
      end
      if (nom[rail] == 0 || (!no_parent[rail] && !passed[parent[rail]])) begin
        result_status = MB_ST_FAIL;
        result_code   = MB_CODE_SUP_CFG;
        result_item   = 8'(rail);
        if (nom[rail] == 0) stat_unknown[rail] = 1'b1;
        else measure(rail, sum[rail]);
        return k + 1;
      end
      measure(rail, sum[rail]);
      out[rail]  = sup_outside(stat_dev[rail], window[rail]);
      held[rail] = 1'b0;
      if (out[rail]) begin
        result_status = MB_ST_FAIL;
        result_code   = sup_window_code(stat_dev[rail]);
        result_item   = 8'(rail);
        return k + 1;
      end
      passed[rail] = 1'b1;
    end
    result_status = MB_ST_PASS;
    result_code   = MB_CODE_NONE;
    result_item   = 8'd0;
    armed         = 1'b1;
    mon           = passed;
    return count;
  endfunction

  // monitor(rail, sum): one monitored measurement; returns 1 when the rail goes out
  function bit monitor(int rail, int sum);
    bit was_out;
    was_out = out[rail];
    measure(rail, sum);
    out[rail] = sup_monitor_out(was_out, stat_dev[rail], window[rail], hyst[rail]);
    if (held[rail] && !sup_monitor_out(1'b1, stat_dev[rail], window[rail], hyst[rail]))
      held[rail] = 1'b0;
    return out[rail] && !was_out;
  endfunction

  // monitor_timeout(rail): a monitored conversion of the rail was not
  // answered. The rail then counts as faulty until a later measurement of it
  // comes back inside its window less the hysteresis, as an out rail does.
  function void monitor_timeout(int rail);
    held[rail] = 1'b1;
  endfunction

  // cause(): level of the MB_SRC_SUP cause outside event cycles
  function bit cause();
    return (out | held) != 0;
  endfunction

  // result_record(): the engine result in the bank's record layout
  function logic [31:0] result_record();
    return record(result_status, MB_UNIT_SUP, result_code, result_item);
  endfunction

endclass

// BOOT-IMAGE READER
localparam int IMG_BURST_WORDS = 16;

typedef struct {
  logic [31:0] addr;
  bit          nonseq;
  bit          incr16;
} img_transfer_t;

// img_cfg_bad(base, len): config error at start
function automatic bit img_cfg_bad(input logic [31:0] base, input logic [31:0] len);
  return len[1:0] != 2'b00 || len < 8 || base[1:0] != 2'b00 ||
      ({1'b0, base} + {1'b0, len} - 33'd1) > 33'h0_FFFF_FFFF;
endfunction

// img_cycles(words, waits): start to done with no ERROR response
function automatic int unsigned img_cycles(input int unsigned words, input int unsigned waits);
  return words * (waits + 1) + 3;
endfunction

// img_plan(base, len, plan): every transfer of a run without ERROR responses
function automatic void img_plan(input logic [31:0] base, input logic [31:0] len,
                                 ref img_transfer_t plan[$]);
  logic [31:0] addr;
  int unsigned left;
  plan.delete();
  addr = base;
  left = len / 4;
  while (left != 0) begin
    if (addr[5:0] == 6'd0 && left >= IMG_BURST_WORDS) begin
      for (int beat = 0; beat < IMG_BURST_WORDS; beat++) begin
        plan.push_back('{addr, beat == 0, 1'b1});
        addr += 4;
      end
      left -= IMG_BURST_WORDS;
    end else begin
      plan.push_back('{addr, 1'b1, 1'b0});
      addr += 4;
      left--;
    end
  end
endfunction

// img_accept(first_accept, index, waits): cycle in which the address phase
// of transfer index is accepted, the first one accepted in first_accept
function automatic longint img_accept(input longint first_accept, input int index,
                                      input int unsigned waits);
  return first_accept + longint'(index) * (waits + 1);
endfunction

// img_burst_ends(base, len, ends): index of the last transfer of every burst,
// a SINGLE counting as a burst of one
function automatic void img_burst_ends(input logic [31:0] base, input logic [31:0] len,
                                       ref int ends[$]);
  img_transfer_t plan[$];
  img_plan(base, len, plan);
  ends.delete();
  foreach (plan[i]) if (i + 1 == plan.size() || plan[i+1].nonseq) ends.push_back(i);
endfunction

// img_last_abort(base, len, waits, first_accept): last cycle in which a rising
// abort gives ABORTED, the acceptance of the next-to-last burst's last
// address phase. An image of one burst always ends with its own result (-1).
function automatic longint img_last_abort(input logic [31:0] base, input logic [31:0] len,
                                          input int unsigned waits, input longint first_accept);
  int ends[$];
  img_burst_ends(base, len, ends);
  if (ends.size() < 2) return -1;
  return img_accept(first_accept, ends[ends.size()-2], waits);
endfunction

// img_words_read(base, len, waits, first_accept, rise): words a run reads when
// its abort rises in cycle rise. A burst starts only if the abort was not
// yet high when the last address phase before it was accepted.
function automatic int img_words_read(input logic [31:0] base, input logic [31:0] len,
                                      input int unsigned waits, input longint first_accept,
                                      input longint rise);
  int ends[$];
  img_burst_ends(base, len, ends);
  foreach (ends[b]) begin
    if (b + 1 < ends.size() && rise <= img_accept(first_accept, ends[b], waits)) return ends[b] + 1;
  end
  return int'(len / 4);
endfunction

// img_done(last_beat, aborted): done after the last data phase
function automatic longint img_done(input longint last_beat, input bit aborted);
  return last_beat + (aborted ? 3 : 2);
endfunction

// img_result(crc, trailer): result of a run that read its trailer
function automatic logic [31:0] img_result(input logic [31:0] crc, input logic [31:0] trailer);
  if (crc == trailer) return record(MB_ST_PASS, MB_UNIT_CRC, MB_CODE_NONE, 8'd0);
  return record(MB_ST_FAIL, MB_UNIT_CRC, MB_CODE_IMG_CRC, 8'd0);
endfunction

// img_status_word(rec, retries): IMG_STATUS after done
function automatic logic [31:0] img_status_word(input logic [31:0] rec, input int unsigned retries);
  return {12'd0, 4'((retries > 15) ? 15 : retries), rec[15:8], 3'd0, rec[2:0], 2'b10};
endfunction

// FAULT EVENTS OF BOTH ENGINES
// eng_result_event(tlm, rec): the event an engine result raises, if any
function automatic void eng_result_event(mb_tlm tlm, logic [31:0] rec);
  logic [7:0] code;
  code = rec[15:8];
  if (rec[2:0] != MB_ST_FAIL) return;
  case (code)
    MB_CODE_SUP_LOW, MB_CODE_SUP_HIGH, MB_CODE_SUP_ADC_TO:
    tlm.flt_event(MB_SRC_SUP, code, rec[23:16]);
    MB_CODE_SUP_CFG: tlm.flt_event(MB_SRC_SUP_CFG, code, rec[23:16]);
    MB_CODE_IMG_CRC, MB_CODE_IMG_BUS: tlm.flt_event(MB_SRC_IMG, code, 8'd0);
    MB_CODE_IMG_CFG: tlm.flt_event(MB_SRC_IMG_CFG, code, 8'd0);
    default: ;
  endcase
endfunction

// eng_post_events(tlm): events of SUP and IMG results in a predicted POST,
// in the order of the model's failure times
function automatic void eng_post_events(mb_tlm tlm);
  int stages[2];
  stages = '{MB_STG_SUP, MB_STG_IMG};
  if (tlm.fail_time[MB_STG_IMG] != 0 && tlm.fail_time[MB_STG_IMG] < tlm.fail_time[MB_STG_SUP])
    stages = '{MB_STG_IMG, MB_STG_SUP};
  foreach (stages[i]) begin
    logic [31:0] rec;
    rec = tlm.stage_rec[stages[i]];
    if (rec[7:4] == MB_UNIT_SUP || rec[7:4] == MB_UNIT_CRC) eng_result_event(tlm, rec);
  end
endfunction

// eng_supply_event(tlm, code, rail): a monitored rail going out
function automatic void eng_supply_event(mb_tlm tlm, logic [7:0] code, int rail);
  tlm.flt_event(MB_SRC_SUP, code, 8'(rail));
endfunction
