// MEMORY TEST REGISTERS
localparam logic [15:0] MBI_CTRL = 16'h5000;
localparam logic [15:0] MBI_STATUS = 16'h5004;
localparam logic [15:0] MBI_RESULT = 16'h5008;
localparam logic [15:0] MBI_FAIL_MAP = 16'h500C;
localparam logic [15:0] MBI_MEM_EN = 16'h5010;
localparam logic [15:0] MBI_BUDGET = 16'h5014;
localparam logic [15:0] MBI_WEIGHT0 = 16'h5018;
localparam logic [15:0] MBI_WEIGHT1 = 16'h501C;
localparam logic [15:0] MBI_PAUSE = 16'h5020;
localparam logic [15:0] MBI_TR_MEM = 16'h5024;
localparam logic [15:0] MBI_TR_ADDR = 16'h5028;
localparam logic [15:0] MBI_TR_WORDS = 16'h502C;
localparam logic [15:0] MBI_TR_NEXT = 16'h5030;
localparam logic [15:0] MBI_UCODE0 = 16'h5040;
localparam logic [15:0] MBI_LOG_STAT = 16'h5080;
localparam logic [15:0] MBI_LOG_INFO0 = 16'h5100;
localparam logic [15:0] MBI_REP_CTRL = 16'hA000;  // repair CTRL of window 10

localparam int MEM_POLL_CYCLES = 256;

mb_tlm_pkg::mb_tlm_rep mem_model;
logic [63:0] mem_sb[MB_NMEM][4096];  // functional view of every memory
bit   [63:0] mem_sb_known[MB_NMEM][4096];  // bits of mem_sb that are checked

// SCOREBOARD
// Unknown bits are kept in a mask of their own rather than as X, so the
// two-state Verilator model checks exactly the bits the four-state simulator
// does. A bit that is X in the source is left unknown.
function automatic void mem_sb_set(input int m, input int a, input logic [63:0] word);
  mem_sb[m][a] = word;
  mem_sb_known[m][a] = ~(word ^ word);
endfunction

function automatic void mem_sb_forget(input int m);
  for (int a = 0; a < 4096; a++) mem_sb_known[m][a] = '0;
endfunction

// MACRO MODEL COMMANDS
// Each memory's model sits in its own generate scope, so commands with a
// memory number are carried out there and the caller waits for the answer.
// Whole-macro contents travel in one command each way (mem_load, mem_view),
// because Verilator counts every answer within one time step towards its
// convergence limit.
typedef enum int {
  MEM_CMD_FILL,
  MEM_CMD_LOAD,
  MEM_CMD_COPY,
  MEM_CMD_FAULT,
  MEM_CMD_CLEAR_FAULTS,
  MEM_CMD_FLIP
} mem_cmd_t;

mem_cmd_t                     mem_cmd_op;
int                           mem_cmd_mem;
int                           mem_cmd_addr;
logic        [          63:0] mem_cmd_data;
mb_tlm_pkg::mem_fault_t       mem_cmd_fault;
int unsigned                  mem_cmd_requests;
int unsigned                  mem_cmd_answers;
logic        [          63:0] mem_view         [4096];  // contents copied by MEM_CMD_COPY
logic        [          63:0] mem_load         [4096];  // contents written by MEM_CMD_LOAD

// Serve only a request still outstanding. Verilator runs each of these
// blocks once at time zero, and memory 0 would otherwise answer a request
// that was never made, so the first real command would return unserved.
for (genvar m = 0; m < MB_NMEM; m++) begin : g_mem_cmd
  always @(mem_cmd_requests) begin
    if (mem_cmd_mem == m && mem_cmd_answers != mem_cmd_requests) begin
      case (mem_cmd_op)
        MEM_CMD_FILL: g_mem[m].sram.fill(mem_cmd_data);
        MEM_CMD_LOAD: foreach (mem_load[a]) g_mem[m].sram.poke(a, mem_load[a]);
        MEM_CMD_COPY: foreach (mem_view[a]) mem_view[a] = g_mem[m].sram.peek(a);
        MEM_CMD_FLIP: begin
          logic [63:0] word;
          word = g_mem[m].sram.peek(mem_cmd_addr);
          word = word ^ mem_cmd_data;
          g_mem[m].sram.poke(mem_cmd_addr, word);
        end
        MEM_CMD_CLEAR_FAULTS: g_mem[m].sram.clear_faults();
        default: begin
          case (mem_cmd_fault.kind)
            mb_tlm_pkg::MEM_FAULT_STUCK:
            g_mem[m].sram.stuck_at(mem_cmd_fault.addr, mem_cmd_fault.bit_index, mem_cmd_fault.value);
            mb_tlm_pkg::MEM_FAULT_TRANSITION:
            g_mem[m].sram.transition_fault(mem_cmd_fault.addr, mem_cmd_fault.bit_index,
                                           mem_cmd_fault.value);
            mb_tlm_pkg::MEM_FAULT_COUPLING_INV:
            g_mem[m].sram.coupling_inv(mem_cmd_fault.addr, mem_cmd_fault.bit_index,
                                       mem_cmd_fault.value, mem_cmd_fault.victim_addr,
                                       mem_cmd_fault.victim_bit);
            default:
            g_mem[m].sram.coupling_set(mem_cmd_fault.addr, mem_cmd_fault.bit_index,
                                       mem_cmd_fault.value, mem_cmd_fault.victim_addr,
                                       mem_cmd_fault.victim_bit, mem_cmd_fault.set_value);
          endcase
        end
      endcase
      mem_cmd_answers++;
    end
  end
