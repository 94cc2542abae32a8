// Unit testbench of the repair window, the solution file and the repair-chain loader.
module tb_rep #(
    parameter int BUILD = 0
);

  localparam int NMEM = (BUILD == 0) ? 16 : 4;
  localparam int WORD_W = 42;
  localparam int N = WORD_W * NMEM;

  // REGISTERS
  localparam logic [11:0] R_CTRL = 12'h000;
  localparam logic [11:0] R_STATUS = 12'h004;
  localparam logic [11:0] R_STATE = 12'h008;
  localparam logic [11:0] R_ROWS0 = 12'h100;
  localparam logic [11:0] R_COLS0 = 12'h104;
  localparam logic [31:0] ST_REPAIRED = 32'h001;
  localparam logic [31:0] ST_CHAIN_FAULT = 32'h002;
  localparam logic [31:0] ST_WR_REFUSED = 32'h004;
  localparam logic [31:0] ST_BUSY = 32'h100;

  // LOAD TIMING, in cycles after the load_i cycle
  localparam int T_SHIFT = 3;
  localparam int T_UPDATE = 2 * N + 4;
  localparam int T_DONE = 2 * N + 5;
  localparam int T_HOLD = T_UPDATE - 3;  // first cycle of upd_hold_o

  // CLOCK AND RESETS
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic              rst_clk_n;
  logic              rst_ret_clk_n;
  logic              frz;

  // DUT SIGNALS
  logic              rb_sel;
  logic [      11:0] rb_addr;
  logic [      31:0] rb_wdata;
  logic              rb_wr;
  logic              rb_rd;
  wire  [      31:0] rb_rdata;
  wire               rb_err;
  wire               en;
  logic              flow_busy;
  logic              flow_repaired;
  logic              sol_wr;
  logic [       3:0] sol_mem;
  logic [       1:0] sol_state_in;
  logic [WORD_W-1:0] sol_word_in;
  wire  [2*NMEM-1:0] sol_state;
  wire  [     N-1:0] sol_word;
  logic              load;
  logic              load_abort;
  wire               load_busy;
  wire               load_done;
  wire               load_ok;
  wire               load_fault;
  wire  [       3:0] load_mem;
  wire               rep_shift;
  wire               rep_sdo;
  wire               rep_sdi;
  wire               rep_upd;
  wire               upd_hold;
  wire               irq;

  mb_mbist_rep #(
      .NMEM(NMEM)
  ) dut (
      .clk            (clk),
      .rst_clk_n      (rst_clk_n),
      .rst_ret_clk_n  (rst_ret_clk_n),
      .frz            (frz),
      .rb_sel_i       (rb_sel),
      .rb_addr_i      (rb_addr),
      .rb_wdata_i     (rb_wdata),
      .rb_wr_i        (rb_wr),
      .rb_rd_i        (rb_rd),
      .rb_rdata_o     (rb_rdata),
      .rb_err_o       (rb_err),
      .en_o           (en),
      .flow_busy_i    (flow_busy),
      .flow_repaired_i(flow_repaired),
      .sol_wr_i       (sol_wr),
      .sol_mem_i      (sol_mem),
      .sol_state_i    (sol_state_in),
      .sol_word_i     (sol_word_in),
      .sol_state_o    (sol_state),
      .sol_word_o     (sol_word),
      .load_i         (load),
      .load_abort_i   (load_abort),
      .load_busy_o    (load_busy),
      .load_done_o    (load_done),
      .load_ok_o      (load_ok),
      .load_fault_o   (load_fault),
      .load_mem_o     (load_mem),
      .rep_shift_o    (rep_shift),
      .rep_sdo_o      (rep_sdo),
      .rep_sdi_i      (rep_sdi),
      .rep_upd_o      (rep_upd),
      .upd_hold_o     (upd_hold),
      .irq_o          (irq)
  );

  // BOOKKEEPING
  int     errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endtask

  // CHAIN MODEL
  // Memory m holds C[42m+41:42m]. A stuck link forces C[stuck_at] to
  // stuck_val at every shift, and flip_at inverts the chain output at one
  // shift of a load.
  logic   [N-1:0] chain_q;
  logic   [N-1:0] latch_q;  // repair latches of all macros
  int             stuck_at = -1;
  int             flip_at = -1;
  logic           frz_q = 1'b0;
  logic           stuck_val = 1'b0;
  int             n_shift = 0;
  int             n_update = 0;
  longint         first_shift_cycle = -1;
  longint         update_cycle = -1;
  longint         done_cycle = -1;
  logic   [  2:0] hold_seen_q = '0;  // upd_hold_o in the three cycles before
  int             n_hold = 0;
  longint         hold_cycle = -1;
  bit             hold_checks = 1'b0;  // from the first reset release on

  assign rep_sdi = chain_q[N-1] ^ (rep_shift && (n_shift == flip_at));

  always @(posedge clk) begin
    if (rep_shift) begin
      chain_q <= {chain_q[N-2:0], rep_sdo};
      if (stuck_at >= 0) chain_q[stuck_at] <= stuck_val;
      if (first_shift_cycle < 0) first_shift_cycle = cycle;
      n_shift++;
    end
    if (rep_upd) begin
      latch_q <= chain_q;
      update_cycle = cycle;
      n_update++;
    end
    if (load_done) done_cycle = cycle;
    if (upd_hold) begin
      if (hold_cycle < 0) hold_cycle = cycle;
      n_hold++;
    end
    if (hold_checks && rep_upd && hold_seen_q != 3'b111)
      fail("update without the hold in the three cycles before");
    if (hold_checks && upd_hold && (rep_upd || load_done || !load_busy))
      fail("hold outside the update window");
    hold_seen_q <= {hold_seen_q[1:0], upd_hold === 1'b1};
    if (rep_shift && rep_upd) fail("shift and update together");
    if (frz && frz_q && (rep_shift || rep_upd)) fail("shift or update in the freeze");
    frz_q <= frz;
  end

  // FILE MODEL
  logic [N-1:0] file_word;
  logic [2*NMEM-1:0] file_state;

  function automatic logic [31:0] rows_reg(logic [WORD_W-1:0] w);
    return {3'd0, w[25:13], 3'd0, w[12:0]};
  endfunction

  function automatic logic [31:0] cols_reg(logic [WORD_W-1:0] w);
    return {16'd0, w[41:26]};
  endfunction

  // A load sends C[N-1-k] of the file at shift k of each pass. This model
  // runs both passes on a copy of the chain with the stuck link and returns
  // the first mismatching shift of the second pass, or -1.
  function automatic int first_mismatch(logic [N-1:0] start, logic [N-1:0] file);
    logic [N-1:0] c = start;
    logic out;
    for (int k = 0; k < 2 * N; k++) begin
      logic bit_in = file[N-1-(k%N)];
      out = c[N-1];
      if (k >= N && out != bit_in) return k - N;
      c = {c[N-2:0], bit_in};
      if (stuck_at >= 0) c[stuck_at] = stuck_val;
    end
    return -1;
  endfunction

  // BUS
  task automatic rb_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    rb_sel   = 1'b1;
    rb_wr    = 1'b1;
    rb_addr  = addr;
    rb_wdata = data;
    @(negedge clk);
    rb_sel = 1'b0;
    rb_wr  = 1'b0;
  endtask

  task automatic rb_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    rb_sel  = 1'b1;
    rb_rd   = 1'b1;
    rb_addr = addr;
    @(negedge clk);
    rb_sel = 1'b0;
    rb_rd  = 1'b0;
    data   = rb_rdata;
    if (rb_err) fail($sformatf("read error at 0x%03h", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] d;
    rb_read(addr, d);
    if (d !== want) fail($sformatf("%s: 0x%03h reads %h, expected %h", what, addr, d, want));
  endtask

  task automatic check_file(input string what);
    if (sol_word !== file_word || sol_state !== file_state)
      fail($sformatf("%s: file differs from model", what));
    expect_reg(R_STATE, 32'(file_state), what);
    for (int m = 0; m < 16; m++) begin
      logic [WORD_W-1:0] w = (m < NMEM) ? file_word[m*WORD_W+:WORD_W] : '0;
      expect_reg(R_ROWS0 + 12'(8 * m), rows_reg(w), what);
      expect_reg(R_COLS0 + 12'(8 * m), cols_reg(w), what);
    end
  endtask

  // Writes every entry of the file through the register bus.
  task automatic write_file_random();
    logic [31:0] r;
    for (int m = 0; m < 16; m++) begin
      r = $urandom;
      rb_write(R_ROWS0 + 12'(8 * m), r);
      if (m < NMEM) file_word[m*WORD_W+:26] = {r[28:16], r[12:0]};
      r = $urandom;
      rb_write(R_COLS0 + 12'(8 * m), r);
      if (m < NMEM) file_word[m*WORD_W+26+:16] = r[15:0];
    end
    r = $urandom;
    rb_write(R_STATE, r);
    file_state = r[2*NMEM-1:0];
  endtask

  task automatic flow_write(input int m, input logic [1:0] st, input logic [WORD_W-1:0] w);
    @(negedge clk);
    sol_wr       = 1'b1;
    sol_mem      = 4'(m);
    sol_state_in = st;
    sol_word_in  = w;
    @(negedge clk);
    sol_wr = 1'b0;
  endtask

  // LOAD
  // Starts a load and waits for its done, at most T_DONE cycles.
  task automatic run_load(input int abort_after, output logic ok, output logic fault,
                          output logic [3:0] mem, output longint start_cycle);
    first_shift_cycle = -1;
    update_cycle = -1;
    done_cycle = -1;
    hold_cycle = -1;
    n_shift = 0;
    n_update = 0;
    n_hold = 0;
    @(negedge clk);
    load = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    load = 1'b0;
    for (int t = 1; t <= T_DONE + 2; t++) begin
      if (!load_busy) fail($sformatf("busy low %0d cycles after load", t));
      if (t == abort_after) load_abort = 1'b1;
      if (load_done) begin
        ok    = load_ok;
        fault = load_fault;
        mem   = load_mem;
        @(negedge clk);
        load_abort = 1'b0;
        if (load_busy) fail("busy after done");
        return;
      end
      @(negedge clk);
    end
    fail("load did not end");
    load_abort = 1'b0;
  endtask

  // TESTS
  task automatic power_on();
    rst_ret_clk_n = 1'b0;
    rst_clk_n     = 1'b0;
    frz           = 1'b1;
    rb_sel        = 1'b0;
    rb_wr         = 1'b0;
    rb_rd         = 1'b0;
    rb_addr       = '0;
    rb_wdata      = '0;
    flow_busy     = 1'b0;
    flow_repaired = 1'b0;
    sol_wr        = 1'b0;
    sol_mem       = '0;
    sol_state_in  = '0;
    sol_word_in   = '0;
    load          = 1'b0;
    load_abort    = 1'b0;
    chain_q       = '0;
    latch_q       = '0;
    file_word     = '0;
    file_state    = '0;
    repeat (3) @(posedge clk);
    rst_ret_clk_n <= 1'b1;
    rst_clk_n     <= 1'b1;
    hold_checks   <= 1'b1;
    @(posedge clk);
    frz <= 1'b0;
    @(posedge clk);
  endtask

  task automatic warm_reset();
    @(negedge clk);
    frz = 1'b1;
    repeat (2) @(negedge clk);
    rst_clk_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_clk_n = 1'b1;
    @(negedge clk);
    frz = 1'b0;
  endtask

  task automatic test_reset_values();
    expect_reg(R_CTRL, 32'h1, "reset CTRL");
    expect_reg(R_STATUS, 32'h0, "reset STATUS");
    if (!en) fail("en_o low after reset");
    check_file("reset");
    expect_reg(12'h00C, 32'h0, "unused offset");
    expect_reg(12'h180, 32'h0, "offset past COLS15");
  endtask

  task automatic test_file_access();
    write_file_random();
    check_file("software writes");
    for (int i = 0; i < 8; i++) begin
      int m = $urandom % 16;
      logic [WORD_W-1:0] w = {$urandom, $urandom};
      logic [1:0] s = 2'($urandom);
      flow_write(m, s, w);
      if (m < NMEM) begin
        file_word[m*WORD_W+:WORD_W] = w;
        file_state[2*m+:2] = s;
      end
    end
    check_file("flow writes");
  endtask

  task automatic test_refused();
    logic [31:0] d;
    flow_busy = 1'b1;
    rb_write(R_ROWS0, 32'hFFFF_FFFF);
    rb_write(R_STATE, 32'hFFFF_FFFF);
    flow_busy = 1'b0;
    check_file("writes while the flow is busy");
    expect_reg(R_STATUS, ST_WR_REFUSED, "refused write");
    rb_write(R_STATUS, ST_WR_REFUSED);
    expect_reg(R_STATUS, 32'h0, "WR_REFUSED cleared");

    // same cycle as a flow write: the flow write wins
    @(negedge clk);
    sol_wr                    = 1'b1;
    sol_mem                   = 4'd1;
    sol_state_in              = 2'd2;
    sol_word_in               = {$urandom, $urandom};
    rb_sel                    = 1'b1;
    rb_wr                     = 1'b1;
    rb_addr                   = R_COLS0 + 12'd8;
    rb_wdata                  = 32'h0000_A5A5;
    file_word[WORD_W+:WORD_W] = sol_word_in;
    file_state[2+:2]          = 2'd2;
    @(negedge clk);
    sol_wr = 1'b0;
    rb_sel = 1'b0;
    rb_wr  = 1'b0;
    check_file("flow and software write together");
    rb_read(R_STATUS, d);
    if (d !== ST_WR_REFUSED) fail($sformatf("STATUS %h after a write lost to the flow", d));
    rb_write(R_STATUS, 32'hFFFF_FFFF);

    // freeze blocks both writers without a refusal
    frz = 1'b1;
    rb_write(R_ROWS0 + 12'd8, 32'h1234_5678);
    flow_write(0, 2'd3, '1);
    frz = 1'b0;
    check_file("writes in the freeze");
    expect_reg(R_STATUS, 32'h0, "STATUS after writes in the freeze");
  endtask

  task automatic test_load_clean();
    logic ok, fault;
    logic [3:0] mem;
    longint t0;
    write_file_random();
    stuck_at = -1;
    run_load(-1, ok, fault, mem, t0);
    if (!ok || fault) fail($sformatf("clean load: ok %b fault %b", ok, fault));
    if (first_shift_cycle - t0 != T_SHIFT)
      fail($sformatf("first shift after %0d cycles", first_shift_cycle - t0));
    if (update_cycle - t0 != T_UPDATE)
      fail($sformatf("update after %0d cycles", update_cycle - t0));
    if (done_cycle - t0 != T_DONE) fail($sformatf("done after %0d cycles", done_cycle - t0));
    if (hold_cycle - t0 != T_HOLD || n_hold != 3)
      fail($sformatf("hold from %0d cycles for %0d", hold_cycle - t0, n_hold));
    if (n_shift != 2 * N || n_update != 1)
      fail($sformatf("%0d shifts, %0d updates", n_shift, n_update));
    if (latch_q !== file_word) fail("repair latches differ from the file after a clean load");
    expect_reg(R_STATUS, 32'h0, "STATUS after a clean load");
  endtask

  task automatic test_load_stuck(input int link, input logic value);
    logic ok, fault;
    logic [3:0] mem;
    longint t0;
    int k;
    logic [N-1:0] kept = latch_q;
    logic [N-1:0] start = chain_q;
    write_file_random();
    stuck_at = link;
    stuck_val = value;
    start = chain_q;
    k = first_mismatch(start, file_word);
    run_load(-1, ok, fault, mem, t0);
    stuck_at = -1;
    if (k < 0) begin
      if (!ok || fault)
        fail($sformatf(
             "link %0d stuck at %b, no mismatch due: ok %b fault %b", link, value, ok, fault));
      return;
    end
    if (ok || !fault)
      fail($sformatf("link %0d stuck at %b: ok %b fault %b", link, value, ok, fault));
    if (mem != 4'(NMEM - 1 - k / WORD_W))
      fail($sformatf("link %0d: fault memory %0d, expected %0d", link, mem, NMEM - 1 - k / WORD_W));
    if (done_cycle - t0 != T_SHIFT + N + k + 2)
      fail($sformatf(
           "link %0d: done after %0d cycles, mismatch at shift %0d", link, done_cycle - t0, N + k));
    if (n_update != 0 || latch_q !== kept)
      fail($sformatf("link %0d: repair latches changed", link));
    expect_reg(R_STATUS, ST_CHAIN_FAULT, "STATUS after a chain fault");
    rb_write(R_STATUS, ST_CHAIN_FAULT);
    expect_reg(R_STATUS, 32'h0, "CHAIN_FAULT cleared");
  endtask

  // One echo bit inverted at shift k of the load. Only the second pass is
  // compared, so a flip in the first pass leaves the load clean.
  task automatic test_load_flip(input int k);
    logic ok, fault;
    logic [3:0] mem;
    longint t0;
    logic [N-1:0] kept = latch_q;
    write_file_random();
    flip_at = k;
    run_load(-1, ok, fault, mem, t0);
    flip_at = -1;
    if (k < N) begin
      if (!ok || fault || latch_q !== file_word)
        fail($sformatf("flip at shift %0d of the first pass: ok %b fault %b", k, ok, fault));
      return;
    end
    if (ok || !fault || n_update != 0 || latch_q !== kept)
      fail($sformatf("flip at shift %0d: ok %b fault %b", k, ok, fault));
    if (mem != 4'(NMEM - 1 - (k - N) / WORD_W))
      fail($sformatf("flip at shift %0d: fault memory %0d", k, mem));
    if (done_cycle - t0 != T_SHIFT + k + 2)
      fail($sformatf("flip at shift %0d: done after %0d cycles", k, done_cycle - t0));
    rb_write(R_STATUS, ST_CHAIN_FAULT);
  endtask

  task automatic test_load_cut();
    logic ok, fault;
    logic [3:0] mem;
    longint t0;
    logic [N-1:0] kept;
    logic [31:0] d;
    int at[6] = '{1, T_SHIFT + N, T_UPDATE - 1, T_UPDATE - 2, T_UPDATE - 3, T_UPDATE - 4};
    foreach (at[i]) begin
      int holds;
      write_file_random();
      kept = latch_q;
      run_load(at[i], ok, fault, mem, t0);
      if (ok || fault || n_update != 0 || latch_q !== kept)
        fail($sformatf("abort at %0d: load not cut", at[i]));
      if (done_cycle - t0 != at[i] + 1)
        fail($sformatf("abort at %0d: done after %0d cycles", at[i], done_cycle - t0));

      // the hold keeps the cycles of its window up to the abort
      holds = (at[i] < T_HOLD) ? 0 : (at[i] >= T_UPDATE - 1) ? 3 : at[i] - T_HOLD + 1;
      if (n_hold != holds)
        fail($sformatf("abort at %0d: hold for %0d cycles, expected %0d", at[i], n_hold, holds));
    end

    // a write while loading is refused
    write_file_random();
    fork
      run_load(-1, ok, fault, mem, t0);
      begin
        repeat (20) @(negedge clk);
        rb_read(R_STATUS, d);
        if (d !== ST_BUSY) fail($sformatf("STATUS %h during a load", d));
        rb_write(R_COLS0, 32'h0000_FFFF);
      end
    join
    if (!ok) fail("load with a refused write did not pass");
    check_file("write during a load");
    expect_reg(R_STATUS, ST_WR_REFUSED, "refused write during a load");
    rb_write(R_STATUS, ST_WR_REFUSED);

    // freeze and warm reset in the middle of a load
    kept = latch_q;
    write_file_random();
    n_update = 0;
    @(negedge clk);
    load = 1'b1;
    @(negedge clk);
    load = 1'b0;
    repeat (N) @(negedge clk);
    warm_reset();
    if (n_update != 0 || latch_q !== kept) fail("update in a load cut by a warm reset");
    if (load_busy) fail("busy after a warm reset");
    check_file("file through a warm reset");
    expect_reg(R_CTRL, 32'h1, "CTRL after a warm reset");
  endtask

  task automatic test_status_irq();
    rb_write(R_CTRL, 32'h2);
    if (en) fail("en_o high with CTRL.EN clear");
    @(negedge clk);
    flow_repaired = 1'b1;
    @(negedge clk);
    flow_repaired = 1'b0;
    @(negedge clk);
    if (!irq) fail("no interrupt on REPAIRED");
    expect_reg(R_STATUS, ST_REPAIRED, "REPAIRED");
    rb_write(R_CTRL, 32'h0);
    if (irq) fail("interrupt with IRQ_EN clear");
    rb_write(R_STATUS, ST_REPAIRED);
    expect_reg(R_STATUS, 32'h0, "REPAIRED cleared");
    rb_write(R_CTRL, 32'hFFFF_FFFF);
    expect_reg(R_CTRL, 32'h3, "CTRL fields");
  endtask

  task automatic test_power_on_clears();
    write_file_random();
    rst_ret_clk_n = 1'b0;
    rst_clk_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_ret_clk_n = 1'b1;
    rst_clk_n = 1'b1;
    file_word = '0;
    file_state = '0;
    check_file("power-on reset");
  endtask

  initial begin
    power_on();
    test_reset_values();
    test_file_access();
    test_refused();
    test_status_irq();
    for (int i = 0; i < 3; i++) test_load_clean();
    test_load_stuck(N - 1, 1'b0);
    test_load_stuck(0, 1'b1);
    for (int i = 0; i < 6; i++) test_load_stuck($urandom % N, 1'($urandom));
    test_load_flip(2 * N - 1);
    test_load_flip(N);
    test_load_flip(N + WORD_W);
    test_load_flip($urandom % N);
    test_load_flip(N + $urandom % N);
    test_load_clean();
    test_load_cut();
    test_load_clean();
    test_power_on_clears();
    if (errors == 0) $display("PASS tb_rep");
    else $display("FAIL tb_rep: %0d errors", errors);
    $finish;
  end

  initial begin
    $display("tb_rep: start");
    #20ms;
    $error("timeout");
    $finish;
  end

endmodule
