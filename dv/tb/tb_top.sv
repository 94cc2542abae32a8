module tb_top;

`ifdef MB_TB_BUILD
  localparam integer BUILD = `MB_TB_BUILD;
`else
  localparam integer BUILD = 0;
`endif

  `include "mb_defs.vh"
  `include "mb_build.vh"

  localparam int NSCAN = MB_NDOM * MB_NCHAIN;

  // CHAINS OF THE LOGIC DOMAINS
  // Chosen by +CHAIN_LEN=N and +PLAIN_CHAINS before the first clock edge. The
  // old defines still give the defaults.
`ifdef MB_TB_CHAIN_LEN
  localparam int CHAIN_LEN_DEFAULT = `MB_TB_CHAIN_LEN;
`else
  localparam int CHAIN_LEN_DEFAULT = 200;
`endif
`ifdef MB_TB_PLAIN_CHAINS
  localparam bit PLAIN_CHAINS_DEFAULT = 1'b1;
`else
  localparam bit PLAIN_CHAINS_DEFAULT = 1'b0;
`endif
  int CHAIN_LEN;  // run-time constant, upper case as the tests use it
  bit plain_chains;

  localparam real CLK_PERIOD_NS = 1000.0 / 96.0;
  localparam real REF_PERIOD_NS = 1000.0 / 16.0;

  // CLOCKS
  logic clk_pll;
  logic clk_osc;
  logic clk;
  logic clk_ref;
  bit   clk_mux_en;  // clk follows fallback_req_o like the chip's glitch-free mux
  bit   clk_stopped;

  initial begin
    clk_pll = 1'b0;
    forever #(CLK_PERIOD_NS / 2.0) clk_pll = ~clk_pll;
  end

  initial begin
    clk_ref = 1'b0;
    #(REF_PERIOD_NS / 4.0);
    forever #(REF_PERIOD_NS / 2.0) clk_ref = ~clk_ref;
  end

  assign clk_osc = clk_ref;

  // Switching while both clocks are low keeps the mux free of glitches.
  wire  fallback_req;
  logic clk_sel_osc;
  initial clk_sel_osc = 1'b0;
  always @(negedge clk_pll) begin
    if (!clk_osc) clk_sel_osc <= clk_mux_en && (fallback_req !== 1'b0);
  end
  assign clk = clk_stopped ? 1'b0 : (clk_sel_osc ? clk_osc : clk_pll);

  // RESETS
  // Both resets start high, so the drop to zero at time 0 is a falling edge
  // in a two-state simulator too and every asynchronous reset flop sees it.
  logic rst_n = 1'b1;
  logic rst_ret_n = 1'b1;
  logic post_en;

  // CYCLE COUNT AND WATCHDOG
  longint unsigned cycle;
  longint unsigned watchdog_limit;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 400_000;
    wait (cycle >= watchdog_limit);
    $display("ERROR: watchdog, test still running after %0d clk cycles", watchdog_limit);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  // APB
  wire        psel;
  wire        penable;
  wire        pwrite;
  wire [15:0] paddr;
  wire [31:0] pwdata;
  wire [ 3:0] pstrb;
  wire [ 2:0] pprot;
  wire        pready;
  wire        pslverr;
  wire [31:0] prdata;

  mb_apb_master apb (
      .pclk   (clk),
      .presetn(rst_ret_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .pslverr(pslverr),
      .prdata (prdata)
  );

  // AHB IMAGE MEMORY
  wire [31:0] haddr;
  wire [ 1:0] htrans;
  wire [ 2:0] hburst;
  wire [ 2:0] hsize;
  wire        hwrite;
  wire        hmastlock;
  wire [ 3:0] hprot;
  wire [31:0] hwdata;
  wire        hready;
  wire        hresp;
  wire [31:0] hrdata;

  mb_ahb_mem_bfm ahb (
      .hclk     (clk),
      .hresetn  (rst_ret_n),
      .haddr    (haddr),
      .htrans   (htrans),
      .hburst   (hburst),
      .hsize    (hsize),
      .hwrite   (hwrite),
      .hprot    (hprot),
      .hmastlock(hmastlock),
      .hwdata   (hwdata),
      .hready   (hready),
      .hresp    (hresp),
      .hrdata   (hrdata)
  );

  // ADC
  wire [ 2:0] adc_chan;
  wire        adc_start;
  wire        adc_done;
  wire [11:0] adc_data;

  mb_adc_bfm #(
      .NRAIL(MB_NRAIL)
  ) adc (
      .clk  (clk),
      .rst_n(rst_ret_n),
      .chan (adc_chan),
      .start(adc_start),
      .done (adc_done),
      .data (adc_data)
  );

  // MONITORED CLOCKS
  wire [MB_NCLK-1:0] mclk;
  wire [MB_NCLK-1:0] mclk_lock;

  // Per-clock commands from the tests, carried out inside each source's scope.
  typedef enum int {
    MCLK_START,
    MCLK_STOP,
    MCLK_PERIOD,
    MCLK_LOCK,
    MCLK_CONFIGURE
  } mclk_op_t;
  mclk_op_t    mclk_op      [MB_NCLK];
  real         mclk_arg     [MB_NCLK] [3];
  int unsigned mclk_requests[MB_NCLK];

  for (genvar k = 0; k < MB_NCLK; k++) begin : g_mclk
    mb_clk_src_bfm #(
        .PERIOD_NS(k == 0 ? CLK_PERIOD_NS : 10.0 * (k + 1)),
        .IS_PLL   (k < 2)
    ) src (
        .clk_o (mclk[k]),
        .lock_o(mclk_lock[k])
    );

    initial begin
      src.configure(k == 0 ? CLK_PERIOD_NS : 10.0 * (k + 1), 20.0, 200.0, k < 2);
      src.start();
    end

    always @(mclk_requests[k]) begin
      case (mclk_op[k])
        MCLK_START: src.start();
        MCLK_STOP: src.stop();
        MCLK_PERIOD: src.set_period(mclk_arg[k][0]);
        MCLK_LOCK: src.set_lock(mclk_arg[k][0] != 0.0);
        default: src.configure(mclk_arg[k][0], mclk_arg[k][1], mclk_arg[k][2], k < 2);
      endcase
    end
  end

  // SCAN DOMAINS
  wire         [    NSCAN-1:0] scan_in;
  wire         [    NSCAN-1:0] scan_out;
  wire         [  MB_NDOM-1:0] scan_en;
  wire         [2*MB_NDOM-1:0] cg_en;
  wire         [  MB_NDOM-1:0] test_mode;
  wire         [  MB_NDOM-1:0] iso_req;
  wire         [  MB_NDOM-1:0] iso_ack;
  wire         [  MB_NDOM-1:0] clamp;
  wire         [  MB_NDOM-1:0] dom_rst_n;

  int unsigned                 iso_violations[MB_NDOM];

  for (genvar d = 0; d < MB_NDOM; d++) begin : g_dom
    always_comb iso_violations[d] = iso.violations;

    mb_iso_bfm iso (
        .clk      (clk),
        .rst_n    (rst_ret_n),
        .iso_req  (iso_req[d]),
        .clamp    (clamp[d]),
        .dom_rst_n(dom_rst_n[d]),
        .iso_ack  (iso_ack[d])
    );

    tb_scan_domain #(
        .NCHAIN(MB_NCHAIN)
    ) cut (
        .clk      (clk),
        .rst_n    (dom_rst_n[d]),
        .test_mode(test_mode[d]),
        .cg_en    (cg_en[2*d+:2]),
        .scan_en  (scan_en[d]),
        .scan_in  (scan_in[d*MB_NCHAIN+:MB_NCHAIN]),
        .scan_out (scan_out[d*MB_NCHAIN+:MB_NCHAIN]),
        .chain_len(CHAIN_LEN),
        .plain    (plain_chains)
    );
  end

  // MEMORIES
  typedef enum int {
    SRAM_CMD_REGION,
    SRAM_CMD_SPARE_ROW,
    SRAM_CMD_SPARE_COL,
    SRAM_CMD_CLEAR_SPARES,
    SRAM_CMD_CLEAR,
    SRAM_CMD_FORCE
  } sram_cmd_t;

  sram_cmd_t          sram_cmd_op;
  int                 sram_cmd_mem;
  int                 sram_cmd_addr;
  int                 sram_cmd_mask;
  int                 sram_cmd_bit;
  int                 sram_cmd_spare;
  bit                 sram_cmd_value;
  logic        [63:0] sram_cmd_bits;
  logic        [41:0] sram_cmd_word;
  int unsigned        sram_cmd_requests;
  int unsigned        sram_cmd_answers;

  logic [   MB_NMEM-1:0] fn_valid;
  wire  [   MB_NMEM-1:0] fn_ready;
  logic [   MB_NMEM-1:0] fn_we;
  logic [MB_NMEM*12-1:0] fn_addr;
  logic [MB_NMEM*64-1:0] fn_wdata;
  logic [MB_NMEM*64-1:0] fn_wmask;
  wire  [   MB_NMEM-1:0] fn_rvalid;
  wire  [MB_NMEM*64-1:0] fn_rdata;
  wire  [   MB_NMEM-1:0] ram_cs;
  wire  [   MB_NMEM-1:0] ram_we;
  wire  [MB_NMEM*12-1:0] ram_addr;
  wire  [MB_NMEM*64-1:0] ram_wdata;
  wire  [MB_NMEM*64-1:0] ram_wmask;
  wire  [MB_NMEM*64-1:0] ram_rdata;

  // REPAIR CHAIN
  // rep_link[m] enters memory m and rep_link[MB_NMEM] returns to the DUT. A
  // link can be held stuck at 0 or 1 (rep_link_stuck).
  wire                   rep_shift;
  wire                   rep_upd;
  wire                   rep_sdo;
  wire                   rep_sdi;
  wire [     MB_NMEM:0] rep_link;
  wire [   MB_NMEM-1:0] rep_out;
  wire [MB_NMEM*42-1:0] rep_words;  // active repair word of each memory
  int                    rep_stuck_link = -1;
  bit                    rep_stuck_value;
  int unsigned           rep_updates;  // rep_upd_o pulses since rep_count_clear
  int unsigned           rep_shifts;

  assign rep_link[0] = (rep_stuck_link == 0) ? rep_stuck_value : rep_sdo;
  for (genvar m = 0; m < MB_NMEM; m++) begin : g_rep_link
    assign rep_link[m+1] = (rep_stuck_link == m + 1) ? rep_stuck_value : rep_out[m];
  end
  assign rep_sdi = rep_link[MB_NMEM];

  always @(posedge clk) begin
    if (rep_upd === 1'b1) rep_updates <= rep_updates + 1;
    if (rep_shift === 1'b1) rep_shifts <= rep_shifts + 1;
  end

  for (genvar m = 0; m < MB_NMEM; m++) begin : g_mem
    mb_sram_bfm sram (
        .clk      (clk),
        .cs       (ram_cs[m]),
        .we       (ram_we[m]),
        .addr     (ram_addr[12*m+:12]),
        .wdata    (ram_wdata[64*m+:64]),
        .wmask    (ram_wmask[64*m+:64]),
        .rdata    (ram_rdata[64*m+:64]),
        .rep_shift(rep_shift),
        .rep_upd  (rep_upd),
        .rep_si   (rep_link[m]),
        .rep_so   (rep_out[m]),
        .rep_word (rep_words[42*m+:42])
    );

    initial begin
      @(posedge rst_ret_n);
      sram.set_checks(1'b1);
    end

    // Commands with a memory number run in the memory's own scope.
    always @(sram_cmd_requests) begin
      if (sram_cmd_mem == m && sram_cmd_answers != sram_cmd_requests) begin
        case (sram_cmd_op)
          SRAM_CMD_REGION:
          sram.stuck_region(sram_cmd_addr, sram_cmd_mask, sram_cmd_bits, sram_cmd_value);
          SRAM_CMD_SPARE_ROW:
          sram.spare_row_stuck(sram_cmd_spare, sram_cmd_addr, sram_cmd_bit, sram_cmd_value);
          SRAM_CMD_SPARE_COL: sram.spare_col_stuck(sram_cmd_spare, sram_cmd_addr, sram_cmd_value);
          SRAM_CMD_CLEAR_SPARES: sram.clear_spare_faults();
          SRAM_CMD_FORCE: sram.rep_force(sram_cmd_word);
          default: sram.clear_faults();
        endcase
        sram_cmd_answers++;
      end
    end
  end

  // JTAG
  wire tck;
  wire trst_n;
  wire tms;
  wire tdi;
  wire jtag_unlock;
  wire tdo;
  wire tdo_en;

  mb_jtag_if jtag_pins (
      .ref_clk(clk),
      .tdo    (tdo),
      .tdo_en (tdo_en)
  );

  assign tck = jtag_pins.tck;
  assign trst_n = jtag_pins.trst_n;
  assign tms = jtag_pins.tms;
  assign tdi = jtag_pins.tdi;
  assign jtag_unlock = jtag_pins.jtag_unlock;

  // Built at its declaration, because the tests and the pins wait on its
  // fields and a Verilator model reads them through the handle from the
  // first time step.
  mb_jtag_pkg::mb_jtag_bfm jtag = new(jtag_pins);

  // RADAR WINDOW AND STATUS OUTPUTS
  logic rts_win;
  wire  rts_busy;
  wire  post_done;
  wire  post_pass;
  wire  clk_degraded;
  wire  err_n;
  wire  irq;

  // DEVICE UNDER TEST
  // A synthesized netlist has its build fixed and no parameter.
`ifdef MB_TB_GATE
  mb_top dut (
`else
  mb_top #(
      .BUILD(BUILD)
  ) dut (
`endif
      .clk           (clk),
      .clk_ref       (clk_ref),
      .rst_n         (rst_n),
      .rst_ret_n     (rst_ret_n),
      .post_en_i     (post_en),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .prdata_o      (prdata),
      .haddr_o       (haddr),
      .htrans_o      (htrans),
      .hburst_o      (hburst),
      .hsize_o       (hsize),
      .hwrite_o      (hwrite),
      .hmastlock_o   (hmastlock),
      .hprot_o       (hprot),
      .hwdata_o      (hwdata),
      .hready_i      (hready),
      .hresp_i       (hresp),
      .hrdata_i      (hrdata),
      .adc_chan_o    (adc_chan),
      .adc_start_o   (adc_start),
      .adc_done_i    (adc_done),
      .adc_data_i    (adc_data),
      .mclk_i        (mclk),
      .mclk_lock_i   (mclk_lock),
      .fallback_req_o(fallback_req),
      .scan_in_o     (scan_in),
      .scan_out_i    (scan_out),
      .scan_en_o     (scan_en),
      .cg_en_o       (cg_en),
      .test_mode_o   (test_mode),
      .iso_req_o     (iso_req),
      .iso_ack_i     (iso_ack),
      .clamp_o       (clamp),
      .dom_rst_n_o   (dom_rst_n),
      .fn_valid_i    (fn_valid),
      .fn_ready_o    (fn_ready),
      .fn_we_i       (fn_we),
      .fn_addr_i     (fn_addr),
      .fn_wdata_i    (fn_wdata),
      .fn_wmask_i    (fn_wmask),
      .fn_rvalid_o   (fn_rvalid),
      .fn_rdata_o    (fn_rdata),
      .ram_cs_o      (ram_cs),
      .ram_we_o      (ram_we),
      .ram_addr_o    (ram_addr),
      .ram_wdata_o   (ram_wdata),
      .ram_wmask_o   (ram_wmask),
      .ram_rdata_i   (ram_rdata),
      .rep_shift_o   (rep_shift),
      .rep_upd_o     (rep_upd),
      .rep_sdo_o     (rep_sdo),
      .rep_sdi_i     (rep_sdi),
      .rts_win_i     (rts_win),
      .rts_busy_o    (rts_busy),
      .post_done_o   (post_done),
      .post_pass_o   (post_pass),
      .clk_degraded_o(clk_degraded),
      .err_n_o       (err_n),
      .irq_o         (irq),
      .tck_i         (tck),
      .trst_n_i      (trst_n),
      .tms_i         (tms),
      .tdi_i         (tdi),
      .tdo_o         (tdo),
      .tdo_en_o      (tdo_en),
      .jtag_unlock_i (jtag_unlock)
  );

  // TRANSACTION-LEVEL MODEL
  mb_tlm_pkg::mb_tlm tlm;

  // REPAIR HARDWARE COMMANDS
  task automatic sram_command(input sram_cmd_t op, input int m, input int a = 0,
                              input int mask = 0, input logic [63:0] bits = '0,
                              input int b = 0, input int spare = 0, input bit value = 1'b0,
                              input logic [41:0] word = '0);
    sram_cmd_op    = op;
    sram_cmd_mem   = m;
    sram_cmd_addr  = a;
    sram_cmd_mask  = mask;
    sram_cmd_bits  = bits;
    sram_cmd_bit   = b;
    sram_cmd_spare = spare;
    sram_cmd_value = value;
    sram_cmd_word  = word;
    sram_cmd_requests++;
    wait (sram_cmd_answers == sram_cmd_requests);
  endtask

  // sram_stuck_region(m, addr, addr_mask, bits, value): array cells of every
  // address a with (a & addr_mask) == addr, in the data bits set in bits
  task automatic sram_stuck_region(input int m, input int a, input int addr_mask,
                                   input logic [63:0] bits, input bit value);
    sram_command(SRAM_CMD_REGION, m, a, addr_mask, bits, 0, 0, value);
  endtask

  task automatic sram_stuck_cell(input int m, input int a, input int b, input bit value);
    sram_stuck_region(m, a, 12'hFFF, 64'(1) << b, value);
  endtask

  // sram_spare_row_stuck(m, spare, word in row, bit, value)
  task automatic sram_spare_row_stuck(input int m, input int spare, input int w, input int b,
                                      input bit value);
    sram_command(SRAM_CMD_SPARE_ROW, m, w, 0, '0, b, spare, value);
  endtask

  // sram_spare_col_stuck(m, spare, addr, value)
  task automatic sram_spare_col_stuck(input int m, input int spare, input int a, input bit value);
    sram_command(SRAM_CMD_SPARE_COL, m, a, 0, '0, 0, spare, value);
  endtask

  task automatic sram_clear_spare_faults(input int m);
    sram_command(SRAM_CMD_CLEAR_SPARES, m);
  endtask

  // sram_clear_faults(m): array and spare faults, -1 for every memory
  task automatic sram_clear_faults(input int m = -1);
    for (int k = 0; k < MB_NMEM; k++) if (m < 0 || m == k) sram_command(SRAM_CMD_CLEAR, k);
  endtask

  // sram_rep_force(m, word): chain part and latches of one memory, no shift
  task automatic sram_rep_force(input int m, input logic [41:0] word);
    sram_command(SRAM_CMD_FORCE, m, 0, 0, '0, 0, 0, 1'b0, word);
  endtask

  function automatic logic [41:0] sram_rep_word(input int m);
    return rep_words[42*m+:42];
  endfunction

  // rep_link_stuck(k, value): the link from memory k to k + 1 (k = -1 is
  // rep_sdo_o to memory 0, k = MB_NMEM - 1 the last memory to rep_sdi_i)
  task automatic rep_link_stuck(input int k, input bit value);
    rep_stuck_value = value;
    rep_stuck_link  = k + 1;
  endtask

  task automatic rep_link_release();
    rep_stuck_link = -1;
  endtask

  task automatic rep_count_clear();
    rep_updates = 0;
    rep_shifts  = 0;
  endtask

  // TEST LIBRARY
  `include "tb_util.svh"
  `include "tb_tests.svh"

  // MAIN
  initial begin
    string name;
    rst_n       = 1'b0;
    rst_ret_n   = 1'b0;
    post_en     = 1'b0;
    rts_win     = 1'b0;
    fn_valid    = '0;
    fn_we       = '0;
    fn_addr     = '0;
    fn_wdata    = '0;
    fn_wmask    = '0;
    clk_mux_en  = 1'b0;
    clk_stopped = 1'b0;
    tlm         = new(BUILD);
    if (!$value$plusargs("CHAIN_LEN=%d", CHAIN_LEN)) CHAIN_LEN = CHAIN_LEN_DEFAULT;
    plain_chains = PLAIN_CHAINS_DEFAULT || $test$plusargs("PLAIN_CHAINS");
    if (!g_dom[0].cut.length_supported()) begin
      $display("ERROR: no %0s chains of %0d flops in build %0d", plain_chains ? "plain" : "reference",
               CHAIN_LEN, BUILD);
      $display("TEST FAILED");
      $fatal(1, "chain length");
    end
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("tb: test %s, build %0d, seed %0d, %0s chains of %0d flops", name, BUILD, seed,
             plain_chains ? "plain" : "reference", CHAIN_LEN);
    run_test(name);
    finish_test();
  end

endmodule