end

task automatic mem_command(input mem_cmd_t op, input int m, input int a = 0,
                           input logic [63:0] data = '0);
  mem_cmd_op   = op;
  mem_cmd_mem  = m;
  mem_cmd_addr = a;
  mem_cmd_data = data;
  mem_cmd_requests++;
  wait (mem_cmd_answers == mem_cmd_requests);
endtask

// mem_fill(m, data): macro, model and scoreboard alike
task automatic mem_fill(input int m, input logic [63:0] data);
  mem_command(MEM_CMD_FILL, m, 0, data);
  mem_model.fill(m, data);
  for (int a = 0; a < 4096; a++) mem_sb_set(m, a, data);
endtask

// mem_fill_random(m): random words, so that restored contents are visible
task automatic mem_fill_random(input int m);
  for (int a = 0; a < 4096; a++) begin
    logic [63:0] word;
    word = {$urandom, $urandom};
    mem_load[a] = word;
    mem_model.words[m][a] = word;
    mem_sb_set(m, a, word);
  end
  mem_command(MEM_CMD_LOAD, m);
endtask

task automatic mem_add_fault(input int m, input mb_tlm_pkg::mem_fault_t fault);
  mem_cmd_fault = fault;
  mem_command(MEM_CMD_FAULT, m);
  mem_model.add_fault(m, fault);
  if (fault.kind == mb_tlm_pkg::MEM_FAULT_STUCK) begin
    mem_sb[m][fault.addr][fault.bit_index] = fault.value;
    mem_sb_known[m][fault.addr][fault.bit_index] = 1'b1;
  end
endtask

task automatic mem_stuck(input int m, input int a, input int b, input bit value);
  mem_add_fault(m, '{mb_tlm_pkg::MEM_FAULT_STUCK, a, b, value, 0, 0, 1'b0});
endtask

task automatic mem_clear_faults();
  for (int m = 0; m < MB_NMEM; m++) mem_command(MEM_CMD_CLEAR_FAULTS, m);
  mem_model.clear_faults();
endtask

