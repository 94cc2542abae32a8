// LOGIC SELF-TEST TIMELINE, clk cycles at the ports
localparam int LB_NREC = 64;
localparam int LB_NENTRY = 16;
localparam int LB_START_TO_ISO_REQ = 5;
localparam int LB_ACK_TO_CLAMP = 3;
localparam int LB_CLAMP_TO_SCAN_EN = 2;
localparam int LB_EXIT_SCAN_OFF = 2;  // a + 2: clocks and scan-enable off, domain reset
localparam int LB_EXIT_CLAMP = 1;  // after the domain reset ends
localparam int LB_EXIT_ISO_REQ = 2;  // after the domain reset ends
localparam int LB_EXIT_DONE = 4;  // after the domain reset ends
localparam int LB_TIMEOUT_LEAVE = 2;  // a timed-out run leaves in start + TIMEOUT + 2
localparam int LB_ABORT_SLACK = 7;  // busy low by abort + R + 7
localparam int LB_SELFCHK_CYCLES = 48;
localparam int LB_SLICE_RELEASE = 64;  // window low to rts_busy_o low

// Gaps count the cycles without shift between two shift phases.
function automatic int lb_interval_gap(input int build);
  return (build == 1) ? 11 : 13;
endfunction

function automatic int lb_segment_gap(input int build);
  return (build == 1) ? 23 : 28;
endfunction

function automatic int lb_first_shift(input int build);
  return (build == 1) ? 13 : 17;
endfunction

// One pattern as seen at the scan ports of a domain
typedef struct {
  int pre;
  int post;
  int pulses;
} lb_pattern_t;

