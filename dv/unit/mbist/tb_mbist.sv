// Unit testbench of the memory-test engine with its collars and failure log.
module tb_mbist #(
    parameter int BUILD = 0
);
  import mbist_tb_pkg::*;

  localparam int NMEM = (BUILD == 0) ? 16 : 4;
  localparam int NGRP = (BUILD == 0) ? 4 : 1;
  localparam int HAS_TRANSP = (BUILD == 0) ? 1 : 0;
  localparam int MPG = NMEM / NGRP;

  // CODES
  localparam logic [2:0] ST_PASS = 3'd1;
  localparam logic [2:0] ST_FAIL = 3'd2;
  localparam logic [2:0] ST_ABORTED = 3'd5;
  localparam logic [3:0] UNIT_MBIST = 4'd6;
  localparam logic [7:0] CODE_NONE = 8'h00;
  localparam logic [7:0] CODE_MEM_FAIL = 8'h30;
  localparam logic [7:0] CODE_MEM_BUDGET = 8'h31;
  localparam logic [7:0] CODE_MEM_CFG = 8'h32;
  localparam logic [1:0] OWN_POST = 2'd1;
  localparam logic [1:0] OWN_SW = 2'd2;
  localparam logic [1:0] OWN_SLICE = 2'd3;

  // REGISTERS
  localparam logic [11:0] R_CTRL = 12'h000;
  localparam logic [11:0] R_STATUS = 12'h004;
  localparam logic [11:0] R_RESULT = 12'h008;
  localparam logic [11:0] R_FAIL_MAP = 12'h00C;
  localparam logic [11:0] R_MEM_EN = 12'h010;
  localparam logic [11:0] R_BUDGET = 12'h014;
  localparam logic [11:0] R_WEIGHT0 = 12'h018;
  localparam logic [11:0] R_WEIGHT1 = 12'h01C;
  localparam logic [11:0] R_PAUSE = 12'h020;
  localparam logic [11:0] R_TR_MEM = 12'h024;
  localparam logic [11:0] R_TR_ADDR = 12'h028;
  localparam logic [11:0] R_TR_WORDS = 12'h02C;
  localparam logic [11:0] R_TR_NEXT = 12'h030;
  localparam logic [11:0] R_UCODE = 12'h040;
  localparam logic [11:0] R_LOG_STAT = 12'h080;
  localparam logic [11:0] R_LOG = 12'h100;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic               rst_clk_n;
  logic               rst_ret_clk_n;
  logic               frz;

  // DUT SIGNALS
  logic               rb_sel;
  logic [       11:0] rb_addr;
  logic [       31:0] rb_wdata;
  logic               rb_wr;
  logic               rb_rd;
  wire  [       31:0] rb_rdata;
  wire                rb_err;
  logic               start;
  logic [        7:0] mode;
  logic               abort;
  wire                busy;
  wire                done;
  wire  [       22:0] result;
  logic [        3:0] slice_mem;
  logic [       12:0] slice_words;
  logic [       11:0] slice_addr;
  wire  [       11:0] slice_next;
  wire                mem_evt;
  wire                mem_cause;
  wire  [        7:0] mem_code;
  wire  [        7:0] mem_item;
  wire                cfg_evt;
  wire                cfg_cause;
  wire  [        7:0] cfg_code;
  wire  [        7:0] cfg_item;
  logic [   NMEM-1:0] fn_valid;
  wire  [   NMEM-1:0] fn_ready;
  logic [   NMEM-1:0] fn_we;
  logic [NMEM*AW-1:0] fn_addr;
  logic [NMEM*DW-1:0] fn_wdata;
  logic [NMEM*DW-1:0] fn_wmask;
  wire  [   NMEM-1:0] fn_rvalid;
  wire  [NMEM*DW-1:0] fn_rdata;
  wire  [   NMEM-1:0] ram_cs;
  wire  [   NMEM-1:0] ram_we;
  wire  [NMEM*AW-1:0] ram_addr;
  wire  [NMEM*DW-1:0] ram_wdata;
  wire  [NMEM*DW-1:0] ram_wmask;
  wire  [NMEM*DW-1:0] ram_rdata;
  logic               rep_sel;
  wire  [       31:0] rep_rdata;
  wire                rep_err;
  wire                rep_shift;
  wire                rep_sdo;
  wire                rep_sdi;
  wire                rep_upd;
  wire                rep_irq;

  mb_mbist #(
      .NMEM      (NMEM),
      .NGRP      (NGRP),
      .HAS_TRANSP(HAS_TRANSP)
  ) u_dut (
      .clk              (clk),
      .rst_clk_n        (rst_clk_n),
      .rst_ret_clk_n    (rst_ret_clk_n),
      .frz              (frz),
      .rb_sel_i         (rb_sel),
      .rb_addr_i        (rb_addr),
      .rb_wdata_i       (rb_wdata),
      .rb_wr_i          (rb_wr),
      .rb_rd_i          (rb_rd),
      .rb_rdata_o       (rb_rdata),
      .rb_err_o         (rb_err),
      .rep_rb_sel_i     (rep_sel),
      .rep_rb_rdata_o   (rep_rdata),
      .rep_rb_err_o     (rep_err),
      .start_i          (start),
      .mode_i           (mode),
      .abort_i          (abort),
      .busy_o           (busy),
      .done_o           (done),
      .result_o         (result),
      .slice_mem_i      (slice_mem),
      .slice_words_i    (slice_words),
      .slice_addr_i     (slice_addr),
      .slice_next_addr_o(slice_next),
      .mem_flt_evt_o    (mem_evt),
      .mem_flt_cause_o  (mem_cause),
      .mem_flt_code_o   (mem_code),
      .mem_flt_item_o   (mem_item),
      .cfg_flt_evt_o    (cfg_evt),
      .cfg_flt_cause_o  (cfg_cause),
      .cfg_flt_code_o   (cfg_code),
      .cfg_flt_item_o   (cfg_item),
      .fn_valid_i       (fn_valid),
      .fn_ready_o       (fn_ready),
      .fn_we_i          (fn_we),
      .fn_addr_i        (fn_addr),
      .fn_wdata_i       (fn_wdata),
      .fn_wmask_i       (fn_wmask),
      .fn_rvalid_o      (fn_rvalid),
      .fn_rdata_o       (fn_rdata),
      .ram_cs_o         (ram_cs),
      .ram_we_o         (ram_we),
      .ram_addr_o       (ram_addr),
      .ram_wdata_o      (ram_wdata),
      .ram_wmask_o      (ram_wmask),
      .ram_rdata_i      (ram_rdata),
      .rep_shift_o      (rep_shift),
      .rep_sdo_o        (rep_sdo),
      .rep_sdi_i        (rep_sdi),
      .rep_upd_o        (rep_upd),
      .rep_irq_o        (rep_irq)
  );

  // REPAIR CHAIN
  // The macros of this bench have no spares, so every run turns repair off
  // first and the chain is a plain shift register that keeps loads clean.
  logic [42*NMEM-1:0] rep_chain;

  always_ff @(posedge clk) begin
    if (rep_shift) rep_chain <= {rep_chain[42*NMEM-2:0], rep_sdo};
  end

  assign rep_sdi = rep_chain[42*NMEM-1];

  // MACROS
  sram_model models[NMEM];

  for (genvar m = 0; m < NMEM; m++) begin : g_sram
    mbist_sram u_sram (
        .clk  (clk),
        .cs   (ram_cs[m]),
        .we   (ram_we[m]),
        .addr (ram_addr[m*AW+:AW]),
        .wdata(ram_wdata[m*DW+:DW]),
        .wmask(ram_wmask[m*DW+:DW]),
        .rdata(ram_rdata[m*DW+:DW])
    );

    initial begin
      #1;
      models[m] = u_sram.model;
    end
  end

  // BOOKKEEPING
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endtask

  // FUNCTIONAL SCOREBOARD
  // Expected contents per memory: a base image plus the functional writes since.
  bit [DW-1:0] base_mem[NMEM][DEPTH];
  bit [DW-1:0] alt_mem[NMEM][DEPTH];
  bit loose[NMEM];  // reads may also return alt_mem
  int fn_mode[NMEM];  // 0 idle, 1 reads, 2 reads and writes
  int fn_lo[NMEM];
  int fn_hi[NMEM];
  int fn_accepted[NMEM];
  int fn_responses[NMEM];
  int fn_wait[NMEM];
  int fn_max_wait = 0;
  bit dir_req[NMEM];  // directed read, issued even in the last freeze cycle
  int dir_addr[NMEM];

  typedef struct {
    bit [DW-1:0] value;
    bit [DW-1:0] other;
    bit          either;
    int          addr;
  } expect_t;
  expect_t exp_q[NMEM][$];

  for (genvar m = 0; m < NMEM; m++) begin : g_fn
    always @(posedge clk) begin
      bit taken;
      taken = fn_valid[m] && fn_ready[m];
      if (!rst_clk_n) begin
        fn_valid[m] <= 1'b0;
        exp_q[m].delete();
      end else begin
        if (taken && frz) fail($sformatf("mem %0d: request taken during the freeze", m));
        if (taken && !frz) begin
          int a;
          a = int'(fn_addr[m*AW+:AW]);
          fn_accepted[m]++;
          if (fn_we[m]) begin
            base_mem[m][a] = (base_mem[m][a] & ~fn_wmask[m*DW+:DW]) |
                (fn_wdata[m*DW+:DW] & fn_wmask[m*DW+:DW]);
            alt_mem[m][a] = base_mem[m][a];
          end else begin
            exp_q[m].push_back('{base_mem[m][a], alt_mem[m][a], loose[m], a});
          end
        end
        if (fn_rvalid[m]) begin
          fn_responses[m]++;
          if (exp_q[m].size() == 0) begin
            fail($sformatf("mem %0d: read data without a request", m));
          end else begin
            expect_t x;
            x = exp_q[m].pop_front();
            if (fn_rdata[m*DW+:DW] !== x.value && !(x.either && fn_rdata[m*DW+:DW] === x.other)) begin
              fail($sformatf(
                   "mem %0d addr %0d: functional read %h, expected %h",
                   m,
                   x.addr,
                   fn_rdata[m*DW+:DW],
                   x.value
                   ));
            end
          end
        end
        if (fn_valid[m] && !taken) begin
          fn_wait[m]++;
          if (fn_wait[m] > fn_max_wait) fn_max_wait = fn_wait[m];
        end
        if (dir_req[m] && (!fn_valid[m] || taken)) begin
          dir_req[m] = 1'b0;
          fn_wait[m] <= 0;
          fn_valid[m] <= 1'b1;
          fn_we[m] <= 1'b0;
          fn_addr[m*AW+:AW] <= AW'(dir_addr[m]);
        end else if (frz) begin
          fn_valid[m] <= 1'b0;
        end else if ((!fn_valid[m] || taken) && fn_mode[m] != 0 && $urandom_range(3) == 0) begin
          fn_wait[m] <= 0;
          fn_valid[m] <= 1'b1;
          fn_we[m] <= (fn_mode[m] == 2) && $urandom_range(1);
          fn_addr[m*AW+:AW] <= AW'($urandom_range(fn_hi[m], fn_lo[m]));
          fn_wdata[m*DW+:DW] <= {$urandom, $urandom};
          fn_wmask[m*DW+:DW] <= ($urandom_range(3) == 0) ? {$urandom, $urandom} : '1;
        end else if (taken) begin
          fn_valid[m] <= 1'b0;
        end
      end
    end
  end

  task automatic fn_stop_all();
    for (int m = 0; m < NMEM; m++) fn_mode[m] = 0;
    repeat (12) @(posedge clk);
    for (int m = 0; m < NMEM; m++) begin
      if (exp_q[m].size() != 0)
        fail($sformatf("mem %0d: %0d reads never answered", m, exp_q[m].size()));
    end
  endtask

  // Base image from the macro contents, taken while no test runs.
  task automatic sb_sync(input int m);
    for (int a = 0; a < DEPTH; a++) begin
      base_mem[m][a] = models[m].mem[a];
      alt_mem[m][a]  = models[m].mem[a];
    end
  endtask

  // REGISTER BUS
  task automatic rb_write(input logic [11:0] a, input logic [31:0] d);
    @(posedge clk);
    rb_sel   <= 1'b1;
    rb_wr    <= 1'b1;
    rb_addr  <= a;
    rb_wdata <= d;
    @(posedge clk);
    rb_sel <= 1'b0;
    rb_wr  <= 1'b0;
  endtask

  task automatic rep_write(input logic [11:0] a, input logic [31:0] d);
    @(posedge clk);
    rep_sel  <= 1'b1;
    rb_wr    <= 1'b1;
    rb_addr  <= a;
    rb_wdata <= d;
    @(posedge clk);
    rep_sel <= 1'b0;
    rb_wr   <= 1'b0;
  endtask

  task automatic rb_read(input logic [11:0] a, output logic [31:0] d);
    @(posedge clk);
    rb_sel  <= 1'b1;
    rb_rd   <= 1'b1;
    rb_addr <= a;
    @(posedge clk);
    rb_sel <= 1'b0;
    rb_rd  <= 1'b0;
    #1;
    d = rb_rdata;
  endtask

  // ENGINE
  logic   [22:0] last_result;
  int            last_cycles;
  int            abort_after;

  longint        run_t0;
  bit            in_run = 1'b0;

  // last_cycles counts from the start cycle to the done cycle.
  task automatic run(input logic [1:0] owner, input bit transparent);
    int k;
    rep_write(12'h000, 32'd0);
    @(posedge clk);
    start <= 1'b1;
    mode  <= {5'd0, transparent, owner};
    run_t0 = cycle;
    in_run = 1'b1;
    fork
      begin
        if (abort_after >= 0) begin
          repeat (abort_after) @(posedge clk);
          if (in_run) abort <= 1'b1;
        end
      end
    join_none
    @(posedge clk);
    start <= 1'b0;
    k = 1;
    #1;
    if (!busy) fail("busy low after start");
    while (!done) begin
      @(posedge clk);
      k++;
      #1;
      if (!busy) fail("busy fell before done");
    end
    last_result = result;
    last_cycles = k;
    in_run = 1'b0;
    @(posedge clk);
    abort <= 1'b0;
    #1;
    if (busy) fail("busy high after done");
    abort_after = -1;
  endtask

  function automatic logic [22:0] res(logic [2:0] st, logic [7:0] code, logic [7:0] item);
    return {st, UNIT_MBIST, code, item};
  endfunction

  task automatic check_result(input logic [22:0] want, input string what);
    logic [31:0] d;
    if (last_result !== want)
      fail($sformatf("%s: result %h, expected %h", what, last_result, want));
    rb_read(R_RESULT, d);
    if (d[22:0] !== want) fail($sformatf("%s: RESULT register %h", what, d));
  endtask

  // FAULT EVENT MONITOR
  int mem_events[$];
  int cfg_events[$];
  logic [7:0] cfg_codes[$];
  always @(posedge clk) begin
    if (rst_clk_n && mem_evt) begin
      mem_events.push_back(int'(mem_item));
      if (mem_code !== CODE_MEM_FAIL || !mem_cause) fail("memory event code or cause");
    end
    if (rst_clk_n && cfg_evt) begin
      cfg_events.push_back(int'(cfg_item));
      cfg_codes.push_back(cfg_code);
    end
  end

  // MACRO ACTIVITY
  // First and last macro access of each memory during a run, to check the budget.
  longint first_access[NMEM];
  longint last_access [NMEM];
  always @(posedge clk) begin
    for (int m = 0; m < NMEM; m++) begin
      if (ram_cs[m] === 1'b1) begin
        if (first_access[m] < 0) first_access[m] = cycle;
        last_access[m] = cycle;
      end
    end
  end

  task automatic clear_activity();
    for (int m = 0; m < NMEM; m++) begin
      first_access[m] = -1;
      last_access[m]  = -1;
    end
  endtask

  // RESETS
  task automatic power_on();
    rst_ret_clk_n = 1'b0;
    rst_clk_n = 1'b0;
    frz = 1'b1;
    rb_sel = 1'b0;
    rep_sel = 1'b0;
    rb_wr = 1'b0;
    rb_rd = 1'b0;
    rb_addr = '0;
    rb_wdata = '0;
    start = 1'b0;
    mode = '0;
    abort = 1'b0;
    slice_mem = '0;
    slice_words = '0;
    slice_addr = '0;
    abort_after = -1;
    for (int m = 0; m < NMEM; m++) begin
      fn_mode[m] = 0;
      loose[m]   = 1'b0;
      fn_lo[m]   = 0;
      fn_hi[m]   = DEPTH - 1;
    end
    repeat (3) @(posedge clk);
    rst_ret_clk_n <= 1'b1;
    rst_clk_n <= 1'b1;
    @(posedge clk);
    frz <= 1'b0;
    @(posedge clk);
  endtask

  // Freeze first, internal reset two cycles later, freeze falls one cycle after release.
  // A read of read_addr on memory read_mem is presented in the first cycle after the freeze.
  task automatic warm_reset(input int hold, input int read_mem, input int read_addr);
    frz <= 1'b1;
    repeat (2) @(posedge clk);
    rst_clk_n <= 1'b0;
    repeat (hold) @(posedge clk);
    rst_clk_n <= 1'b1;
    dir_req[read_mem]  = 1'b1;
    dir_addr[read_mem] = read_addr;
    @(posedge clk);
    frz <= 1'b0;
    #1;
  endtask

  // LOG CHECK
  task automatic read_log(output miscompare_t entries[$], output int count, output int overflow);
    logic [31:0] d;
    logic [31:0] w0;
    logic [31:0] w1;
    logic [31:0] w2;
    rb_read(R_LOG_STAT, d);
    count = int'(d[4:0]);
    overflow = int'(d[31:16]);
    entries.delete();
    for (int i = 0; i < count; i++) begin
      miscompare_t f;
      rb_read(R_LOG + 12'(16 * i), w0);
      rb_read(R_LOG + 12'(16 * i + 4), w1);
      rb_read(R_LOG + 12'(16 * i + 8), w2);
      f.mem  = int'(w0[31:28]);
      f.elem = int'(w0[26:24]);
      f.op   = int'(w0[22:20]);
      f.addr = int'(w0[11:0]);
      f.bits = {w2, w1};
      entries.push_back(f);
    end
  endtask

  function automatic bit same(miscompare_t a, miscompare_t b);
    return a.mem == b.mem && a.addr == b.addr && a.elem == b.elem && a.op == b.op && a.bits == b.bits;
  endfunction

  function automatic string fmt(miscompare_t f);
    return
        $sformatf("mem %0d addr %0d elem %0d op %0d bits %h", f.mem, f.addr, f.elem, f.op, f.bits);
  endfunction

  // Log entries against the reference: in order when exact, as a set otherwise.
  task automatic check_log(input miscompare_t want[$], input bit exact_order, input string what);
    miscompare_t got      [$];
    int          count;
    int          overflow;
    int          kept;
    bit          used     [$];
    read_log(got, count, overflow);
    $display("  %s: %0d miscompares predicted, log holds %0d, overflow %0d", what, want.size(),
             count, overflow);
    kept = (want.size() > 16) ? 16 : want.size();
    if (count != kept) fail($sformatf("%s: log count %0d, expected %0d", what, count, kept));
    if (overflow != want.size() - kept) begin
      fail($sformatf("%s: overflow %0d, expected %0d", what, overflow, want.size() - kept));
    end
    if (mem_events.size() != kept) begin
      fail($sformatf("%s: %0d memory events, expected %0d", what, mem_events.size(), kept));
    end
    for (int i = 0; i < want.size(); i++) used.push_back(1'b0);
    foreach (got[i]) begin
      bit found;
      found = 1'b0;
      if (i < mem_events.size() && mem_events[i] != got[i].mem) begin
        fail($sformatf("%s: event %0d names memory %0d, log %0d", what, i, mem_events[i], got[i].mem
             ));
      end
      if (exact_order) begin
        found = (i < want.size()) && same(got[i], want[i]);
      end else begin
        foreach (want[j]) begin
          if (!found && !used[j] && same(got[i], want[j])) begin
            used[j] = 1'b1;
            found   = 1'b1;
          end
        end
      end
      if (!found) fail($sformatf("%s: unexpected log entry %0d: %s", what, i, fmt(got[i])));
    end
    rb_write(R_LOG_STAT, 32'h100);
    mem_events.delete();
  endtask

  // REFERENCE RUNS
  sram_model refs[NMEM];
  miscompare_t want[$];

  // Reference copies of the enabled memories, run with the program and compared afterwards.
  task automatic predict_march(input bit [NMEM-1:0] enabled, input bit [17:0] ucode[8],
                               input int last, input int bg, input bit row_fast);
    want.delete();
    for (int m = 0; m < NMEM; m++) begin
      if (enabled[m]) begin
        refs[m] = new();
        refs[m].copy_from(models[m]);
        run_march(refs[m], m, ucode, last, bg, row_fast, want);
      end
    end
  endtask

  task automatic check_contents(input bit [NMEM-1:0] enabled, input string what);
    for (int m = 0; m < NMEM; m++) begin
      if (enabled[m]) begin
        int bad;
        bad = 0;
        for (int a = 0; a < DEPTH; a++) begin
          if (models[m].mem[a] !== refs[m].mem[a]) bad++;
        end
        if (bad != 0)
          fail($sformatf("%s: memory %0d differs from the reference in %0d words", what, m, bad));
      end
    end
  endtask

  function automatic int lowest(miscompare_t q[$]);
    int low;
    low = NMEM;
    foreach (q[i]) if (q[i].mem < low) low = q[i].mem;
    return low;
  endfunction

  task automatic load_ucode(input bit [17:0] ucode[8]);
    for (int e = 0; e < 8; e++) rb_write(R_UCODE + 12'(4 * e), {14'd0, ucode[e]});
  endtask

  // TESTS
  bit [17:0] march[8];

  task automatic test_clean_all();
    logic [31:0] d;
    $display("TEST clean March C- on every memory");
    for (int m = 0; m < NMEM; m++) begin
      models[m].fill(m + 1);
      sb_sync(m);
      for (int a = 0; a < DEPTH; a++) alt_mem[m][a] = '0;
      loose[m]   = 1'b1;
      fn_mode[m] = 1;
    end
    predict_march('1, march, 5, 0, 1'b0);
    clear_activity();
    run(OWN_POST, 1'b0);
    fn_stop_all();
    check_result(res(ST_PASS, CODE_NONE, 8'd0), "clean");
    check_contents('1, "clean");
    $display("  March C- on %0d memories took %0d cycles", NMEM, last_cycles);
    if (last_cycles > 165000) fail($sformatf("clean run took %0d cycles", last_cycles));
    rb_read(R_LOG_STAT, d);
    if (d[4:0] != 0) fail("clean run logged miscompares");
    // four lanes in parallel at the reset budget
    for (int g = 0; g < NGRP; g++) begin
      if (first_access[g*MPG] - run_t0 > 64) fail($sformatf("lane %0d started late", g));
    end
    for (int m = 0; m < NMEM; m++) begin
      sb_sync(m);
      loose[m]   = 1'b0;
      fn_mode[m] = 2;
    end
    repeat (200) @(posedge clk);
    fn_stop_all();
  endtask

  task automatic test_faults(input bit row_fast);
    bit [NMEM-1:0] enabled;
    int mem_coupling_high;
    int mem_stuck;
    int mem_transition;
    int mem_coupling_low;
    $display("TEST fault detection, row fast %0d", row_fast);
    // one memory per lane in the large build, four in the one lane of the small build
    mem_coupling_high = (BUILD == 0) ? 2 : 0;
    mem_stuck = (BUILD == 0) ? 5 : 1;
    mem_transition = (BUILD == 0) ? 9 : 2;
    mem_coupling_low = (BUILD == 0) ? 14 : 3;
    enabled = '0;
    enabled[mem_coupling_high] = 1'b1;
    enabled[mem_stuck] = 1'b1;
    enabled[mem_transition] = 1'b1;
    enabled[mem_coupling_low] = 1'b1;
    for (int m = 0; m < NMEM; m++) begin
      models[m].faults.delete();
      models[m].fill(100 + m);
    end
    models[mem_stuck].faults.push_back('{FAULT_STUCK, 100, 3, 1'b1, 0, 0, 1'b0});
    models[mem_transition].faults.push_back('{FAULT_TRANSITION, 2000, 63, 1'b1, 0, 0, 1'b0});
    models[mem_coupling_high].faults.push_back('{FAULT_COUPLING, DEPTH - 1, 7, 1'b1, 0, 7, 1'b1});
    models[mem_coupling_low].faults.push_back('{FAULT_COUPLING, 0, 12, 1'b0, DEPTH - 1, 12, 1'b1});
    rb_write(R_MEM_EN, 32'(enabled));
    rb_write(R_CTRL, {25'd0, 3'd5, 2'd0, row_fast, 1'b1});
    predict_march(enabled, march, 5, 0, row_fast);
    if (want.size() == 0 || want.size() > 16)
      fail($sformatf("fault set gives %0d miscompares", want.size()));
    foreach (enabled[m]) begin
      if (enabled[m]) begin
        bit seen;
        seen = 0;
        foreach (want[i]) if (want[i].mem == m) seen = 1;
        if (!seen) fail($sformatf("reference misses the fault of memory %0d", m));
      end
    end
    run(OWN_SW, 1'b0);
    check_result(res(ST_FAIL, CODE_MEM_FAIL, 8'(lowest(want))), "faults");
    check_log(want, 1'b0, "faults");
    check_contents(enabled, "faults");
    for (int m = 0; m < NMEM; m++) models[m].faults.delete();
    rb_write(R_MEM_EN, 32'hFFFF);
    rb_write(R_CTRL, 32'h50);
  endtask

  task automatic test_overflow();
    bit [NMEM-1:0] enabled;
    int mem_overflow;
    $display("TEST log overflow");
    mem_overflow = NMEM / 2 - 1;
    enabled = '0;
    enabled[mem_overflow] = 1'b1;
    models[mem_overflow].fill(7);
    for (int i = 0; i < 10; i++)
      models[mem_overflow].faults.push_back('{FAULT_STUCK, 300 * i + 5, i, 1'b0, 0, 0, 1'b0});
    rb_write(R_MEM_EN, 32'(enabled));
    predict_march(enabled, march, 5, 0, 1'b0);
    run(OWN_SW, 1'b0);
    check_result(res(ST_FAIL, CODE_MEM_FAIL, 8'(mem_overflow)), "overflow");
    begin
      logic [31:0] d;
      rb_read(R_STATUS, d);
      if (d != 32'h2) fail($sformatf("overflow: STATUS %h", d));
    end
    check_log(want, 1'b1, "overflow");
    begin
      logic [31:0] d;
      rb_read(R_LOG_STAT, d);
      if (d != 0) fail($sformatf("log not cleared: %h", d));
    end
    models[mem_overflow].faults.delete();
    rb_write(R_MEM_EN, 32'hFFFF);
  endtask

  task automatic test_budget();
    bit [17:0] quick[8];
    bit [15:0] enabled;
    int weight[16];
    if (BUILD != 0) return;
    $display("TEST power budget");
    quick = '{default: 18'h0};
    quick[0] = 18'h21002;
    load_ucode(quick);
    rb_write(R_CTRL, 32'h01);
    enabled = 16'b0001_0001_0001_0011;
    for (int m = 0; m < 16; m++) weight[m] = 1;
    weight[0]  = 5;
    weight[4]  = 2;
    weight[8]  = 3;
    weight[12] = 2;
    rb_write(R_BUDGET, 32'd4);
    begin
      logic [31:0] d;
      rb_read(R_BUDGET, d);
      if (d != 32'd4) fail($sformatf("budget: BUDGET reads %h", d));
    end
    rb_write(R_MEM_EN, 32'(enabled));
    rb_write(R_WEIGHT0, {
             4'(weight[7]),
             4'(weight[6]),
             4'(weight[5]),
             4'(weight[4]),
             4'(weight[3]),
             4'(weight[2]),
             4'(weight[1]),
             4'(weight[0])
             });
    rb_write(R_WEIGHT1, {
             4'(weight[15]),
             4'(weight[14]),
             4'(weight[13]),
             4'(weight[12]),
             4'(weight[11]),
             4'(weight[10]),
             4'(weight[9]),
             4'(weight[8])
             });
    cfg_events.delete();
    cfg_codes.delete();
    clear_activity();
    run(OWN_SW, 1'b0);
    check_result(res(ST_FAIL, CODE_MEM_BUDGET, 8'd0), "budget");
    if (cfg_events.size() != 1 || cfg_events[0] != 0 || cfg_codes[0] != CODE_MEM_BUDGET) begin
      fail($sformatf("budget: %0d config events", cfg_events.size()));
    end
    if (first_access[0] >= 0) fail("budget: overweight memory was accessed");
    // weights of memories with overlapping access windows
    for (longint c = 0; c < cycle; c += 7) begin
      int sum;
      sum = 0;
      for (int m = 0; m < NMEM; m++) begin
        if (first_access[m] >= 0 && first_access[m] <= c && last_access[m] >= c) sum += weight[m];
      end
      if (sum > 4) begin
        fail($sformatf("budget exceeded at cycle %0d: %0d", c, sum));
        break;
      end
    end
    for (int m = 1; m < NMEM; m++) begin
      if (enabled[m] && first_access[m] < 0) fail($sformatf("budget: memory %0d not tested", m));
    end
    begin
      logic [31:0] d;
      rb_read(R_FAIL_MAP, d);
      if (d != 32'h0001_0000) fail($sformatf("budget: FAIL_MAP %h", d));
    end
    rb_write(R_WEIGHT0, 32'h1111_1111);
    rb_write(R_WEIGHT1, 32'h1111_1111);
    rb_write(R_MEM_EN, 32'hFFFF);
    rb_write(R_CTRL, 32'h50);
  endtask

  task automatic test_programs();
    bit [17:0] prog[8];
    bit [NMEM-1:0] enabled;
    int mem_clean;
    int mem_faulty;
    $display("TEST programmed microcode, backgrounds and addressing");
    // w0; pause; up (r0, w1, r1); down (r1, w0, r0, w1); up (r1)
    prog = '{default: 18'h0};
    prog[0] = 18'h21002;
    prog[1] = 18'h30000;
    prog[2] = {2'd0, 1'b0, 3'd3, 12'b01_11_00};
    prog[3] = {2'd1, 1'b0, 3'd4, 12'b11_00_10_01};
    prog[4] = {2'd0, 1'b0, 3'd1, 12'b00_00_00_01};
    load_ucode(prog);
    rb_write(R_PAUSE, 32'd40);
    mem_clean = (BUILD == 0) ? 6 : 1;
    mem_faulty = (BUILD == 0) ? 10 : 2;
    enabled = '0;
    enabled[mem_clean] = 1'b1;
    enabled[mem_faulty] = 1'b1;
    rb_write(R_MEM_EN, 32'(enabled));
    for (int bg = 0; bg < 4; bg++) begin
      bit row_fast;
      row_fast = bg[0];
      models[mem_clean].fill(60 + bg);
      models[mem_faulty].fill(70 + bg);
      models[mem_faulty].faults.push_back('{FAULT_STUCK, 77, 40, 1'b0, 0, 0, 1'b0});
      models[mem_faulty].faults.push_back('{FAULT_TRANSITION, 1234, 5, 1'b0, 0, 0, 1'b0});
      rb_write(R_CTRL, {25'd0, 3'd4, 2'(bg), row_fast, 1'b1});
      predict_march(enabled, prog, 4, bg, row_fast);
      run(OWN_SW, 1'b0);
      check_result(res(ST_FAIL, CODE_MEM_FAIL, 8'(mem_faulty)), $sformatf("program bg %0d", bg));
      check_log(want, 1'b1, $sformatf("program bg %0d", bg));
      check_contents(enabled, $sformatf("program bg %0d", bg));
      models[mem_faulty].faults.delete();
    end
    // element with no operations
    prog[3][14:12] = 3'd0;
    load_ucode(prog);
    cfg_events.delete();
    run(OWN_SW, 1'b0);
    check_result(res(ST_FAIL, CODE_MEM_CFG, 8'hFF), "bad program");
    if (last_cycles != 3) fail($sformatf("bad program: done after %0d cycles", last_cycles));
    if (cfg_events.size() != 1) fail("bad program: no config event");
    march_c(prog);
    load_ucode(prog);
    rb_write(R_MEM_EN, 32'hFFFF);
    rb_write(R_CTRL, 32'h50);
  endtask

  task automatic test_transparent();
    logic [31:0] d;
    int mem_a;
    int mem_b;
    $display("TEST transparent runs");
    if (BUILD != 0) begin
      run(OWN_SW, 1'b1);
      check_result(res(ST_FAIL, CODE_MEM_CFG, 8'hFF), "transparent in the small build");
      return;
    end
    mem_a = 6;
    mem_b = 10;
    models[mem_a].fill(600);
    sb_sync(mem_a);
    fn_mode[mem_a] = 2;
    fn_lo[mem_a]   = 4070;
    fn_hi[mem_a]   = 4095;
    rb_write(R_TR_MEM, 32'd6);
    rb_write(R_TR_ADDR, 32'd4090);
    rb_write(R_TR_WORDS, 32'd20);
    run(OWN_SW, 1'b1);
    fn_stop_all();
    check_result(res(ST_PASS, CODE_NONE, 8'd0), "transparent");
    for (int a = 0; a < DEPTH; a++) begin
      if (models[mem_a].mem[a] !== base_mem[mem_a][a]) begin
        fail($sformatf("transparent: word %0d changed", a));
        break;
      end
    end
    rb_read(R_TR_NEXT, d);
    if (d != 32'd14) fail($sformatf("transparent: TR_NEXT %0d", d));
    if (slice_next != 12'd14) fail("transparent: next address port");
    fn_lo[mem_a] = 0;
    fn_hi[mem_a] = DEPTH - 1;

    // slice with a stuck bit in range
    models[mem_b].fill(1000);
    models[mem_b].faults.push_back('{FAULT_STUCK, 103, 17, ~models[mem_b].mem[103][17], 0, 0, 1'b0
                                   });
    refs[mem_b] = new();
    refs[mem_b].copy_from(models[mem_b]);
    want.delete();
    run_transparent(refs[mem_b], mem_b, 100, 5, want);
    slice_mem   <= 4'd10;
    slice_addr  <= 12'd100;
    slice_words <= 13'd5;
    run(OWN_SLICE, 1'b1);
    check_result(res(ST_FAIL, CODE_MEM_FAIL, 8'd10), "slice");
    check_log(want, 1'b1, "slice");
    check_contents(NMEM'(1) << mem_b, "slice");
    if (slice_next != 12'd105) fail($sformatf("slice: next address %0d", slice_next));
    models[mem_b].faults.delete();

    // disabled memory
    rb_write(R_MEM_EN, 32'hFFBF);
    run(OWN_SW, 1'b1);
    check_result(res(ST_FAIL, CODE_MEM_CFG, 8'd6), "transparent on a disabled memory");
    rb_write(R_MEM_EN, 32'hFFFF);
  endtask

  // Warm reset at every cycle of the transparent element, then a read in the first free cycle.
  task automatic test_transparent_reset();
    if (BUILD != 0) return;
    $display("TEST warm reset inside the transparent element");
    for (int offset = 0; offset < 10; offset++) begin
      bit     [DW-1:0] snapshot[DEPTH];
      longint          t_first;
      models[3].fill(300 + offset);
      for (int a = 0; a < DEPTH; a++) snapshot[a] = models[3].mem[a];
      sb_sync(3);
      rb_write(R_TR_MEM, 32'd3);
      rb_write(R_TR_ADDR, 32'd50);
      rb_write(R_TR_WORDS, 32'd3);
      clear_activity();
      @(posedge clk);
      start <= 1'b1;
      mode  <= {5'd0, 1'b1, OWN_SW};
      @(posedge clk);
      start <= 1'b0;
      while (first_access[3] < 0) @(posedge clk);
      t_first = first_access[3];
      while (cycle < t_first + offset) @(posedge clk);
      fn_responses[3] = 0;
      warm_reset(3, 3, 50);
      if (fn_valid[3] !== 1'b1) fail("reset: no functional request in the first cycle");
      repeat (30) @(posedge clk);
      if (fn_responses[3] == 0) fail("reset: no read response");
      for (int a = 0; a < DEPTH; a++) begin
        if (models[3].mem[a] !== snapshot[a]) begin
          fail($sformatf("reset at offset %0d: word %0d not restored", offset, a));
          break;
        end
      end
      if (u_dut.u_dispatch.g_col[3].u_col.dirty_q)
        fail($sformatf("reset at offset %0d: word still dirty", offset));
      fn_responses[3] = 0;
    end
  endtask

  // Warm reset in mid-March with functional traffic, then a read in the first free cycle.
  task automatic test_reset_mid_march();
    logic [31:0] d;
    $display("TEST warm reset in mid-March");
    for (int m = 0; m < NMEM; m++) begin
      models[m].fill(500 + m);
      sb_sync(m);
      for (int a = 0; a < DEPTH; a++) alt_mem[m][a] = '0;
      loose[m]   = 1'b1;
      fn_mode[m] = 1;
    end
    @(posedge clk);
    start <= 1'b1;
    mode  <= {5'd0, 1'b0, OWN_POST};
    @(posedge clk);
    start <= 1'b0;
    repeat (2500) @(posedge clk);
    fn_responses[0] = 0;
    warm_reset(4, 0, 9);
    for (int m = 0; m < NMEM; m++) begin
      sb_sync(m);
      loose[m] = 1'b0;
    end
    if (busy !== 1'b0) fail("mid-March reset: engine still busy");
    for (int m = 0; m < NMEM; m++) fn_mode[m] = 2;
    repeat (300) @(posedge clk);
    fn_stop_all();
    if (fn_responses[0] == 0) fail("mid-March reset: first read not answered");
    rb_read(R_CTRL, d);
    if (d != 32'h50) fail("mid-March reset: CTRL not at its reset value");
  endtask

  task automatic test_abort();
    logic [31:0] d;
    int mem_a;
    $display("TEST abort");
    for (int m = 0; m < NMEM; m++) models[m].fill(900 + m);
    abort_after = 3000;
    run(OWN_POST, 1'b0);
    check_result(res(ST_ABORTED, CODE_NONE, 8'd0), "abort destructive");
    if (last_cycles > 3000 + 40) fail($sformatf("abort took %0d cycles", last_cycles));
    if (BUILD != 0) return;
    mem_a = 12;
    for (int offset = 0; offset < 20; offset++) begin
      bit [DW-1:0] snapshot[DEPTH];
      models[mem_a].fill(1200 + offset);
      for (int a = 0; a < DEPTH; a++) snapshot[a] = models[mem_a].mem[a];
      rb_write(R_TR_MEM, 32'd12);
      rb_write(R_TR_ADDR, 32'd7);
      rb_write(R_TR_WORDS, 32'd4);
      clear_activity();
      abort_after = 1 + offset;
      run(OWN_SW, 1'b1);
      check_result(res(ST_ABORTED, CODE_NONE, 8'd0), "abort transparent");
      if (last_cycles > 1 + offset + 40)
        fail($sformatf("abort at %0d took %0d cycles", offset, last_cycles));
      for (int a = 0; a < DEPTH; a++) begin
        if (models[mem_a].mem[a] !== snapshot[a]) begin
          fail($sformatf("abort at %0d: word %0d not restored", offset, a));
          break;
        end
      end
      rb_read(R_TR_NEXT, d);
      if (d < 7 || d > 11 || (offset == 0 && d != 7)) begin
        fail($sformatf("abort at %0d: TR_NEXT %0d", offset, d));
      end
    end
  endtask

  initial begin
    march_c(march);
    power_on();
    #2;
    test_clean_all();
    test_faults(1'b0);
    test_faults(1'b1);
    test_overflow();
    test_budget();
    test_programs();
    test_transparent();
    test_transparent_reset();
    test_reset_mid_march();
    test_abort();
    if (fn_max_wait > 60000) fail($sformatf("functional request waited %0d cycles", fn_max_wait));
    if (errors == 0) $display("PASS tb_mbist");
    else $display("FAIL tb_mbist: %0d errors", errors);
    $finish;
  end

  initial begin
    $display("tb_mbist: start");
    #50ms;
    $error("timeout");
    $finish;
  end

endmodule