// mem_compare_macro(m, what): every word of the macro against the scoreboard
task automatic mem_compare_macro(input int m, input string what);
  int unsigned wrong;
  mem_command(MEM_CMD_COPY, m);
  wrong = 0;
  foreach (mem_view[a]) begin
    if (((mem_view[a] ^ mem_sb[m][a]) & mem_sb_known[m][a]) !== 64'd0) begin
      wrong++;
      if (wrong <= 4) begin
        fail($sformatf("%s: memory %0d word 0x%03h is %h, scoreboard %h in bits %h", what, m, a,
                       mem_view[a], mem_sb[m][a], mem_sb_known[m][a]));
      end
    end
  end
  tb_checks++;
  if (wrong > 4) fail($sformatf("%s: memory %0d differs in %0d words", what, m, wrong));
endtask

// FUNCTIONAL PORT MASTER AND SCOREBOARD
typedef struct {
  bit          we;
  logic [11:0] addr;
  logic [63:0] data;
  logic [63:0] mask;
  int unsigned gap;  // idle cycles before the request
} mem_fn_req_t;

typedef struct {
  logic [63:0]     expected;
  bit [63:0]       known;
  longint unsigned accepted;
  logic [11:0]     addr;
} mem_fn_read_t;

mem_fn_req_t     mem_fn_queue    [MB_NMEM][$];
mem_fn_read_t    mem_fn_reads    [MB_NMEM][$];
int unsigned     mem_fn_gap      [MB_NMEM];
bit              mem_fn_accepted [MB_NMEM];  // accepted at the previous edge
int unsigned     mem_fn_accepts  [MB_NMEM];
int unsigned     mem_fn_answers  [MB_NMEM];
int unsigned     mem_fn_errors;
int unsigned     mem_fn_lost_ok;  // reads that a warm reset may swallow
bit              mem_destructive [MB_NMEM];  // a destructive run may touch the memory
bit              mem_overwritten [MB_NMEM];  // it did, and the scoreboard still has to follow
int unsigned     mem_test_ops    [MB_NMEM];  // test accesses seen at the macro
longint unsigned mem_test_last   [MB_NMEM];  // cycle of the latest one
longint unsigned mem_fn_wait_max;  // longest wait of an accepted request
longint unsigned mem_fn_wait_mem [MB_NMEM];  // the same for each memory

// Test accesses of one memory, kept while mem_capture is set.
typedef struct {
  longint unsigned at;
  int              mem;
  bit              we;
  int              addr;
  logic [63:0]     data;
} mem_access_t;

localparam int MEM_CAPTURE_ALL = 99;

int              mem_capture = -1;  // memory traced, or every memory
mem_access_t     mem_trace[$];
longint unsigned mem_fn_valid_since[MB_NMEM];

function automatic void mem_sb_settle(input int m);
  if (!mem_overwritten[m]) return;
  for (int a = 0; a < 4096; a++) mem_sb_set(m, a, mem_model.words[m][a]);
  mem_overwritten[m] = 1'b0;
endfunction

always @(posedge clk) begin
  for (int m = 0; m < MB_NMEM; m++) begin
    bit accepted;

    // macro accesses: the one after an accept is functional, the rest are the test's
    if (rst_ret_n === 1'b1 && ram_cs[m] === 1'b1 && !mem_fn_accepted[m]) begin
      mem_test_ops[m]++;
      mem_test_last[m] = cycle;
      if (mem_destructive[m]) mem_overwritten[m] = 1'b1;
      if (mem_capture == m || mem_capture == MEM_CAPTURE_ALL) begin
        mem_trace.push_back('{cycle, m, ram_we[m], int'(ram_addr[12*m+:12]), ram_wdata[64*m+:64]});
      end
    end

    // read answers, in order, three cycles after the accept
    if (rst_ret_n === 1'b1 && fn_rvalid[m] === 1'b1) begin
      if (mem_fn_reads[m].size() == 0) begin
        mem_fn_errors++;
        fail($sformatf("memory %0d: fn_rvalid_o with no read outstanding", m));
      end else begin
        mem_fn_read_t read;
        read = mem_fn_reads[m].pop_front();
        mem_fn_answers[m]++;
        if (cycle != read.accepted + 3) begin
          mem_fn_errors++;
          fail($sformatf("memory %0d: read of 0x%03h accepted in %0d answered in %0d", m,
                         read.addr, read.accepted, cycle));
        end
        if (((fn_rdata[64*m+:64] ^ read.expected) & read.known) !== 64'd0) begin
          mem_fn_errors++;
          fail($sformatf("memory %0d: read of 0x%03h returned %h, scoreboard %h in bits %h", m,
                         read.addr, fn_rdata[64*m+:64], read.expected, read.known));
        end
      end
    end

    // accept
    accepted = rst_ret_n === 1'b1 && fn_valid[m] === 1'b1 && fn_ready[m] === 1'b1;
    mem_fn_accepted[m] = accepted;
    if (accepted) begin
      mem_fn_req_t req;
      req = mem_fn_queue[m].pop_front();
      mem_fn_accepts[m]++;
      if (cycle - mem_fn_valid_since[m] > mem_fn_wait_max) mem_fn_wait_max = cycle - mem_fn_valid_since[m];
      if (cycle - mem_fn_valid_since[m] > mem_fn_wait_mem[m]) mem_fn_wait_mem[m] = cycle - mem_fn_valid_since[m];
      mem_sb_settle(m);
      if (req.we) begin
        mem_sb[m][req.addr] = (mem_sb[m][req.addr] & ~req.mask) | (req.data & req.mask);
        mem_sb_known[m][req.addr] |= req.mask;
      end else begin
        mem_fn_reads[m].push_back('{mem_sb[m][req.addr], mem_sb_known[m][req.addr], cycle,
                                    req.addr});
      end
      if (mem_fn_queue[m].size() != 0) mem_fn_gap[m] = mem_fn_queue[m][0].gap;
    end

    // present the next request, held until accepted
    if (mem_fn_queue[m].size() != 0 && !(fn_valid[m] === 1'b1 && !accepted) && mem_fn_gap[m] != 0) begin
      mem_fn_gap[m]--;
      fn_valid[m] <= 1'b0;
    end else if (mem_fn_queue[m].size() != 0) begin
      if (fn_valid[m] !== 1'b1 || accepted) mem_fn_valid_since[m] = cycle + 1;
      fn_valid[m] <= 1'b1;
      fn_we[m] <= mem_fn_queue[m][0].we;
      fn_addr[12*m+:12] <= mem_fn_queue[m][0].addr;
      fn_wdata[64*m+:64] <= mem_fn_queue[m][0].data;
      fn_wmask[64*m+:64] <= mem_fn_queue[m][0].mask;
    end else begin
      fn_valid[m] <= 1'b0;
    end
  end
end

task automatic mem_fn_push(input int m, input bit we, input int a, input logic [63:0] data = '0,
                           input logic [63:0] mask = '1, input int unsigned gap = 0);
  if (mem_fn_queue[m].size() == 0) mem_fn_gap[m] = gap;
  mem_fn_queue[m].push_back('{we, 12'(a), data, mask, gap});
endtask

// mem_fn_random(m, count, first, span): random reads and masked writes
task automatic mem_fn_random(input int m, input int count, input int first = 0,
                             input int span = 4096);
  repeat (count) begin
    int a;
    a = (first + $urandom_range(span - 1)) % 4096;
    if ($urandom_range(1)) begin
      mem_fn_push(m, 1'b1, a, {$urandom, $urandom}, {$urandom, $urandom}, $urandom_range(3));
    end else begin
      mem_fn_push(m, 1'b0, a, '0, '0, $urandom_range(3));
    end
  end
endtask

// mem_fn_drain(limit, what): every queued request accepted and every read answered
task automatic mem_fn_drain(input int unsigned limit, input string what);
  int unsigned waited;
  bit busy;
  waited = 0;
  do begin
    busy = 1'b0;
    for (int m = 0; m < MB_NMEM; m++) busy |= mem_fn_queue[m].size() != 0 || mem_fn_reads[m].size() != 0;
    if (busy) @(posedge clk);
    waited++;
  end while (busy && waited < limit);
  for (int m = 0; m < MB_NMEM; m++) begin
    check(mem_fn_queue[m].size() == 0, $sformatf(
          "%s: memory %0d still holds %0d functional requests", what, m, mem_fn_queue[m].size()));
    check(mem_fn_reads[m].size() == 0, $sformatf(
          "%s: memory %0d lost %0d read answers", what, m, mem_fn_reads[m].size()));
    mem_fn_queue[m].delete();
    mem_fn_reads[m].delete();
  end
endtask

// SET-UP AND RUNS
task automatic mem_begin(input bit strap = 1'b0);
  power_on_reset(strap);
  engines_setup();
  if (mem_model == null) mem_model = new(BUILD);
  mem_model.config_defaults();
  mem_model.rep_power_on();
  // The March tests clear CTRL.EN in mem_write_config; a test of the
  // repair flow sets it again.
  mem_model.en = 1'b0;
  mem_clear_faults();
  for (int m = 0; m < MB_NMEM; m++) begin
    mem_destructive[m] = 1'b0;
    mem_overwritten[m] = 1'b0;
    mem_test_ops[m] = 0;
    mem_fn_queue[m].delete();
    mem_fn_reads[m].delete();
  end
endtask

task automatic mem_write_config();
  wr(MBI_CTRL, mem_model.ctrl_word());
  wr(MBI_MEM_EN, {16'd0, mem_model.mem_en});
  wr(MBI_BUDGET, 32'(mem_model.budget));
  wr(MBI_WEIGHT0, mem_model.weight_word(0));
  if (MB_NMEM > 8) wr(MBI_WEIGHT1, mem_model.weight_word(1));
  wr(MBI_PAUSE, 32'(mem_model.pause));
  for (int e = 0; e < 8; e++) wr(MBI_UCODE0 + 16'(4 * e), mem_model.ucode[e]);
  wr(MBI_REP_CTRL, mem_model.ctrl_reg());
endtask

// mem_wait_idle(limit, what): polls STATUS.BUSY, returns the cycles waited
task automatic mem_wait_idle(input int unsigned limit, input string what,
                             output longint unsigned took);
  logic [31:0] data;
  longint unsigned from;
  from = cycle;
  do begin
    clocks(MEM_POLL_CYCLES);
    rd(MBI_STATUS, data);
  end while (data[0] === 1'b1 && cycle - from < limit);
  took = cycle - from;
  check(data[0] === 1'b0, $sformatf("%s: March engine still busy after %0d cycles", what, took));
endtask

// mem_sw_run(what, transparent, lanes): a keyed software run to its end;
// the model must already hold the run, and lanes is how many of them may
// have to wait for each other under the budget
longint unsigned mem_last_took;

task automatic mem_sw_run(input string what, input bit transparent = 1'b0, input int lanes = 1);
  longint unsigned took;
  for (int m = 0; m < MB_NMEM; m++) mem_destructive[m] = !transparent && mem_model.mem_en[m];
  wr(REG_STATUS, 32'h0000_00FF);
  tlm.reg_status = '0;
  run_key(MB_TGT_MBIST, MB_KEY_START, {5'd0, transparent});
  mem_wait_idle(lanes * mem_model.run_ops() + mem_model.run_slack() + 20_000, what, took);
  mem_last_took = took;
  figure({what, "_cycles"}, took);
  tlm.reg_status[ST_SW_DONE] = 1'b1;
  if (mem_model.status != MB_ST_PASS) tlm.reg_status[ST_SW_FAIL] = 1'b1;
  mem_model.events(tlm);
endtask

// mem_check_result(what): RESULT, FAIL_MAP, the log and the fault collector
task automatic mem_check_result(input string what);
  logic [31:0] data;
  rd_check(MBI_RESULT, mem_model.result_word(), '1, {what, ": RESULT"});
  rd_check(MBI_FAIL_MAP, mem_model.fail_map_word(), '1, {what, ": FAIL_MAP"});
  rd_check(MBI_LOG_STAT, mem_model.log_stat_word(), '1, {what, ": LOG_STAT"});
  rd_check(MBI_STATUS, {30'd0, mem_model.log.size() == 16, 1'b0}, '1, {what, ": STATUS"});
  foreach (mem_model.log[i]) begin
    mb_tlm_pkg::mem_log_entry_t entry;
    entry = mem_model.log[i];
    rd(MBI_LOG_INFO0 + 16'(16 * i), data);
    tb_checks++;
    if (data !== mb_tlm_pkg::mem_info_word(entry)) begin
      fail($sformatf("%s: LOG_INFO[%0d] is %h, expected %h (%s)", what, i, data,
                     mb_tlm_pkg::mem_info_word(entry), mb_tlm_pkg::mem_entry_text(entry)));
    end
    rd_check(MBI_LOG_INFO0 + 16'(16 * i + 4), entry.bits[31:0], '1, $sformatf(
             "%s: LOG_BITS0[%0d]", what, i));
    rd_check(MBI_LOG_INFO0 + 16'(16 * i + 8), entry.bits[63:32], '1, $sformatf(
             "%s: LOG_BITS1[%0d]", what, i));
    rd_check(MBI_LOG_INFO0 + 16'(16 * i + 12), {24'd0, entry.bits[71:64]}, '1, $sformatf(
             "%s: LOG_BITS2[%0d]", what, i));
  end
  rd_check(REG_STATUS, {24'd0, tlm.reg_status}, 32'h0000_000C, {what, ": SW_DONE and SW_FAIL"});
  check_flt(what);
endtask

// mem_post(what, limit): keyed POST with MEM alone, checked against the model
task automatic mem_post(input string what);
  bit done;
  longint unsigned took;
  tlm.stg_en = 5'b00100;
  seq_configure();
  for (int m = 0; m < MB_NMEM; m++) mem_destructive[m] = mem_model.mem_en[m];
  mem_model.run_destructive();
  post_start_key();
  wait_post_done(mem_model.run_ops() + mem_model.run_slack() + 20_000, done);
  check(done, {what, ": POST did not finish"});
  took = post_done_cycle - post_start_cycle;
  figure({what, "_post_cycles"}, took);
  check(took + 4 * mb_tlm_pkg::MEM_GAP_CYCLES >= mem_model.run_ops() &&
          took <= mem_model.run_ops() + mem_model.run_slack() + 400, $sformatf(
        "%s: POST took %0d cycles, %0d operations in the longest lane", what, took,
        mem_model.run_ops()));
  mem_model.stage(tlm, 32'(took));
  tlm.post();
  mem_model.events(tlm);
  check(post_pass === tlm.post_pass, {what, ": post_pass_o"});
  check_bank(what);
endtask

// FAULT SHORTHAND
function automatic mb_tlm_pkg::mem_fault_t mem_fault(input mb_tlm_pkg::mem_fault_kind_t kind,
                                                     input int a, input int b, input bit value,
                                                     input int victim_a = 0,
                                                     input int victim_b = 0,
                                                     input bit set_value = 1'b0);
  return '{kind, a, b, value, victim_a, victim_b, set_value};
endfunction

// MEM STAGE ON CLEAN MEMORIES, WITH FUNCTIONAL TRAFFIC
task automatic test_mem_post_pass();
  logic [31:0] data;
  int unsigned updates;
  int unsigned shifts;
  mem_begin();
  mem_model.en = 1'b1;
  for (int m = 0; m < MB_NMEM; m++) mem_fill(m, {$urandom, $urandom});
  updates = rep_updates;
  shifts = rep_shifts;

  // traffic before, during and after the run on one memory per group
  for (int g = 0; g < MB_NGRP; g++) mem_fn_random(g * (MB_NMEM / MB_NGRP) + g % 4, 40);
  clocks(20);
  for (int g = 0; g < MB_NGRP; g++) mem_fn_random(g * (MB_NMEM / MB_NGRP) + (g + 1) % 4, 40);
  fork
    mem_post("mem_post_pass");
    begin
      clocks(5_000);
      for (int g = 0; g < MB_NGRP; g++) mem_fn_random(g * (MB_NMEM / MB_NGRP) + (g + 2) % 4, 60);
    end
  join
  mem_fn_drain(1_000, "traffic around the POST");
  check_eq("one load of empty words: rep_upd_o pulses", rep_updates - updates, 1);
  check_eq("one load of empty words: shifts", rep_shifts - shifts, 2 * 42 * MB_NMEM);
  figure("mem_fn_wait_max_cycles", mem_fn_wait_max);
  for (int m = 0; m < MB_NMEM; m++) begin
    mem_sb_settle(m);
    mem_fn_random(m, 30);
  end
  mem_fn_drain(1_000, "traffic after the POST");
  begin
    int unsigned accepts;
    int unsigned answers;
    accepts = 0;
    answers = 0;
    for (int m = 0; m < MB_NMEM; m++) begin
      accepts += mem_fn_accepts[m];
      answers += mem_fn_answers[m];
    end
    figure("mem_fn_accepted", accepts);
    figure("mem_fn_reads_answered", answers);
  end
  for (int m = 0; m < MB_NMEM; m++) mem_compare_macro(m, "after the POST");

  rd_check(MBI_RESULT, mem_model.result_word(), '1, "RESULT");
  rd_check(MBI_FAIL_MAP, 32'h0, '1, "FAIL_MAP");
  rd_check(MBI_LOG_STAT, 32'h0, '1, "LOG_STAT");
  rd(SEQ_STATUS, data);
  check_eq("seq STATUS.PASS", data[SEQ_ST_PASS], 1'b1);
  check_flt("clean POST");
  check(err_n === 1'b1, "err_n_o low after a clean MEM stage");
endtask

// ONE FAULT PER POST: STUCK-AT, TRANSITION AND COUPLING
task automatic mem_fault_case(input string what, input int m,
                              input mb_tlm_pkg::mem_fault_t fault);
  mem_begin();
  mem_model.mem_en = 16'(1 << m);
  mem_write_config();
  mem_fill(m, '0);
  mem_add_fault(m, fault);
  mem_post(what);
  clocks(8);
  tlm.reg_status = tlm.reg_status & 8'h03;
  check(mem_model.log.size() != 0, {what, ": the model finds no miscompare, the case is wrong"});
  mem_check_result(what);
  check(err_n === 1'b0, {what, ": err_n_o high after a miscompare"});
  rd_check(FLT_FIRST, {1'b1, 7'd0, 8'(m), MB_CODE_MEM_FAIL, 4'd0, 4'(MB_SRC_MEM)}, '1, {
           what, ": flt FIRST"});
  for (int e = 0; e < mem_model.log.size(); e++) note({what, ": ", mb_tlm_pkg::mem_entry_text(mem_model.log[e])});
endtask

task automatic test_mem_faults();
  int last;
  last = MB_NMEM - 1;
  mem_fault_case("stuck_at_1", 1, mem_fault(mb_tlm_pkg::MEM_FAULT_STUCK, 12'h2A5, 17, 1'b1));
  mem_fault_case("stuck_at_0", last, mem_fault(mb_tlm_pkg::MEM_FAULT_STUCK, 12'hFFF, 63, 1'b0));
  mem_fault_case("transition_up", 2, mem_fault(mb_tlm_pkg::MEM_FAULT_TRANSITION, 12'h140, 5, 1'b1));
  mem_fault_case("transition_down", 0, mem_fault(mb_tlm_pkg::MEM_FAULT_TRANSITION, 12'h001, 40,
                                                 1'b0));
  mem_fault_case("coupling_inv", 3, mem_fault(mb_tlm_pkg::MEM_FAULT_COUPLING_INV, 12'h100, 2, 1'b1,
                                              12'h101, 9));
  mem_fault_case("coupling_set", 1, mem_fault(mb_tlm_pkg::MEM_FAULT_COUPLING_SET, 12'h800, 0, 1'b0,
                                              12'h7FF, 0, 1'b1));
endtask

// COUPLING BETWEEN THE LAST ADDRESS AND ADDRESS 0, IN BOTH ADDRESS ORDERS
task automatic test_mem_coupling_wrap();
  int m;
  m = MB_NMEM - 2;
  for (int row_fast = 0; row_fast < 2; row_fast++) begin
    string order;
    order = row_fast ? "row_fast" : "column_fast";
    begin
      mem_begin();
      mem_model.row_fast = 1'(row_fast);
      mem_model.mem_en = 16'(1 << m);
      mem_write_config();
      mem_fill(m, '0);
      mem_add_fault(m, mem_fault(mb_tlm_pkg::MEM_FAULT_COUPLING_INV, 4095, 31, 1'b1, 0, 31));
      mem_post({"wrap_up_", order});
      clocks(8);
      tlm.reg_status = tlm.reg_status & 8'h03;
      check(mem_model.log.size() != 0, "last-to-first coupling: no miscompare in the model");
      mem_check_result({"last_to_first_", order});
    end
    begin
      mem_begin();
      mem_model.row_fast = 1'(row_fast);
      mem_model.mem_en = 16'(1 << m);
      mem_write_config();
      mem_fill(m, '0);
      mem_add_fault(m, mem_fault(mb_tlm_pkg::MEM_FAULT_COUPLING_SET, 0, 7, 1'b0, 4095, 7, 1'b1));
      mem_post({"wrap_down_", order});
      clocks(8);
      tlm.reg_status = tlm.reg_status & 8'h03;
      check(mem_model.log.size() != 0, "first-to-last coupling: no miscompare in the model");
      mem_check_result({"first_to_last_", order});
    end
  end
endtask

// LOG OVERFLOW AND CLEAR
task automatic test_mem_log_overflow();
  logic [31:0] data;
  int m;
  m = 0;
  mem_begin();
  mem_model.mem_en = 16'h0001;
  mem_write_config();
  mem_fill(m, '0);

  // seven stuck cells fail three reads each: 16 logged, 5 lost
  for (int k = 0; k < 7; k++) mem_stuck(m, 100 + 37 * k, k * 9, 1'b1);
  mem_model.run_destructive();
  mem_sw_run("overflow");
  check_eq("overflow: model entries", mem_model.log.size(), 16);
  check_eq("overflow: model overflow", mem_model.overflow, 5);
  mem_check_result("overflow");
  figure("mem_log_overflow_count", mem_model.overflow);

  // clear: count and overflow to zero, the run result stays
  wr(MBI_LOG_STAT, 32'h0000_0100);
  rd_check(MBI_LOG_STAT, 32'h0, '1, "LOG_STAT after the clear");
  rd_check(MBI_STATUS, 32'h0, '1, "STATUS.LOG_FULL after the clear");
  rd_check(MBI_RESULT, mem_model.result_word(), '1, "RESULT after the clear");

  // a second run logs afresh from entry 0
  mem_clear_faults();
  mem_fill(m, '0);
  mem_stuck(m, 12'hABC, 0, 1'b1);
  mem_model.run_destructive();
  mem_sw_run("after_clear");
  mem_check_result("after_clear");
endtask

// POWER BUDGET
task automatic test_mem_budget();
  int heavy;
  int other;
  heavy = (MB_NMEM > 4) ? 5 : 1;
  other = (MB_NMEM > 4) ? 9 : 2;

  // an overweight memory alone: reported untested with the config code
  mem_begin();
  mem_model.mem_en = 16'(1 << heavy) | 16'(1 << other);
  mem_model.budget = 3;
  mem_model.weight[heavy] = 4;
  mem_model.weight[other] = 3;
  mem_write_config();
  mem_fill(heavy, 64'h0123_4567_89AB_CDEF);
  mem_fill(other, '0);
  mem_model.run_destructive();
  mem_sw_run("budget_skip");
  mem_check_result("budget_skip");
  mem_destructive[heavy] = 1'b0;
  mem_compare_macro(heavy, "overweight memory untouched");
  check(err_n === 1'b1, "err_n_o low after a budget skip");
  mem_fn_random(heavy, 20);
  mem_fn_drain(200, "overweight memory traffic");

  // a miscompare elsewhere takes precedence in the result
  mem_begin();
  mem_model.mem_en = 16'(1 << heavy) | 16'(1 << other);
  mem_model.budget = 3;
  mem_model.weight[heavy] = 4;
  mem_model.weight[other] = 3;
  mem_write_config();
  mem_fill(other, '0);
  mem_stuck(other, 12'h010, 3, 1'b1);
  mem_model.run_destructive();
  mem_sw_run("budget_and_fail");
  mem_check_result("budget_and_fail");

  // weights that allow only one lane at a time still test every memory
  mem_begin();
  mem_model.mem_en = (MB_NMEM > 4) ? 16'h0111 : 16'h0003;
  mem_model.budget = 2;
  foreach (mem_model.weight[i]) mem_model.weight[i] = 2;
  mem_model.weight[0] = 0;
  mem_write_config();
  mem_model.run_destructive();
  mem_sw_run("budget_serial", 1'b0, 3);
  mem_check_result("budget_serial");
  check(mem_last_took >= 2 * 4096 * 10, "budget_serial: two weight-2 memories ran side by side");
endtask

// PROGRAMMED MICROCODE, RETENTION PAUSE, BACKGROUNDS AND ADDRESS ORDER
// A cell loses its value during the pause, and the read after the pause
// must find it. The first element's writes are traced at the macro and
// checked for address order and background.
task automatic mem_ucode_case(input int bg, input bit row_fast);
  string what;
  int m;
  bit w[6];
  bit inv[6];
  int decay_addr;
  int checked;
  longint unsigned pause_start;
  bit pause_seen;
  what = $sformatf("ucode_bg%0d_%s", bg, row_fast ? "row" : "col");
  m = (BUILD == 1) ? 3 : 6;
  mem_begin();
  mem_model.ucode_sel = 1'b1;
  mem_model.bg = bg;
  mem_model.row_fast = row_fast;
  mem_model.pause = 300;
  mem_model.mem_en = 16'(1 << m);

  // w0 up, pause, r0 w1 down, pause, r1 up
  w = '{1, 0, 0, 0, 0, 0};
  inv = '{0, 0, 0, 0, 0, 0};
  mem_model.ucode[0] = mb_tlm_pkg::mem_element(w, inv, 1, 0);
  mem_model.ucode[1] = 32'h0003_0000;
  w = '{0, 1, 0, 0, 0, 0};
  inv = '{0, 1, 0, 0, 0, 0};
  mem_model.ucode[2] = mb_tlm_pkg::mem_element(w, inv, 2, 1);
  mem_model.ucode[3] = 32'h0003_0000;
  w = '{0, 0, 0, 0, 0, 0};
  inv = '{1, 0, 0, 0, 0, 0};
  mem_model.ucode[4] = mb_tlm_pkg::mem_element(w, inv, 1, 0);
  for (int e = 5; e < 8; e++) mem_model.ucode[e] = '0;
  mem_model.ucode_len = 4;
  mem_write_config();
  mem_fill(m, '1);

  decay_addr = 12'h5A3 + bg;
  mem_model.decay_mem = m;
  mem_model.decay_addr = decay_addr;
  mem_model.decay_bit = 8 * bg + row_fast;
  mem_model.decay_element = 3;
  mem_model.run_destructive();
  check(mem_model.log.size() == 1, {what, ": the model should see exactly the decayed cell"});

  mem_trace.delete();
  mem_capture = m;
  fork
    mem_sw_run(what);
    begin
      // the second pause starts after 4096 + 300 + 8192 test accesses
      wait (mem_test_ops[m] >= 4096 * 3);
      pause_start = mem_test_last[m];
      clocks(100);
      pause_seen = mem_test_last[m] == pause_start;
      mem_command(MEM_CMD_FLIP, m, decay_addr, 64'(1) << (8 * bg + row_fast));
    end
  join
  mem_capture = -1;
  check(pause_seen, {what, ": the macro was accessed during the retention pause"});
  mem_check_result(what);

  // first element: 4096 writes of the background, in the programmed order
  checked = 0;
  for (int k = 0; k < 4096 && k < mem_trace.size(); k++) begin
    int a;
    a = mb_tlm_pkg::mem_address(k, row_fast);
    if (mem_trace[k].we !== 1'b1 || mem_trace[k].addr != a ||
        mem_trace[k].data !== mb_tlm_pkg::mem_background(bg, a)) begin
      fail($sformatf("%s: access %0d is %s 0x%03h %h, expected write 0x%03h %h", what, k,
                     mem_trace[k].we ? "write" : "read", mem_trace[k].addr, mem_trace[k].data, a,
                     mb_tlm_pkg::mem_background(bg, a)));
      break;
    end
    checked++;
  end
  check_eq({what, ": first-element writes in order"}, checked, 4096);

  // the pause between the first two elements
  if (mem_trace.size() > 4096) begin
    figure({what, "_pause_cycles"}, mem_trace[4096].at - mem_trace[4095].at - 1);
    check(mem_trace[4096].at - mem_trace[4095].at - 1 >= 300, {what, ": first pause too short"});
    check_eq({what, ": second element starts at the top"}, mem_trace[4096].addr,
             mb_tlm_pkg::mem_address(4095, row_fast));
  end
  mem_trace.delete();
endtask

task automatic test_mem_ucode();
  for (int bg = 0; bg < 4; bg++) begin
    mem_ucode_case(bg, 1'b0);
    mem_ucode_case(bg, 1'b1);
  end

  // bad microcode: an operation count of 0 ends the run at once
  mem_begin();
  mem_model.ucode_sel = 1'b1;
  mem_model.ucode_len = 1;
  mem_model.ucode[1] = 32'h0000_0002;
  mem_write_config();
  mem_model.run_destructive();
  mem_sw_run("bad_ucode");
  mem_check_result("bad_ucode");
endtask

// WARM RESET IN MID-MARCH (DESTRUCTIVE POST)
task automatic test_mem_warm_march();
  int m;
  bit done;
  m = MB_NMEM - 1;
  mem_begin();
  mem_model.mem_en = 16'(1 << m) | 16'h1;
  mem_write_config();
  mem_fill(m, '0);
  mem_fill(0, '0);
  tlm.stg_en = 5'b00100;
  seq_configure();
  mem_model.run_destructive();
  mem_destructive[m] = 1'b1;
  mem_destructive[0] = 1'b1;
  post_start_key();
  wait (mem_test_ops[m] >= 20_000);

  // a write and a read wait at the port through the reset
  mem_fn_push(m, 1'b1, 12'h3C3, 64'hFEED_FACE_0BAD_CAFE);
  mem_fn_push(m, 1'b0, 12'h3C3);
  mem_model.mem_en = (MB_NMEM == 16) ? 16'hFFFF : 16'h000F;
  mem_model.stage(tlm, 100_000);
  tlm.post();
  tlm.interrupt(MB_STG_MEM, 1'b1);
  warm_reset(6, 0);
  mem_sb_forget(m);
  mem_sb_forget(0);
  mem_overwritten[m] = 1'b0;
  mem_overwritten[0] = 1'b0;
  mem_destructive[m] = 1'b0;
  mem_destructive[0] = 1'b0;
  for (int k = 0; k < MB_NMEM; k++) mem_fn_push(k, 1'b0, 12'h3C3);
  mem_fn_drain(200, "after the warm reset");
  clocks(4);
  check_bank("warm reset in mid-March");
  check_flt("warm reset in mid-March");
  mem_fn_random(m, 50, 12'h3C0, 8);
  mem_fn_drain(400, "traffic after the recovery");
  rd_check(MBI_STATUS, 32'h0, 32'h1, "March engine idle after the warm reset");
endtask

// WARM RESET AT EACH OPERATION OF THE TRANSPARENT ELEMENT (DR1, R2-4)
// The reset falls at a chosen point of word 3's element, sometimes between
// edges. Reads of the cut word and a write next to it wait at the
// functional port from the release and must see the original contents.
task automatic mem_warm_transparent_case(input int m, input int op, input bit half);
  string what;
  int base;
  int cut;
  int target;
  what = $sformatf("warm_tr_op%0d%s", op, half ? "_half" : "");
  base = 12'hFFC;
  cut = (base + 3) % 4096;
  wr(MBI_TR_MEM, m);
  wr(MBI_TR_ADDR, base);
  wr(MBI_TR_WORDS, 8);
  target = 3 * 5 + op;
  mem_destructive[m] = 1'b0;
  mem_trace.delete();
  mem_capture = m;
  begin
    int unsigned ops_before;
    ops_before = mem_test_ops[m];
    run_key(MB_TGT_MBIST, MB_KEY_START, 6'b000001);
    wait (mem_test_ops[m] >= ops_before + target + 1);
  end
  if (half) #(tb_top.CLK_PERIOD_NS * 0.3);
  rst_n = 1'b0;
  clocks(6);
  @(negedge clk);
  rst_n = 1'b1;
  tlm.warm_reset();
  mem_fn_push(m, 1'b0, cut);
  mem_fn_push(m, 1'b1, (cut + 1) % 4096, {$urandom, $urandom}, {$urandom, $urandom});
  mem_fn_push(m, 1'b0, (cut + 1) % 4096);
  mem_fn_push(m, 1'b0, (cut + 4095) % 4096);
  mem_fn_drain(200, what);
  mem_capture = -1;
  mem_compare_macro(m, what);
  check_flt(what);
  figure({what, "_test_ops"}, mem_trace.size());
endtask

task automatic test_mem_warm_transparent();
  int m;
  if (BUILD == 1) begin
    check(1'b1, "no transparent mode in the small build");
    return;
  end
  m = 10;
  mem_begin();
  mem_fill_random(m);
  for (int op = 0; op < 8; op++) begin
    mem_warm_transparent_case(m, op, 1'b0);
    mem_warm_transparent_case(m, op, 1'b1);
  end
  figure("mem_fn_wait_max_cycles", mem_fn_wait_max);

  // a complete transparent run leaves the contents as they were
  for (int a = 0; a < 4096; a++) mem_model.words[m][a] = mem_sb[m][a];
  wr(MBI_TR_MEM, m);
  wr(MBI_TR_ADDR, 12'hF00);
  wr(MBI_TR_WORDS, 512);
  mem_model.run_transparent(m, 12'hF00, 512);
  mem_fn_random(m, 100);
  mem_sw_run("transparent_whole", 1'b1);
  check(mem_last_took >= 512 * mb_tlm_pkg::MEM_TR_WORD_CYCLES &&
          mem_last_took <= 512 * mb_tlm_pkg::MEM_TR_WORD_CYCLES + 2 * MEM_POLL_CYCLES,
        $sformatf("transparent_whole: 512 words took %0d cycles", mem_last_took));
  mem_fn_drain(500, "transparent_whole traffic");
  mem_check_result("transparent_whole");
  rd_check(MBI_TR_NEXT, 32'h100, '1, "TR_NEXT");
  mem_compare_macro(m, "transparent_whole");
endtask

// TRANSPARENT RUN WITH A STUCK CELL AND BAD REQUESTS
task automatic test_mem_transparent();
  int m;
  if (BUILD == 1) begin
    // small build: a transparent request is a configuration error
    mem_begin();
    mem_write_config();
    mem_model.run_transparent(0, 0, 16);
    mem_sw_run("transparent_small", 1'b1);
    mem_check_result("transparent_small");
    return;
  end
  m = 7;
  mem_begin();
  mem_fill_random(m);
  mem_stuck(m, 12'h021, 44, ~mem_sb[m][12'h021][44]);
  wr(MBI_TR_MEM, m);
  wr(MBI_TR_ADDR, 12'h010);
  wr(MBI_TR_WORDS, 64);
  mem_model.run_transparent(m, 12'h010, 64);
  mem_sw_run("transparent_stuck", 1'b1);
  mem_check_result("transparent_stuck");
  rd_check(MBI_TR_NEXT, 32'h050, '1, "TR_NEXT after a failing run");
  mem_compare_macro(m, "transparent_stuck");

  // disabled memory: configuration error, nothing touched
  mem_begin();
  mem_model.mem_en = 16'hFFFF & ~16'(1 << m);
  mem_write_config();
  wr(MBI_TR_MEM, m);
  mem_model.run_transparent(m, 0, 4096);
  mem_sw_run("transparent_disabled", 1'b1);
  mem_check_result("transparent_disabled");
endtask