// Configuration of windows 6 and 7, the circuit's response and the lane state
class mb_tlm_lbist;
  int          compares_made;
  int          build;
  int          ndom;
  int          nchain;

  // CONFIGURATION
  int unsigned chain_len    [4];
  logic [25:0] rec          [LB_NREC];
  int          seg_start    [4];
  int          seg_count    [4];
  logic [31:0] seed         [LB_NENTRY];
  logic [63:0] golden       [LB_NENTRY];
  logic [63:0] xmask        [LB_NENTRY];
  logic [ 3:0] mask_post;
  logic [ 3:0] mask_service;
  logic [ 3:0] mask_sw;
  logic [ 3:0] domains;
  int          intervals;
  int          preload;
  int unsigned timeout;
  int unsigned iso_timeout;
  int unsigned dom_rst;  // R

  // MISR after each interval of a segment, entry e = 4*segment + domain
  logic [63:0] trace        [LB_NENTRY][$];

  // LANES
  logic [ 1:0] lane_owner   [4];
  int          lane_seg     [4];
  int          lane_int     [4];
  logic [63:0] lane_misr    [4];

  // PREDICTION OF THE LATEST RUN
  logic [22:0] result;
  logic [22:0] first_result;  // the result as the first pair of a POST leaves
  int          source;  // MB_SRC_* of the fault event, -1 for none
  bit          isolates;
  bit          fault_inserted;
  int unsigned shift_cycles [4];
  int unsigned capture_cycles[4];
  int unsigned span;  // first load-shift cycle to last shift cycle, both counted
  bit          span_known;
  lb_pattern_t patterns     [4][$];
  int          run_doms     [$];

  function new(int build_sel = 0);
    build  = build_sel;
    ndom   = (build == 1) ? 1 : 4;
    nchain = (build == 1) ? 16 : 64;
    power_on_reset();
  endfunction

  function void power_on_reset();
    config_defaults();
    foreach (lane_owner[d]) begin
      lane_owner[d] = MB_OWN_NONE;
      lane_seg[d]   = 0;
      lane_int[d]   = 0;
      lane_misr[d]  = '0;
    end
    result = '0;
  endfunction

  // warm_reset(): registers to reset, and the lanes with them
  function void warm_reset();
    power_on_reset();
  endfunction

  function void config_defaults();
    foreach (chain_len[d]) chain_len[d] = 200;
    mask_post    = 4'h3;
    mask_service = 4'hC;
    mask_sw      = 4'h3;
    domains      = 4'h1;
    intervals    = 0;
    preload      = 0;
    timeout      = 32'h001C_0000;
    iso_timeout  = 16'h0100;
    dom_rst      = 16;
  endfunction

  // CASE FILES
  // Lines 'kind index value' written by the LBIST model. A first line starting
  // with '#' names the generator.
  function bit load_case(string path, output string error);
    int    fd;
    int    n;
    string kind;
    int    index;
    logic [63:0] value;
    string line;
    bit    len_given[4];
    fd = $fopen(path, "r");
    error = "";
    if (fd == 0) begin
      error = {"cannot open ", path};
      return 1'b0;
    end
    foreach (trace[e]) begin
      trace[e].delete();
      golden[e] = '0;
      seed[e]   = '0;
      xmask[e]  = '0;
    end
    while (!$feof(fd)) begin
      line = "";
      n = $fgets(line, fd);
      if (n == 0 || line.len() < 3 || line[0] == "#") continue;
      n = $sscanf(line, "%s %d %h", kind, index, value);
      if (n != 3) continue;
      case (kind)
        "nchain": if (value != nchain) error = $sformatf("%s is for %0d chains", path, value);
        "chain_len": begin
          chain_len[index] = int'(value);
          len_given[index] = 1'b1;
        end
        "record": rec[index] = value[25:0];
        "segment": begin
          seg_start[index] = int'(value[5:0]);
          seg_count[index] = int'(value[14:8]);
        end
        "seed": seed[index] = value[31:0];
        "golden": golden[index] = value;
        "xmask": xmask[index] = value;
        "interval": trace[index/64].push_back(value);
        default: error = {"unknown case line ", kind};
      endcase
    end
    $fclose(fd);
    for (int d = 1; d < 4; d++) if (!len_given[d]) chain_len[d] = chain_len[0];
    return error == "";
  endfunction

  // take_trace(other, dom): the circuit of domain dom answers as in another case
  function void take_trace(mb_tlm_lbist other, int dom);
    for (int s = 0; s < 4; s++) trace[4*s+dom] = other.trace[4*s+dom];
  endfunction

  // RECORD FIELDS
  function int rec_patterns(int r);
    return int'(rec[r][15:0]);
  endfunction

  function int rec_pre(int r);
    return int'(rec[r][18:16]);
  endfunction

  function int rec_post(int r);
    return int'(rec[r][21:19]);
  endfunction

  function int rec_pulses(int r);
    return rec[r][24] ? 2 : 1;
  endfunction

  function bit rec_lp(int r);
    return rec[r][25];
  endfunction

  function logic [63:0] misr_after(int seg, int dom, int k);
    int e;
    e = 4 * seg + dom;
    if (k < 0) return '0;
    if (k >= trace[e].size()) return 'x;
    return trace[e][k];
  endfunction

  // CONFIGURATION ERRORS AT START
  function logic [7:0] start_code(logic [1:0] owner, logic [5:0] mode, int slice_dom, int slice_seg);
    int count;
    bit diag;
    int run_mode;
    run_mode = int'(mode[1:0]);
    diag = (owner == MB_OWN_SW) && mode[2];
    if (owner == MB_OWN_SW) begin
      count = $countones(domains);
      if (count == 0 || count > 2) return MB_CODE_LB_CFG_DOM;
      for (int d = ndom; d < 4; d++) if (domains[d]) return MB_CODE_LB_CFG_DOM;
    end else if (owner == MB_OWN_SLICE) begin
      if (slice_dom >= ndom) return MB_CODE_LB_CFG_DOM;
    end
    if (diag && ($countones(domains) != 1 || intervals == 0 || intervals > 16))
      return MB_CODE_LB_CFG_DIAG;
    if (owner == MB_OWN_SW) begin
      if (run_mode == 3) return MB_CODE_LB_CFG;
      if (run_mode == 1) begin
        int first;
        first = -1;
        for (int d = 0; d < ndom; d++) begin
          if (!domains[d]) continue;
          if (lane_owner[d] != MB_OWN_SW) return MB_CODE_LB_CFG_OWNER;
          if (first < 0) first = d;
          else if (lane_seg[d] != lane_seg[first] || lane_int[d] != lane_int[first])
            return MB_CODE_LB_CFG;
        end
      end
      if (run_mode == 0 && mask_sw == 0) return MB_CODE_LB_CFG;
    end else if (owner == MB_OWN_POST) begin
      if (mask_post == 0) return MB_CODE_LB_CFG;
    end else if (owner == MB_OWN_SLICE) begin
      if (!mask_service[slice_seg]) return MB_CODE_LB_CFG;
    end
    return MB_CODE_NONE;
  endfunction

  // ZERO SEEDS
  // A zero seed locks the PRPG at zero, so a run refuses to start when any
  // segment that it will load from SEED holds one for any of its domains.
  // A segment resumed from the shadow is not loaded. Returns the lowest such
  // domain, or -1.
  function int zero_seed_domain(logic [1:0] owner, logic [5:0] mode, int slice_dom,
                                int slice_seg);
    int doms[$];
    logic [3:0] mask;
    int first_seg;
    int first_int;
    int left;
    int lowest;
    if (owner == MB_OWN_SLICE) begin
      doms.push_back(slice_dom);
      mask = 4'(1 << slice_seg);
    end else if (owner == MB_OWN_POST) begin
      for (int d = 0; d < ndom; d++) doms.push_back(d);
      mask = mask_post;
    end else begin
      for (int d = 0; d < ndom; d++) if (domains[d]) doms.push_back(d);
      mask = mask_sw;
    end
    first_seg = 0;
    while (first_seg < 4 && !mask[first_seg]) first_seg++;
    first_int = 0;
    if (owner == MB_OWN_SW && mode[1:0] == 2'd1) begin
      first_seg = lane_seg[doms[0]];
      first_int = lane_int[doms[0]];
    end else if (owner == MB_OWN_SW && mode[1:0] == 2'd2) begin
      first_seg = preload;
      mask = mask | 4'(1 << preload);
    end else if (owner == MB_OWN_SLICE) begin
      first_seg = slice_seg;
      if (lane_owner[slice_dom] == MB_OWN_SLICE && lane_seg[slice_dom] == slice_seg)
        first_int = lane_int[slice_dom];
    end

    left = (owner == MB_OWN_SW && intervals != 0) ? intervals : -1;
    lowest = -1;
    for (int s = first_seg; s < 4 && left != 0; s++) begin
      int begin_int;
      if (!mask[s]) continue;
      begin_int = (s == first_seg) ? first_int : 0;
      if (begin_int == 0) begin
        foreach (doms[i])
          if (seed[4*s+doms[i]] == 0 && (lowest < 0 || doms[i] < lowest)) lowest = doms[i];
      end
      if (left > 0) left = (seg_count[s] - begin_int >= left) ? 0 : left - (seg_count[s] - begin_int);
    end
    return lowest;
  endfunction

  // RUN PREDICTION
  // run(owner, mode, ...): result, fault source, signatures, lane points and
  // port activity of one run that is not aborted.
  function void run(logic [1:0] owner, logic [5:0] mode = '0, int slice_dom = 0, int slice_seg = 0);
    logic [7:0] code;
    int run_mode;
    bit diag;
    logic [3:0] mask;
    int first_seg;
    int first_int;
    int done_count;
    int previous_end;
    bit stop;

    run_mode = int'(mode[1:0]);
    diag = (owner == MB_OWN_SW) && mode[2];
    fault_inserted = (owner == MB_OWN_SW) && mode[3];
    compares_made = 0;
    source = -1;
    isolates = 1'b0;
    span = 0;
    span_known = !diag;
    run_doms.delete();
    foreach (shift_cycles[d]) begin
      shift_cycles[d] = 0;
      capture_cycles[d] = 0;
      patterns[d].delete();
    end

    if (owner == MB_OWN_SW && mode[4]) begin
      self_check(mode[3]);
      return;
    end

    code = start_code(owner, mode, slice_dom, slice_seg);
    if (code != MB_CODE_NONE) begin
      result = {MB_ST_FAIL, MB_UNIT_LBIST, code, 8'h00};
      source = MB_SRC_LOGIC_CFG;
      return;
    end
    begin
      int zero_dom;
      zero_dom = zero_seed_domain(owner, mode, slice_dom, slice_seg);
      if (zero_dom >= 0) begin
        result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_CFG_SEED, 8'(zero_dom)};
        source = MB_SRC_LOGIC_CFG;
        return;
      end
    end

    // domains, segments and start point
    if (owner == MB_OWN_SLICE) begin
      run_doms.push_back(slice_dom);
      mask = 4'(1 << slice_seg);
    end else if (owner == MB_OWN_POST) begin
      for (int d = 0; d < ndom; d++) run_doms.push_back(d);
      mask = mask_post;
    end else begin
      for (int d = 0; d < ndom; d++) if (domains[d]) run_doms.push_back(d);
      mask = mask_sw;
    end
    first_seg = 0;
    while (first_seg < 4 && !mask[first_seg]) first_seg++;
    first_int = 0;
    if (owner == MB_OWN_SW && run_mode == 1) begin
      first_seg = lane_seg[run_doms[0]];
      first_int = lane_int[run_doms[0]];
    end else if (owner == MB_OWN_SW && run_mode == 2) begin
      first_seg = preload;
      mask = mask | 4'(1 << preload);
    end else if (owner == MB_OWN_SLICE) begin
      first_seg = slice_seg;
      if (lane_owner[slice_dom] == MB_OWN_SLICE && lane_seg[slice_dom] == slice_seg)
        first_int = lane_int[slice_dom];
    end

    isolates = 1'b1;
    result = {MB_ST_PASS, MB_UNIT_LBIST, MB_CODE_NONE, 8'h00};
    done_count = 0;
    previous_end = -1;
    stop = 1'b0;

    // POST runs the pairs one after the other, each from its own start
    for (int group = 0; group < ((owner == MB_OWN_POST && ndom > 2) ? 2 : 1) && !stop; group++) begin
      int doms[$];
      if (owner == MB_OWN_POST && ndom > 2) doms = '{2 * group, 2 * group + 1};
      else doms = run_doms;
      if (group == 1) span_known = 1'b0;
      for (int s = first_seg; s < 4 && !stop; s++) begin
        if (!mask[s]) continue;
        if (seg_count[s] == 0 || seg_start[s] + seg_count[s] > LB_NREC) begin
          cfg_fail();
          stop = 1'b1;
          break;
        end
        foreach (doms[i]) lane_owner[doms[i]] = owner;
        for (int k = (s == first_seg) ? first_int : 0; k < seg_count[s] && !stop; k++) begin
          int r;
          int lmax;
          int shift;
          r = seg_start[s] + k;
          if (rec_patterns(r) == 0) begin
            cfg_fail();
            stop = 1'b1;
            break;
          end
          lmax = 0;
          foreach (doms[i]) if (chain_len[doms[i]] > lmax) lmax = chain_len[doms[i]];
          shift = rec_lp(r) ? 2 * lmax : lmax;

          // port activity of the interval
          if (previous_end >= 0) span += (k == ((s == first_seg) ? first_int : 0)) ?
              lb_segment_gap(build) : lb_interval_gap(build);
          span += shift + rec_patterns(r) * (shift + rec_pre(r) + rec_pulses(r) + rec_post(r) + 2);
          previous_end = 1;
          foreach (doms[i]) begin
            int d;
            d = doms[i];
            shift_cycles[d] += (rec_patterns(r) + 1) * chain_len[d] * (rec_lp(r) ? 2 : 1);
            capture_cycles[d] += rec_patterns(r) * rec_pulses(r);
            for (int p = 0; p < rec_patterns(r); p++)
              patterns[d].push_back('{rec_pre(r), rec_post(r), rec_pulses(r)});
            lane_misr[d] = misr_after(s, d, k);
            lane_seg[d] = s;
            lane_int[d] = k + 1;
          end
          done_count++;

          // diagnostic compare after every interval
          if (diag) begin
            logic [63:0] expected;
            expected = golden[done_count-1];
            if (fault_inserted && done_count == 1) expected[0] = ~expected[0];
            if (lane_misr[doms[0]] !== expected) begin
              result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_MISR,
                        4'(done_count - 1), 2'b00, 2'(doms[0])};
              source = MB_SRC_LOGIC;
              lane_int[doms[0]] = k;
              stop = 1'b1;
            end
          end

          // segment end
          if (!stop && k == seg_count[s] - 1 && !diag) begin
            foreach (doms[i]) begin
              logic [63:0] expected;
              expected = golden[4*s+doms[i]];
              if (fault_inserted && !stop && i == 0 && first_compare_pending())
                expected[0] = ~expected[0];
              if (!stop && lane_misr[doms[i]] !== expected) begin
                result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_MISR, 8'(doms[i])};
                source = MB_SRC_LOGIC;
                stop = 1'b1;
              end
            end
            if (stop) foreach (doms[i]) lane_int[doms[i]] = k;
          end

          // a finished segment moves the point to the next segment of the mask
          if (!stop && k == seg_count[s] - 1) begin
            int next;
            next = s + 1;
            while (next < 4 && !mask[next]) next++;
            if (next == 4) begin
              next = 0;
              while (next < 4 && !mask[next]) next++;
            end
            foreach (doms[i]) begin
              lane_seg[doms[i]] = next;
              lane_int[doms[i]] = 0;
            end
          end
          if (!stop && owner == MB_OWN_SW && intervals != 0 && done_count == intervals) stop = 1'b1;
        end
      end

      if (group == 0) first_result = result;
      first_int = 0;
    end
  endfunction

  // cfg_fail(): a segment or record refused in mid-run, through the exit path
  function void cfg_fail();
    result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_CFG, 8'h00};
    source = MB_SRC_LOGIC_CFG;
  endfunction

  // Fault insertion hits the first compare of the run, which is the lowest domain at
  // the first segment end.
  function bit first_compare_pending();
    compares_made++;
    return compares_made == 1;
  endfunction

  // self_check(fault): matched then flipped compare per domain and segment
  function void self_check(bit fault);
    result = {MB_ST_PASS, MB_UNIT_LBIST, MB_CODE_NONE, 8'h00};
    source = -1;
    isolates = 1'b0;
    for (int d = 0; d < ndom; d++) begin
      if (!domains[d]) continue;
      if (fault) begin
        result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_SELFCHK, 8'(d)};
        source = MB_SRC_SELFCHK;
        return;
      end
    end
  endfunction

  // misr_idle(m, steps): the MISR after steps with zero input
  function logic [63:0] misr_idle(logic [63:0] m, int steps);
    for (int i = 0; i < steps; i++) m = {m[62:0], m[63] ^ m[62] ^ m[60] ^ m[59]};
    return m;
  endfunction

  // response_differs(faulty, seg, dom, k): whether interval k alone compacts a
  // different response in the faulty circuit. The compactor is linear, so the
  // response of an interval is its MISR less the previous MISR shifted through it.
  function bit response_differs(mb_tlm_lbist faulty, int seg, int dom, int k);
    int r;
    int steps;
    logic [63:0] previous;
    r = seg_start[seg] + k;
    steps = rec_patterns(r) * chain_len[dom] * (rec_lp(r) ? 2 : 1);
    previous = misr_after(seg, dom, k - 1) ^ faulty.misr_after(seg, dom, k - 1);
    return (misr_after(seg, dom, k) ^ faulty.misr_after(seg, dom, k) ^
            misr_idle(previous, steps)) != '0;
  endfunction

  // lane_word(d): LANE register of domain d
  function logic [31:0] lane_word(int d);
    return {22'd0, lane_owner[d], 6'(lane_int[d]), 2'(lane_seg[d])};
  endfunction

  // abort_after(doms, seg, completed, owner): an abort leaves the lanes after
  // the last completed interval
  function void abort_after(int doms[$], int seg, int completed, logic [1:0] owner);
    foreach (doms[i]) begin
      lane_owner[doms[i]] = owner;
      lane_seg[doms[i]] = seg;
      lane_int[doms[i]] = completed;
      lane_misr[doms[i]] = misr_after(seg, doms[i], completed - 1);
    end
  endfunction

  // abort_limit(): abort rising to busy low
  function int unsigned abort_limit();
    return dom_rst + LB_ABORT_SLACK;
  endfunction

  // exit_done(): the run leaving for its exit path to done
  function int exit_done();
    return LB_EXIT_SCAN_OFF + dom_rst + LB_EXIT_DONE;
  endfunction

  // exit_abort(rise, leave): an abort rising at the engine in cycle rise, in a
  // run that leaves for its exit path in cycle leave on its own. A run that
  // fails finds its failure in that same cycle. The run leaves at the earlier
  // of the two and reports ABORTED if the abort rises before its done cycle,
  // unless it has failed by then. Returns the cycle the exit path starts from.
  function longint exit_abort(longint rise, longint leave);
    longint from;
    from = (rise < leave) ? rise : leave;
    if (rise < leave || (rise < leave + exit_done() && result[22:20] == MB_ST_PASS)) begin
      result = {MB_ST_ABORTED, MB_UNIT_LBIST, MB_CODE_NONE, 8'h00};
      source = -1;
    end
    return from;
  endfunction

  // exit_timeout(expire, leave): the run timeout running out in cycle expire,
  // in a run that fails on its own in cycle leave. The count ends when the
  // run leaves, so the failure of that cycle stands. Returns the cycle the
  // exit path starts from.
  function longint exit_timeout(longint expire, longint leave);
    if (expire >= leave) return leave;
    result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_TIMEOUT, 8'h00};
    source = MB_SRC_LOGIC;
    return expire;
  endfunction

  // exit_release(): the run leaving to iso_req_o low
  function int exit_release();
    return LB_EXIT_SCAN_OFF + dom_rst + LB_EXIT_ISO_REQ;
  endfunction

  // post_timeout(start, leave): the run timeout of a POST started in cycle
  // start, whose first pair leaves on its own in cycle leave. A POST of one
  // pair is a run of its own (exit_timeout). With two pairs the count is
  // loaded once and runs to the exit path of the whole run, so it goes on
  // through the first pair's last commit and release. Running out by then
  // fails the run, unless the pair has failed on its own by that cycle, and
  // the second pair is never isolated. Returns the cycle the first pair
  // leaves in, or -1 when the count outlasts that release, because the second
  // pair's start has no date of its own.
  function longint post_timeout(longint start, longint leave);
    longint expire;
    bit pair_failed;
    if (timeout == 0 || !isolates) return leave;
    expire = start + longint'(timeout) + LB_TIMEOUT_LEAVE;
    if (ndom <= 2) return exit_timeout(expire, leave);
    pair_failed = first_result[22:20] != MB_ST_PASS;
    if (expire > leave) begin
      if (pair_failed) return leave;
      if (expire > leave + exit_release()) return -1;
    end else if (expire == leave && pair_failed) begin
      return leave;
    end
    result = {MB_ST_FAIL, MB_UNIT_LBIST, MB_CODE_LB_TIMEOUT, 8'h00};
    source = MB_SRC_LOGIC;
    run_doms = '{0, 1};
    return (expire < leave) ? expire : leave;
  endfunction

endclass
