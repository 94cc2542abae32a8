// Unit testbench of the logic self-test engine with its pattern source and compactor.
`timescale 1ns / 1ps

module tb_lbist #(
    parameter integer BUILD = 0
);

  `include "mb_defs.vh"
  `include "mb_build.vh"

  localparam integer NDOM = MB_NDOM;
  localparam integer NCHAIN = MB_NCHAIN;
  localparam integer N = NDOM * NCHAIN;
  localparam integer MAXLEN = 256;
  localparam integer CUT_LEN = (BUILD == MB_BUILD_SMALL) ? 32 : 16;
  // two pairs x 4,096 patterns x (200 + 8) plus 16 load shifts of 200 per domain
  localparam integer BUDGET_CYCLES = (NDOM > 1 ? 2 : 1) * (4096 * 208 + 16 * 200);

  // REGISTER OFFSETS
  localparam logic [11:0] A_STATUS = 12'h000;
  localparam logic [11:0] A_SEG_MASK = 12'h004;
  localparam logic [11:0] A_RUN_CFG = 12'h008;
  localparam logic [11:0] A_TIMEOUT = 12'h00C;
  localparam logic [11:0] A_ISO_TIMEOUT = 12'h010;
  localparam logic [11:0] A_DOM_RST = 12'h014;
  localparam logic [11:0] A_CHAIN_LEN = 12'h020;
  localparam logic [11:0] A_SEG_DESC = 12'h030;
  localparam logic [11:0] A_LANE = 12'h040;
  localparam logic [11:0] A_RECORD = 12'h100;
  localparam logic [11:0] A_SEED = 12'h000;
  localparam logic [11:0] A_GOLDEN = 12'h080;
  localparam logic [11:0] A_XMASK = 12'h100;
  localparam logic [11:0] A_SIG = 12'h180;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_ret_clk_n = 1'b0;
  logic rst_clk_n;
  logic frz;
  logic [1:0] rst_sync_q;
  logic [1:0] frz_delay_q;

  always #5 clk = ~clk;

  // Warm reset controller as the chip builds it: freeze first, reset two cycles later.
  always_ff @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      rst_sync_q  <= 2'b00;
      frz_delay_q <= 2'b11;
    end else begin
      rst_sync_q  <= {rst_sync_q[0], rst_n};
      frz_delay_q <= {frz_delay_q[0], !rst_sync_q[1]};
    end
  end
  assign frz = !rst_sync_q[1] || frz_delay_q[0];
  logic rst_clk_q;
  always_ff @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) rst_clk_q <= 1'b0;
    else if (!rst_sync_q[1] && frz_delay_q[1]) rst_clk_q <= 1'b0;
    else if (rst_sync_q[1]) rst_clk_q <= 1'b1;
  end
  assign rst_clk_n = rst_clk_q && rst_ret_clk_n;

  // DUT SIGNALS
  logic [1:0] rb_sel = 2'b00;
  logic [11:0] rb_addr = 12'd0;
  logic [31:0] rb_wdata = 32'd0;
  logic rb_wr = 1'b0;
  logic rb_rd = 1'b0;
  logic [31:0] lb_rb_rdata;
  logic lb_rb_err;
  logic [31:0] pm_rb_rdata;
  logic pm_rb_err;
  logic start = 1'b0;
  logic [7:0] mode = 8'd0;
  logic abort = 1'b0;
  logic busy;
  logic done;
  logic [22:0] result;
  logic [1:0] slice_dom = 2'd0;
  logic [1:0] slice_seg = 2'd0;
  logic [10*NDOM-1:0] lane_state;
  logic [2:0] flt_evt;
  logic [2:0] flt_cause;
  logic [23:0] flt_code;
  logic [23:0] flt_item;
  logic [N-1:0] scan_in;
  logic [N-1:0] scan_out;
  logic [NDOM-1:0] scan_en;
  logic [2*NDOM-1:0] cg_en;
  logic [NDOM-1:0] test_mode;
  logic [NDOM-1:0] iso_req;
  logic [NDOM-1:0] iso_ack;
  logic [NDOM-1:0] clamp;
  logic [NDOM-1:0] dom_rst_n;

  mb_lbist #(
      .NDOM  (NDOM),
      .NCHAIN(NCHAIN)
  ) dut (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .rst_ret_clk_n(rst_ret_clk_n),
      .frz          (frz),
      .rb_sel_i     (rb_sel),
      .rb_addr_i    (rb_addr),
      .rb_wdata_i   (rb_wdata),
      .rb_wr_i      (rb_wr),
      .rb_rd_i      (rb_rd),
      .lb_rb_rdata_o(lb_rb_rdata),
      .lb_rb_err_o  (lb_rb_err),
      .pm_rb_rdata_o(pm_rb_rdata),
      .pm_rb_err_o  (pm_rb_err),
      .start_i      (start),
      .mode_i       (mode),
      .abort_i      (abort),
      .busy_o       (busy),
      .done_o       (done),
      .result_o     (result),
      .slice_dom_i  (slice_dom),
      .slice_seg_i  (slice_seg),
      .lane_state_o (lane_state),
      .flt_evt_o    (flt_evt),
      .flt_cause_o  (flt_cause),
      .flt_code_o   (flt_code),
      .flt_item_o   (flt_item),
      .scan_in_o    (scan_in),
      .scan_out_i   (scan_out),
      .scan_en_o    (scan_en),
      .cg_en_o      (cg_en),
      .test_mode_o  (test_mode),
      .iso_req_o    (iso_req),
      .iso_ack_i    (iso_ack),
      .clamp_o      (clamp),
      .dom_rst_n_o  (dom_rst_n)
  );

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $error("%0t %s", $time, msg);
  endtask

  // CIRCUIT UNDER TEST
  // Scan chains of programmable length with a small capture function of their own bits.
  int chain_len[NDOM];
  bit chain_q[NDOM][NCHAIN][MAXLEN];
  bit model_chain[NDOM][NCHAIN][MAXLEN];

  function automatic bit capture_bit(input int d, input int c, input int k, input bit from_model);
    int len;
    bit own, next, side;
    len = chain_len[d];
    if (from_model) begin
      own  = model_chain[d][c][k];
      next = model_chain[d][c][(k+1)%len];
      side = model_chain[d][(c+1)%NCHAIN][k];
    end else begin
      own  = chain_q[d][c][k];
      next = chain_q[d][c][(k+1)%len];
      side = chain_q[d][(c+1)%NCHAIN][k];
    end
    return own ^ (side & ~next) ^ (k == 0);
  endfunction

  bit budget_mode;
  bit trace_mode;
  initial begin
    budget_mode = $test$plusargs("budget");
    trace_mode  = $test$plusargs("trace");
  end

  always_ff @(posedge clk) begin
    bit nxt[NCHAIN][MAXLEN];
    for (int d = 0; d < NDOM; d++) begin
      if (test_mode[d] && !budget_mode) begin
        for (int c = 0; c < NCHAIN; c++) begin
          for (int k = 0; k < chain_len[d]; k++) begin
            nxt[c][k] = chain_q[d][c][k];
            if (cg_en[2*d+(c>=NCHAIN/2)]) begin
              if (scan_en[d]) nxt[c][k] = (k == 0) ? scan_in[d*NCHAIN+c] : chain_q[d][c][k-1];
              else nxt[c][k] = capture_bit(d, c, k, 1'b0);
            end
          end
        end
        for (int c = 0; c < NCHAIN; c++)
        for (int k = 0; k < chain_len[d]; k++) chain_q[d][c][k] <= nxt[c][k];
      end
    end
  end

  logic [N-1:0] cut_scan_out;
  string case_file;
  bit case_mode;
  initial case_mode = $value$plusargs("case=%s", case_file);

  always_comb begin
    for (int d = 0; d < NDOM; d++)
    for (int c = 0; c < NCHAIN; c++)
    scan_out[d*NCHAIN+c] = case_mode ? cut_scan_out[d*NCHAIN+c] : chain_q[d][c][chain_len[d]-1];
  end

  // Reference circuit, the one the golden model simulates, in every domain.
  bit inject_go;
  genvar gd;
  generate
    for (gd = 0; gd < NDOM; gd++) begin : g_cut
      mb_cut_domain #(
          .NCHAIN   (NCHAIN),
          .CHAIN_LEN(CUT_LEN)
      ) u_cut (
          .clk      (clk),
          .rst_n    (dom_rst_n[gd]),
          .test_mode(test_mode[gd]),
          .cg_en    (cg_en[2*gd+:2]),
          .scan_en  (scan_en[gd]),
          .scan_in  (scan_in[gd*NCHAIN+:NCHAIN]),
          .scan_out (cut_scan_out[gd*NCHAIN+:NCHAIN])
      );

      initial begin
        wait (inject_go);
        u_cut.inject_stuck(0, 3, 1'b1);
      end
    end
  endgenerate

  // ISOLATION RESPONDER
  // A request once seen is acknowledged after the delay, even if it was withdrawn meanwhile.
  int ack_delay[NDOM];
  int ack_hold[NDOM];  // extra cycles the acknowledge stays high after the request falls
  bit ack_never[NDOM];
  int ack_count[NDOM];
  bit ack_pending[NDOM];
  logic [NDOM-1:0] iso_req_seen;

  always_ff @(posedge clk) begin
    iso_req_seen <= iso_req;
    for (int d = 0; d < NDOM; d++) begin
      if (iso_req[d] && !iso_req_seen[d] && !ack_never[d]) ack_pending[d] <= 1'b1;
      if (!iso_ack[d] && (ack_pending[d] || (iso_req[d] && !ack_never[d]))) begin
        if (ack_count[d] >= ack_delay[d]) begin
          iso_ack[d] <= 1'b1;
          ack_pending[d] <= 1'b0;
          ack_count[d] <= 0;
        end else begin
          ack_count[d] <= ack_count[d] + 1;
        end
      end else if (iso_ack[d] && !iso_req[d]) begin
        if (ack_count[d] >= ack_delay[d] + ack_hold[d]) begin
          iso_ack[d]   <= 1'b0;
          ack_count[d] <= 0;
        end else begin
          ack_count[d] <= ack_count[d] + 1;
        end
      end else begin
        ack_count[d] <= 0;
      end
    end
  end

  // REGISTER BUS
  task automatic rb_write(input int window, input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    rb_sel = (window == 7) ? 2'b10 : 2'b01;
    rb_addr = addr;
    rb_wdata = data;
    rb_wr = 1'b1;
    @(negedge clk);
    rb_sel = 2'b00;
    rb_wr  = 1'b0;
  endtask

  task automatic rb_read(input int window, input logic [11:0] addr, output logic [31:0] data,
                         output logic err);
    @(negedge clk);
    rb_sel  = (window == 7) ? 2'b10 : 2'b01;
    rb_addr = addr;
    rb_rd   = 1'b1;
    @(negedge clk);
    rb_sel = 2'b00;
    rb_rd = 1'b0;
    data = (window == 7) ? pm_rb_rdata : lb_rb_rdata;
    err = (window == 7) ? pm_rb_err : lb_rb_err;
  endtask

  task automatic expect_read(input int window, input logic [11:0] addr, input logic [31:0] value,
                             input logic err_value, input string what);
    logic [31:0] data;
    logic err;
    rb_read(window, addr, data, err);
    if (data !== value || err !== err_value)
      fail($sformatf("%s: read %h err %b, expected %h err %b", what, data, err, value, err_value));
  endtask

  // MODEL OF THE PATTERN SOURCE AND COMPACTOR
  logic [31:0] rec_mem[64];
  logic [15:0] seg_desc[4];
  logic [31:0] seed_mem[16];
  logic [63:0] xmask_mem[16];
  logic [63:0] golden_mem[16];
  logic [31:0] model_prpg[NDOM];
  logic [63:0] model_misr[NDOM];

  function automatic bit phase_bit(input logic [31:0] p, input int c);
    int a, b;
    a = c % 32;
    b = c / 32;
    return p[a] ^ p[(5*a+2+3*b)%32] ^ p[(13*a+6+11*b)%32];
  endfunction

  task automatic model_shift(input int d, input bit compact, input bit low_power,
                             input logic [63:0] mask);
    int len;
    logic [63:0] word;
    len = chain_len[d];
    for (int pass = 0; pass < (low_power ? 2 : 1); pass++) begin
      for (int j = 0; j < len; j++) begin
        word = 64'd0;
        for (int c = 0; c < NCHAIN; c++) begin
          if (!low_power || ((c >= NCHAIN / 2) == pass)) begin
            word[c] = model_chain[d][c][len-1] & ~mask[c];
            for (int k = len - 1; k > 0; k--) model_chain[d][c][k] = model_chain[d][c][k-1];
            model_chain[d][c][0] = phase_bit(model_prpg[d], c);
          end
        end
        if (compact)
          model_misr[d] = {model_misr[d][62:0],
                           model_misr[d][63] ^ model_misr[d][62] ^ model_misr[d][60] ^
                           model_misr[d][59]} ^ word;
        model_prpg[d] = {
          model_prpg[d][30:0],
          model_prpg[d][31] ^ model_prpg[d][21] ^ model_prpg[d][1] ^ model_prpg[d][0]
        };
      end
    end
  endtask

  task automatic model_capture(input int d);
    bit nxt[NCHAIN][MAXLEN];
    for (int c = 0; c < NCHAIN; c++)
      for (int k = 0; k < chain_len[d]; k++) nxt[c][k] = capture_bit(d, c, k, 1'b1);
    for (int c = 0; c < NCHAIN; c++)
      for (int k = 0; k < chain_len[d]; k++) model_chain[d][c][k] = nxt[c][k];
  endtask

  task automatic model_interval(input int d, input int record);
    logic [31:0] rec;
    logic [63:0] mask;
    rec  = rec_mem[record];
    mask = xmask_mem[4*d+rec[23:22]];
    model_shift(d, 1'b0, rec[25], mask);
    for (int p = 0; p < rec[15:0]; p++) begin
      model_capture(d);
      if (rec[24]) model_capture(d);
      model_shift(d, 1'b1, rec[25], mask);
    end
  endtask

  task automatic model_segment_start(input int d, input int seg);
    model_prpg[d] = seed_mem[4*seg+d];
    model_misr[d] = 64'd0;
  endtask

  // Golden of every {segment, domain} for a whole segment.
  task automatic model_goldens();
    for (int s = 0; s < 4; s++) begin
      for (int d = 0; d < NDOM; d++) begin
        model_segment_start(d, s);
        for (int r = 0; r < seg_desc[s][14:8]; r++) model_interval(d, seg_desc[s][5:0] + r);
        golden_mem[4*s+d] = model_misr[d];
      end
    end
  endtask

  // MODEL CASES
  logic [63:0] interval_mem[1024];

  task automatic load_case();
    int fd, n, index;
    string kind;
    string line;
    logic [63:0] value;
    fd = $fopen(case_file, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", case_file));
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#") continue;
      n = $sscanf(line, "%s %d %h", kind, index, value);
      if (n != 3) continue;
      case (kind)
        "nchain": if (value != NCHAIN) fail("case is for another chain count");
        "chain_len": if (value != CUT_LEN) fail("case is for another chain length");
        "record": rec_mem[index] = value[31:0];
        "segment": seg_desc[index] = value[15:0];
        "seed": seed_mem[index] = value[31:0];
        "xmask": xmask_mem[index] = value;
        "golden": golden_mem[index] = value;
        "interval": interval_mem[index] = value;
        default: fail({"unknown case line ", kind});
      endcase
    end
    $fclose(fd);
  endtask

  // Every domain over all four segments against the model, then one diagnostic run.
  task automatic run_case();
    int k;
    load_case();
    for (int d = 0; d < NDOM; d++) chain_len[d] = CUT_LEN;
    if ($test$plusargs("inject_prod_lo3_sa1")) begin
      inject_go = 1'b1;
      #1;
    end
    write_tables();
    rb_write(6, A_SEG_MASK, 32'hFC3);
    for (int pair = 0; pair < (NDOM + 1) / 2; pair++) begin
      rb_write(6, A_RUN_CFG, (NDOM > 1) ? (32'h3 << (2 * pair)) : 32'h1);
      if ($test$plusargs("table_reads")) begin
        // Software reads the tables while the engine fetches from them.
        start_run(MB_OWN_SW, 6'd0);
        reads_stop = 1'b0;
        fork
          begin
            wait_done(200000);
            reads_stop = 1'b1;
          end
          read_tables_until_done();
        join
        expect_result(MB_ST_PASS, MB_CODE_NONE, 8'd0, "model case with table reads");
      end else begin
        run_expect(MB_OWN_SW, 6'd0, MB_ST_PASS, MB_CODE_NONE, 8'd0, "model case");
      end
      for (int d = 2 * pair; d < 2 * pair + 2 && d < NDOM; d++) begin
        read_signature(d, sig, sig_err);
        if (sig_err || sig !== golden_mem[12+d]) fail($sformatf("domain %0d signature %h", d, sig));
      end
    end

    k = 0;
    for (int seg = 0; seg < 4; seg++) begin
      for (int i = 0; i < seg_desc[seg][14:8] && k < 16; i++) begin
        rb_write(7, A_GOLDEN + 8 * k, interval_mem[64*(4*seg)+i][31:0]);
        rb_write(7, A_GOLDEN + 8 * k + 4, interval_mem[64*(4*seg)+i][63:32]);
        k++;
      end
    end
    rb_write(6, A_RUN_CFG, 32'h1 | (k << 4));
    run_expect(MB_OWN_SW, 6'b000100, MB_ST_PASS, MB_CODE_NONE, 8'd0, "model case diagnostic");
  endtask

  bit reads_stop;

  task automatic read_tables_until_done();
    logic [31:0] data;
    logic err;
    int e;
    e = 0;
    while (!reads_stop) begin
      rb_read(7, A_SEED + 4 * e, data, err);
      if (err || data !== seed_mem[e]) fail($sformatf("seed %0d read %h during a run", e, data));
      rb_read(7, A_GOLDEN + 8 * e, data, err);
      if (err || data !== golden_mem[e][31:0]) fail($sformatf("golden %0d read %h during a run", e, data));
      e = (e + 1) % 16;
    end
  endtask

  // PROGRAMMING
  function automatic logic [31:0] make_record(input int patterns, input int pre, input int post,
                                              input bit loc, input bit low_power, input int xsel);
    return patterns | (pre << 16) | (post << 19) | (xsel << 22) | (loc << 24) | (low_power << 25);
  endfunction

  task automatic write_tables();
    for (int r = 0; r < 64; r++) rb_write(6, A_RECORD + 4 * r, rec_mem[r]);
    for (int s = 0; s < 4; s++) rb_write(6, A_SEG_DESC + 4 * s, {16'd0, seg_desc[s]});
    for (int d = 0; d < NDOM; d++) rb_write(6, A_CHAIN_LEN + 4 * d, chain_len[d] - 1);
    for (int e = 0; e < 16; e++) begin
      rb_write(7, A_SEED + 4 * e, seed_mem[e]);
      rb_write(7, A_GOLDEN + 8 * e, golden_mem[e][31:0]);
      rb_write(7, A_GOLDEN + 8 * e + 4, golden_mem[e][63:32]);
      rb_write(7, A_XMASK + 8 * e, xmask_mem[e][31:0]);
      rb_write(7, A_XMASK + 8 * e + 4, xmask_mem[e][63:32]);
    end
  endtask

  // Small program: four segments of two records, plain in 0 and 1, mixed in 2 and 3.
  task automatic setup_program(input int pre, input int post);
    for (int r = 0; r < 64; r++) rec_mem[r] = make_record(2, pre, post, 0, 0, 0);
    rec_mem[2] = make_record(3, pre, post, 1, 0, 0);
    rec_mem[3] = make_record(2, pre, post, 1, 0, 0);
    rec_mem[4] = make_record(2, pre, post, 0, 1, 1);
    rec_mem[5] = make_record(3, pre, post, 1, 1, 2);
    rec_mem[6] = make_record(2, pre, post, 0, 0, 3);
    rec_mem[7] = make_record(2, pre, post, 1, 1, 0);
    for (int s = 0; s < 4; s++) seg_desc[s] = {1'b0, 7'd2, 2'b00, 6'(2 * s)};
    for (int e = 0; e < 16; e++) begin
      seed_mem[e]  = 32'h1234_5678 ^ (32'h9E37_79B9 * (e + 1));
      xmask_mem[e] = (e % 4 == 0) ? 64'd0 : {$urandom(), $urandom()};
      if (NCHAIN < 64) xmask_mem[e][63:NCHAIN] = '0;
    end
    for (int d = 0; d < NDOM; d++) chain_len[d] = 9 + 3 * d;
    model_goldens();
    write_tables();
  endtask

  // ENGINE HANDSHAKE
  logic [22:0] last_result;
  int done_cycle;
  int abort_cycle;
  int cycle = 0;
  always_ff @(posedge clk) cycle <= cycle + 1;

  task automatic start_run(input logic [1:0] owner, input logic [5:0] bits);
    @(negedge clk);
    if (busy) fail("start while busy");
    start = 1'b1;
    mode  = {bits, owner};
    @(negedge clk);
    start = 1'b0;
    mode  = 8'd0;
  endtask

  task automatic wait_done(input int limit);
    int n;
    n = 0;
    while (!done && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (!done) fail("run did not finish");
    last_result = result;
    done_cycle  = cycle;
    @(negedge clk);
  endtask

  // abort_run(): abort the running engine and wait for its done
  task automatic abort_run();
    abort = 1'b1;
    abort_cycle = cycle;
    wait_done(200);
    abort = 1'b0;
  endtask

  task automatic expect_result(input logic [2:0] status, input logic [7:0] code,
                               input logic [7:0] item, input string what);
    if (last_result !== {status, MB_UNIT_LBIST, code, item})
      fail($sformatf(
           "%s: result %h, expected status %0d code %h item %h",
           what,
           last_result,
           status,
           code,
           item
           ));
  endtask

  task automatic run_expect(input logic [1:0] owner, input logic [5:0] bits,
                            input logic [2:0] status, input logic [7:0] code,
                            input logic [7:0] item, input string what);
    start_run(owner, bits);
    wait_done(200000);
    expect_result(status, code, item, what);
  endtask

  // TIMELINE MONITOR
  // Each scan-enable low window must be SE switch, pre idle, capture, post idle, in that order.
  int tl_pre = 2, tl_post = 2;
  int low_len[NDOM], cap_at[NDOM], cap_len[NDOM];
  bit tl_enable = 1'b1;
  int windows_checked = 0;

  // The monitor starts when the reset has reached the design: before that its
  // outputs may hold any value (the coverage runs start from a random state).
  always_ff @(posedge clk) begin
    for (int d = 0; d < NDOM; d++) begin
      if (rst_clk_n !== 1'b1) begin
        low_len[d] <= 0;
        cap_len[d] <= 0;
        cap_at[d]  <= 0;
      end else if (test_mode[d] && tl_enable) begin
        if (!scan_en[d]) begin
          low_len[d] <= low_len[d] + 1;
          if (cg_en[2*d+:2] == 2'b11) begin
            if (cap_len[d] == 0) cap_at[d] <= low_len[d];
            cap_len[d] <= cap_len[d] + 1;
          end else if (cg_en[2*d+:2] != 2'b00) begin
            fail($sformatf("domain %0d half clock during capture window", d));
          end
        end else begin
          // the first scan-enable high cycle after a capture window only settles
          if (low_len[d] > 0 && cap_len[d] > 0) begin
            if (cap_at[d] != 1 + tl_pre || (cap_len[d] != 1 && cap_len[d] != 2) ||
                low_len[d] != 1 + tl_pre + cap_len[d] + tl_post)
              fail($sformatf(
                   "domain %0d window: length %0d capture at %0d for %0d",
                   d,
                   low_len[d],
                   cap_at[d],
                   cap_len[d]
                   ));
            if (cg_en[2*d+:2] != 2'b00)
              fail($sformatf("domain %0d shifts in the scan-enable settling cycle", d));
            windows_checked <= windows_checked + 1;
          end
          low_len[d] <= 0;
          cap_len[d] <= 0;
        end
      end else begin
        low_len[d] <= 0;
        cap_len[d] <= 0;
      end
    end
  end

  // CONFIGURATION FAULTS AND REQUESTS
  logic [7:0] cfg_evt_code;
  logic [7:0] cfg_evt_item;
  int req_rises;
  always @(posedge clk) begin
    if (flt_evt[1]) begin
      cfg_evt_code <= flt_code[15:8];
      cfg_evt_item <= flt_item[15:8];
    end
    if ((iso_req & ~req_prev) != '0) req_rises <= req_rises + 1;
  end

  // seed_check(owner, bits, item, what): a run refused for a zero seed before any request
  task automatic seed_check(input logic [1:0] owner, input logic [5:0] bits, input int item,
                            input string what);
    int rises;
    rises = req_rises;
    cfg_evt_code = 8'd0;
    run_expect(owner, bits, MB_ST_FAIL, MB_CODE_LB_CFG_SEED, 8'(item), what);
    if (req_rises != rises) fail({what, ": isolation requested"});
    if (cfg_evt_code !== MB_CODE_LB_CFG_SEED || cfg_evt_item !== 8'(item))
      fail($sformatf("%s: fault event code %h item %h", what, cfg_evt_code, cfg_evt_item));
  endtask

  task automatic write_seed(input int e, input logic [31:0] value);
    rb_write(7, A_SEED + 4 * e, value);
  endtask

  // EXIT MONITOR
  int rst_low[NDOM];
  int last_rst_len[NDOM];
  int rst_pulses[NDOM];
  int req_with_ack[NDOM];  // requests raised while the acknowledge was high
  logic [NDOM-1:0] req_prev;
  always_ff @(posedge clk) begin
    req_prev <= iso_req;
    for (int d = 0; d < NDOM; d++) begin
      if (!dom_rst_n[d]) rst_low[d] <= rst_low[d] + 1;
      else if (rst_low[d] != 0) begin
        last_rst_len[d] <= rst_low[d];
        rst_pulses[d] <= rst_pulses[d] + 1;
        rst_low[d] <= 0;
      end
      if (iso_req[d] && !req_prev[d] && iso_ack[d]) req_with_ack[d] <= req_with_ack[d] + 1;
    end
  end

  // PORT TRACE
  logic [7:0] trace_q;
  always_ff @(posedge clk) begin
    trace_q <= {
      iso_req[0], iso_ack[0], clamp[0], test_mode[0], dom_rst_n[0], scan_en[0], cg_en[1:0]
    };
    if (trace_mode && trace_q != {
            iso_req[0], iso_ack[0], clamp[0], test_mode[0], dom_rst_n[0], scan_en[0], cg_en[1:0]
        })
      $display(
          "trace %0d req %b ack %b clamp %b tm %b rst_n %b se %b cg %b start %b done %b abort %b",
          cycle,
          iso_req[0],
          iso_ack[0],
          clamp[0],
          test_mode[0],
          dom_rst_n[0],
          scan_en[0],
          cg_en[1:0],
          start,
          done,
          abort
      );
  end

  task automatic clear_rst_len();
    for (int d = 0; d < NDOM; d++) begin
      last_rst_len[d] = 0;
      rst_pulses[d]   = 0;
    end
  endtask

  task automatic power_on();
    rst_ret_clk_n = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_ret_clk_n = 1'b1;
    rst_n = 1'b1;
    repeat (6) @(posedge clk);
  endtask

  task automatic read_signature(input int d, output logic [63:0] sig, output logic err);
    logic [31:0] lo, hi;
    logic e0, e1;
    rb_read(7, A_SIG + 8 * d, lo, e0);
    rb_read(7, A_SIG + 8 * d + 4, hi, e1);
    sig = {hi, lo};
    err = e0 | e1;
  endtask

  // TESTS
  logic [63:0] sig;
  logic sig_err;
  logic [31:0] data;
  logic err;
  int pairs;
  int last_dom;

  initial begin
    for (int d = 0; d < NDOM; d++) begin
      ack_delay[d] = 3 + d;
      ack_hold[d] = 0;
      ack_never[d] = 1'b0;
      ack_count[d] = 0;
      ack_pending[d] = 1'b0;
      iso_ack[d] = 1'b0;
      chain_len[d] = 9 + 3 * d;
      for (int c = 0; c < NCHAIN; c++) for (int k = 0; k < MAXLEN; k++) chain_q[d][c][k] = 1'b0;
    end
    power_on();

    // power-on test with the reset contents, cycles counted for the budget
    if (budget_mode) begin
      int first;
      // open chains compact to zero, so zero goldens pass
      for (int e = 0; e < 16; e++) begin
        rb_write(7, A_GOLDEN + 8 * e, 32'd0);
        rb_write(7, A_GOLDEN + 8 * e + 4, 32'd0);
      end
      first = cycle;
      start_run(MB_OWN_POST, 6'd0);
      wait_done(2_500_000);
      expect_result(MB_ST_PASS, MB_CODE_NONE, 8'd0, "POST budget");
      $display("tb_lbist: POST with reset contents took %0d cycles", done_cycle - first);
      if (done_cycle - first > BUDGET_CYCLES) fail("POST over its budget");
      if (errors == 0) $display("tb_lbist: PASS");
      $finish;
    end

    if (case_mode) begin
      tl_enable = 1'b0;
      run_case();
      if (errors == 0) $display("tb_lbist: PASS (%s)", case_file);
      else $error("tb_lbist: %0d errors", errors);
      $finish;
    end

    // reset values
    expect_read(6, A_SEG_MASK, 32'h3C3, 1'b0, "SEG_MASK reset");
    expect_read(6, A_RUN_CFG, 32'h1, 1'b0, "RUN_CFG reset");
    expect_read(6, A_TIMEOUT, 32'h001C_0000, 1'b0, "TIMEOUT reset");
    expect_read(6, A_CHAIN_LEN, 32'd199, 1'b0, "CHAIN_LEN reset");
    expect_read(6, A_SEG_DESC + 4, 32'h0808, 1'b0, "SEG_DESC reset");
    expect_read(6, A_RECORD + 8 * 4 + 0, 32'h0112_0100, 1'b0, "RECORD 8 reset");
    read_signature(0, sig, sig_err);
    if (sig !== 64'd0 || !sig_err) fail("signature readable before done");

    // POST run over both pairs against model goldens
    setup_program(2, 2);
    tl_pre  = 2;
    tl_post = 2;
    clear_rst_len();
    run_expect(MB_OWN_POST, 6'd0, MB_ST_PASS, MB_CODE_NONE, 8'd0, "POST restart");
    if (windows_checked == 0) fail("no capture window seen");
    for (int d = 0; d < NDOM; d++) begin
      if (last_rst_len[d] != 16) fail($sformatf("domain %0d reset %0d cycles", d, last_rst_len[d]));
      if (iso_req[d] || clamp[d] || test_mode[d]) fail("isolation left after POST");
    end
    read_signature(0, sig, sig_err);
    if (sig_err || sig !== golden_mem[4*1+0]) fail($sformatf("signature %h after POST", sig));
    expect_read(6, A_STATUS, {8'd0, 8'd0, 8'd0, 8'h01}, 1'b0, "STATUS after POST");
    rb_write(6, A_STATUS, 32'h1);
    read_signature(0, sig, sig_err);
    if (sig !== 64'd0 || !sig_err) fail("signature readable after DONE cleared");

    // software restart with other idle counts and a wrong golden in segment 1 of domain 1
    if (NDOM > 1) begin
      setup_program(0, 7);
      tl_pre  = 0;
      tl_post = 7;
      rb_write(7, A_GOLDEN + 8 * 5, golden_mem[5][31:0] ^ 32'h10);
      rb_write(6, A_RUN_CFG, 32'h3);
      run_expect(MB_OWN_SW, 6'd0, MB_ST_FAIL, MB_CODE_LB_MISR, 8'd1, "wrong golden");
      expect_read(6, A_STATUS, {8'd0, 8'd1, MB_CODE_LB_MISR, 8'b0101_0011}, 1'b0,
                  "STATUS after mismatch");
      rb_write(6, A_STATUS, 32'hF7);
      expect_read(6, A_STATUS, {8'd0, 8'd1, MB_CODE_LB_MISR, 8'h00}, 1'b0, "STATUS cleared");
    end

    // service segments with low-power records on one domain
    setup_program(3, 1);
    tl_pre  = 3;
    tl_post = 1;
    rb_write(6, A_RUN_CFG, 32'h1 | (2 << 12));
    rb_write(6, A_SEG_MASK, 32'hCC3);
    run_expect(MB_OWN_SW, 6'b000010, MB_ST_PASS, MB_CODE_NONE, 8'd0, "preload segment 2");
    read_signature(0, sig, sig_err);
    if (sig !== golden_mem[12]) fail("signature after low-power segments");

    // abort in mid-shift, then continue to the end
    rb_write(6, A_SEG_MASK, 32'h3C3);
    rb_write(6, A_DOM_RST, 32'd31);
    start_run(MB_OWN_SW, 6'd0);
    repeat (150) @(negedge clk);
    abort_run();
    $display("tb_lbist: abort to done %0d cycles with a 32-cycle domain reset",
             done_cycle - abort_cycle);
    if (done_cycle - abort_cycle > 64)
      fail($sformatf("abort took %0d cycles", done_cycle - abort_cycle));
    expect_result(MB_ST_ABORTED, MB_CODE_NONE, 8'd0, "abort");
    if (last_rst_len[0] != 32) fail($sformatf("domain reset %0d cycles", last_rst_len[0]));
    run_expect(MB_OWN_SW, 6'b000001, MB_ST_PASS, MB_CODE_NONE, 8'd0, "continue after abort");
    read_signature(0, sig, sig_err);
    if (sig !== golden_mem[4]) fail("signature after continue");

    // shortest domain reset
    rb_write(6, A_DOM_RST, 32'd0);
    start_run(MB_OWN_SW, 6'd0);
    repeat (80) @(negedge clk);
    abort_run();
    if (last_rst_len[0] != 1) fail($sformatf("domain reset %0d cycles", last_rst_len[0]));

    // configuration errors
    rb_write(6, A_RUN_CFG, 32'h0);
    run_expect(MB_OWN_SW, 6'd0, MB_ST_FAIL, MB_CODE_LB_CFG_DOM, 8'd0, "empty domain set");
    if (NDOM > 2) begin
      rb_write(6, A_RUN_CFG, 32'h7);
      run_expect(MB_OWN_SW, 6'd0, MB_ST_FAIL, MB_CODE_LB_CFG_DOM, 8'd0, "three domains");
      rb_write(6, A_RUN_CFG, 32'h3 | (4 << 4));
      run_expect(MB_OWN_SW, 6'b000100, MB_ST_FAIL, MB_CODE_LB_CFG_DIAG, 8'd0, "diag on a pair");
    end
    rb_write(6, A_RUN_CFG, 32'h1 | (17 << 4));
    run_expect(MB_OWN_SW, 6'b000100, MB_ST_FAIL, MB_CODE_LB_CFG_DIAG, 8'd0, "17 diag intervals");
    run_expect(MB_OWN_SW, 6'b000011, MB_ST_FAIL, MB_CODE_LB_CFG, 8'd0, "run mode 3");
    run_expect(MB_OWN_POST, 6'd0, MB_ST_PASS, MB_CODE_NONE, 8'd0, "POST again");
    rb_write(6, A_RUN_CFG, 32'h1);
    run_expect(MB_OWN_SW, 6'b000001, MB_ST_FAIL, MB_CODE_LB_CFG_OWNER, 8'd0, "continue after POST");

    // zero seeds: only the segments a run will load count, for every domain of the run
    last_dom = NDOM - 1;
    rb_write(6, A_RUN_CFG, 32'h1 << last_dom);
    write_seed(4 + last_dom, 32'd0);
    seed_check(MB_OWN_SW, 6'd0, last_dom, "zero seed, restart");
    seed_check(MB_OWN_POST, 6'd0, last_dom, "zero seed, POST");
    run_expect(MB_OWN_SW, 6'b010000, MB_ST_PASS, MB_CODE_NONE, 8'd0, "zero seed, self-check");
    run_expect(MB_OWN_SW, 6'b000011, MB_ST_FAIL, MB_CODE_LB_CFG, 8'd0, "zero seed, run mode 3");
    rb_write(6, A_SEG_MASK, 32'h1C3);
    run_expect(MB_OWN_SW, 6'd0, MB_ST_PASS, MB_CODE_NONE, 8'd0, "zero seed outside the mask");

    // a continue inside segment 1 restores from the shadow and loads no seed
    rb_write(6, A_SEG_MASK, 32'h3C3);
    write_seed(4 + last_dom, seed_mem[4+last_dom]);
    rb_write(6, A_RUN_CFG, (32'h1 << last_dom) | (3 << 4));
    run_expect(MB_OWN_SW, 6'd0, MB_ST_PASS, MB_CODE_NONE, 8'd0, "three intervals");
    write_seed(4 + last_dom, 32'd0);
    rb_write(6, A_RUN_CFG, 32'h1 << last_dom);
    run_expect(MB_OWN_SW, 6'b000001, MB_ST_PASS, MB_CODE_NONE, 8'd0, "zero seed, continue inside");
    read_signature(last_dom, sig, sig_err);
    if (sig_err || sig !== golden_mem[4+last_dom])
      fail($sformatf("signature %h after continue", sig));
    write_seed(last_dom, 32'd0);
    seed_check(MB_OWN_SW, 6'b000001, last_dom, "zero seed, continue at a segment start");

    // preload loads its own segment and those of the mask above it
    rb_write(6, A_RUN_CFG, (32'h1 << last_dom) | (2 << 12));
    run_expect(MB_OWN_SW, 6'b000010, MB_ST_PASS, MB_CODE_NONE, 8'd0,
               "zero seeds below the preload");
    write_seed(8 + last_dom, 32'd0);
    seed_check(MB_OWN_SW, 6'b000010, last_dom, "zero seed, preload");

    // a pair names its lower failing domain, a slice its own
    if (NDOM > 1) begin
      write_seed(5, 32'd0);
      rb_write(6, A_RUN_CFG, 32'h2 | (32'h1 << last_dom));
      seed_check(MB_OWN_SW, 6'd0, 1, "zero seeds, pair");
    end
    slice_dom = 2'(last_dom);
    slice_seg = 2'd2;
    seed_check(MB_OWN_SLICE, 6'b000001, last_dom, "zero seed, slice");
    for (int e = 0; e < 16; e++) write_seed(e, seed_mem[e]);
    run_expect(MB_OWN_SLICE, 6'b000001, MB_ST_PASS, MB_CODE_NONE, 8'd0, "slice with its seed back");
    rb_write(6, A_RUN_CFG, 32'h1);

    // diagnostic run: four intervals of domain 0 with the third golden wrong
    setup_program(2, 2);
    tl_pre  = 2;
    tl_post = 2;
    model_segment_start(0, 0);
    for (int i = 0; i < 4; i++) begin
      if (i == 2) model_segment_start(0, 1);
      model_interval(0, i);
      golden_mem[i] = model_misr[0] ^ ((i == 2) ? 64'h8000_0000_0000_0000 : 64'd0);
      rb_write(7, A_GOLDEN + 8 * i, golden_mem[i][31:0]);
      rb_write(7, A_GOLDEN + 8 * i + 4, golden_mem[i][63:32]);
    end
    rb_write(6, A_RUN_CFG, 32'h1 | (4 << 4));
    run_expect(MB_OWN_SW, 6'b000100, MB_ST_FAIL, MB_CODE_LB_MISR, 8'h20, "diagnostic");

    // compare self-check, clean and with fault insertion
    setup_program(2, 2);
    rb_write(6, A_RUN_CFG, 32'h1);
    abort_cycle = cycle;
    run_expect(MB_OWN_SW, 6'b010000, MB_ST_PASS, MB_CODE_NONE, 8'd0, "self-check");
    $display("tb_lbist: self-check took %0d cycles", done_cycle - abort_cycle);
    if (done_cycle - abort_cycle > 48) fail("self-check over 48 cycles");
    run_expect(MB_OWN_SW, 6'b011000, MB_ST_FAIL, MB_CODE_SELFCHK, 8'd0, "self-check fault");

    // fault insertion on a real run, never on a slice
    run_expect(MB_OWN_SW, 6'b001000, MB_ST_FAIL, MB_CODE_LB_MISR, 8'd0, "fault insertion");
    slice_dom = 2'd0;
    slice_seg = 2'd2;
    run_expect(MB_OWN_SLICE, 6'b001001, MB_ST_PASS, MB_CODE_NONE, 8'd0, "slice restart");

    // preempted slice resumes at its next interval
    slice_seg = 2'd3;
    start_run(MB_OWN_SLICE, 6'b000001);
    while (lane_state[7:2] == 6'd0) @(negedge clk);
    repeat (20) @(negedge clk);
    abort_run();
    expect_result(MB_ST_ABORTED, MB_CODE_NONE, 8'd0, "slice preempted");
    if (lane_state[9:0] !== {MB_OWN_SLICE, 6'd1, 2'd3})
      fail($sformatf("lane state %h", lane_state[9:0]));
    run_expect(MB_OWN_SLICE, 6'b000001, MB_ST_PASS, MB_CODE_NONE, 8'd0, "slice resumed");
    run_expect(MB_OWN_SW, 6'b000001, MB_ST_FAIL, MB_CODE_LB_CFG_OWNER, 8'd0,
               "continue after slice");

    // preemption on the capture pulse of the second interval
    slice_seg = 2'd2;
    start_run(MB_OWN_SLICE, 6'b000000);
    while (lane_state[7:2] == 6'd0) @(negedge clk);
    while (!(cg_en[1:0] == 2'b11 && !scan_en[0])) @(negedge clk);
    abort_run();
    expect_result(MB_ST_ABORTED, MB_CODE_NONE, 8'd0, "preempted on capture");
    if (done_cycle - abort_cycle > 64) fail("preemption took too long");
    run_expect(MB_OWN_SLICE, 6'b000001, MB_ST_PASS, MB_CODE_NONE, 8'd0,
               "slice after capture preemption");

    // isolation acknowledge timeout
    ack_never[0] = 1'b1;
    rb_write(6, A_ISO_TIMEOUT, 32'd40);
    run_expect(MB_OWN_SW, 6'd0, MB_ST_FAIL, MB_CODE_LB_ISO_TO, 8'd0, "iso timeout");
    ack_never[0] = 1'b0;
    if (iso_req[0]) fail("iso_req left high after timeout");
    repeat (20) @(negedge clk);

    // run timeout
    rb_write(6, A_TIMEOUT, 32'd100);
    run_expect(MB_OWN_SW, 6'd0, MB_ST_FAIL, MB_CODE_LB_TIMEOUT, 8'd0, "run timeout");
    expect_read(6, A_STATUS, {8'd0, 8'd0, MB_CODE_LB_TIMEOUT, 8'h07}, 1'b0, "STATUS timeout");
    rb_write(6, A_TIMEOUT, 32'd0);

    // exit before the acknowledge only withdraws the request
    ack_delay[0] = 30;
    clear_rst_len();
    start_run(MB_OWN_SW, 6'd0);
    while (!iso_req[0]) @(negedge clk);
    repeat (3) @(negedge clk);
    abort_run();
    $display("tb_lbist: abort to done %0d cycles for a withdrawn request",
             done_cycle - abort_cycle);
    if (done_cycle - abort_cycle > 7) fail("withdrawal over 8 cycles from abort to busy low");
    if (iso_req[0] || clamp[0]) fail("withdraw left isolation");
    if (last_rst_len[0] != 0 || rst_low[0] != 0) fail("reset before the acknowledge");

    // the late acknowledge gets no reset, and a run started while it is high
    // requests once it has fallen; its own exit then resets the domain
    rb_write(6, A_ISO_TIMEOUT, 32'd200);
    while (!iso_ack[0]) @(negedge clk);
    start_run(MB_OWN_SW, 6'd0);
    while (!clamp[0]) @(negedge clk);
    if (rst_pulses[0] != 0) fail("late acknowledge gave a domain reset");
    if (req_with_ack[0] != 0) fail("request raised while the late acknowledge was high");
    abort_run();
    if (rst_pulses[0] != 1 || last_rst_len[0] != 1)
      fail($sformatf(
           "%0d resets of %0d cycles after the late acknowledge", rst_pulses[0], last_rst_len[0]));
    ack_delay[0] = 3;

    // abort while the acknowledge is high but not yet seen: busy falls at
    // once, and the next run requests only after the held acknowledge falls
    ack_hold[0] = 150;
    clear_rst_len();
    while (iso_ack[0]) @(negedge clk);
    start_run(MB_OWN_SW, 6'd0);
    while (!iso_req[0]) @(negedge clk);
    while (!iso_ack[0]) @(negedge clk);
    abort_run();
    $display("tb_lbist: abort to done %0d cycles under a held acknowledge",
             done_cycle - abort_cycle);
    if (done_cycle - abort_cycle > 7) fail("held acknowledge kept busy over 8 cycles after abort");
    if (!iso_ack[0]) fail("acknowledge fell before the release");
    if (iso_req[0] || clamp[0]) fail("held acknowledge left isolation");
    start_run(MB_OWN_SW, 6'd0);
    while (!clamp[0]) @(negedge clk);
    if (req_with_ack[0] != 0) fail("request raised while the held acknowledge was high");
    if (rst_pulses[0] != 0) fail("held acknowledge gave a domain reset");
    abort_run();
    if (rst_pulses[0] != 1) fail("no reset after the run that followed the held acknowledge");

    // a run that meets an acknowledge held past its isolation timeout fails
    ack_hold[0] = 600;
    rb_write(6, A_ISO_TIMEOUT, 32'd100);
    clear_rst_len();
    while (iso_ack[0]) @(negedge clk);
    start_run(MB_OWN_SW, 6'd0);
    while (!iso_req[0]) @(negedge clk);
    while (!iso_ack[0]) @(negedge clk);
    abort_run();
    run_expect(MB_OWN_SW, 6'd0, MB_ST_FAIL, MB_CODE_LB_ISO_TO, 8'd0, "held acknowledge timeout");
    if (!iso_ack[0]) fail("acknowledge fell before the isolation timeout");
    if (req_with_ack[0] != 0 || iso_req[0]) fail("request raised under the held acknowledge");
    if (rst_pulses[0] != 0) fail("held acknowledge timeout gave a domain reset");
    ack_hold[0] = 0;
    while (iso_ack[0]) @(negedge clk);
    rb_write(6, A_ISO_TIMEOUT, 32'd200);

    // warm reset while isolated: the domain is reset before its request drops
    setup_program(2, 2);
    start_run(MB_OWN_SW, 6'd0);
    while (!clamp[0]) @(negedge clk);
    repeat (30) @(negedge clk);
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    if (!iso_req[0] || !clamp[0]) fail("warm reset released isolation");
    rst_n = 1'b1;
    clear_rst_len();
    repeat (2) @(negedge clk);
    while (busy || iso_req[0]) @(negedge clk);
    if (last_rst_len[0] != 16) fail($sformatf("recovery reset %0d cycles", last_rst_len[0]));

    // a start during recovery waits for it
    start_run(MB_OWN_SW, 6'd0);
    while (!clamp[0]) @(negedge clk);
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    clear_rst_len();
    while (rst_clk_n !== 1'b1 || frz) @(negedge clk);
    setup_program(2, 2);
    run_expect(MB_OWN_POST, 6'd0, MB_ST_PASS, MB_CODE_NONE, 8'd0, "POST after recovery");

    if (errors == 0) $display("tb_lbist: PASS (%0d capture windows checked)", windows_checked);
    else $error("tb_lbist: %0d errors", errors);
    $finish;
  end

  initial begin
    $display("tb_lbist: start");
    #50ms;
    $error("tb_lbist: timeout");
    $finish;
  end

endmodule
