// REGISTER SWEEPS
// Expected values are the reset values and field widths of the register
// tables in doc/regs_*.rst.
localparam logic [31:0] COV_PATTERNS[4] = '{32'hFFFF_FFFF, 32'hAAAA_AAAA, 32'h5555_5555, 32'h0000_0000};

// Stored form of a register value where the specification alters it
function automatic logic [31:0] cov_stored(input logic [15:0] addr, input logic [31:0] value);
  cov_stored = value;
  case (addr)
    // a parent not lower than its own stage is stored as 7
    16'h1004:
    for (int s = 0; s < 5; s++)
      if (value[4*s+:3] >= 3'(s)) cov_stored[4*s+:3] = 3'd7;
    // a MEM_WORDS of 0 is stored as 1
    16'h9008: if (value[11:0] == 12'd0) cov_stored[11:0] = 12'd1;
    default: ;
  endcase
endfunction

// cov_reg_rw(addr, reset, mask, name): reset value, then each pattern in
// the writable bits, then the reset value written back
task automatic cov_reg_rw(input logic [15:0] addr, input logic [31:0] reset_value,
                          input logic [31:0] writable, input string name);
  rd_check(addr, reset_value, '1, {name, " after reset"});
  foreach (COV_PATTERNS[i]) begin
    wr(addr, COV_PATTERNS[i]);
    rd_check(addr, cov_stored(addr, COV_PATTERNS[i] & writable), '1,
             $sformatf("%s after writing 0x%08h", name, COV_PATTERNS[i]));
  end
  wr(addr, reset_value);
  rd_check(addr, reset_value, '1, {name, " restored"});
endtask

// MEMORY TEST, WINDOW 5
localparam logic [15:0] COV_MB_BASE = 16'h5000;
localparam logic [15:0] COV_MB_CTRL = COV_MB_BASE + 16'h000;
localparam logic [15:0] COV_MB_STATUS = COV_MB_BASE + 16'h004;
localparam logic [15:0] COV_MB_RESULT = COV_MB_BASE + 16'h008;
localparam logic [15:0] COV_MB_FAIL_MAP = COV_MB_BASE + 16'h00C;
localparam logic [15:0] COV_MB_MEM_EN = COV_MB_BASE + 16'h010;
localparam logic [15:0] COV_MB_BUDGET = COV_MB_BASE + 16'h014;
localparam logic [15:0] COV_MB_WEIGHT0 = COV_MB_BASE + 16'h018;
localparam logic [15:0] COV_MB_WEIGHT1 = COV_MB_BASE + 16'h01C;
localparam logic [15:0] COV_MB_PAUSE = COV_MB_BASE + 16'h020;
localparam logic [15:0] COV_MB_TR_MEM = COV_MB_BASE + 16'h024;
localparam logic [15:0] COV_MB_TR_ADDR = COV_MB_BASE + 16'h028;
localparam logic [15:0] COV_MB_TR_WORDS = COV_MB_BASE + 16'h02C;
localparam logic [15:0] COV_MB_TR_NEXT = COV_MB_BASE + 16'h030;
localparam logic [15:0] COV_MB_UCODE = COV_MB_BASE + 16'h040;
localparam logic [15:0] COV_MB_LOG_STAT = COV_MB_BASE + 16'h080;
localparam logic [31:0] COV_MARCH_C[6] = '{
    32'h0002_1002, 32'h0000_200C, 32'h0000_2009, 32'h0001_200C, 32'h0001_2009, 32'h0002_1000
};

// The fields of window 5 after reset, written and read back, and the
// configuration held while a software run is busy
task automatic test_cover_mbist_regs();
  logic [31:0] mem_all;
  logic [31:0] weights;
  logic [31:0] data;
  int unsigned waited;

  power_on_reset();
  mem_all = 32'((64'd1 << MB_NMEM) - 1);

  // read-only registers at reset
  rd_check(COV_MB_STATUS, 32'h0, '1, "mbist STATUS after reset");
  rd_check(COV_MB_RESULT, 32'h0, '1, "mbist RESULT after reset");
  rd_check(COV_MB_FAIL_MAP, 32'h0, '1, "mbist FAIL_MAP after reset");
  rd_check(COV_MB_TR_NEXT, 32'h0, '1, "mbist TR_NEXT after reset");
  rd_check(COV_MB_LOG_STAT, 32'h0, '1, "mbist LOG_STAT after reset");

  // configuration registers
  cov_reg_rw(COV_MB_CTRL, 32'h0000_0050, 32'h0000_007F, "mbist CTRL");
  cov_reg_rw(COV_MB_MEM_EN, mem_all, mem_all, "mbist MEM_EN");
  cov_reg_rw(COV_MB_BUDGET, 32'h4, 32'h0000_00FF, "mbist BUDGET");
  weights = (MB_NMEM >= 8) ? 32'hFFFF_FFFF : 32'((64'd1 << (4 * MB_NMEM)) - 1);
  cov_reg_rw(COV_MB_WEIGHT0, 32'h1111_1111 & weights, weights, "mbist WEIGHT0");
  if (MB_NMEM > 8) cov_reg_rw(COV_MB_WEIGHT1, 32'h1111_1111, 32'hFFFF_FFFF, "mbist WEIGHT1");
  else begin
    wr(COV_MB_WEIGHT1, 32'hFFFF_FFFF);
    rd_check(COV_MB_WEIGHT1, 32'h0, '1, "mbist WEIGHT1 in the small build");
  end
  cov_reg_rw(COV_MB_PAUSE, 32'h0000_0400, 32'h00FF_FFFF, "mbist PAUSE");
  cov_reg_rw(COV_MB_TR_MEM, 32'h0, 32'h0000_000F, "mbist TR_MEM");
  cov_reg_rw(COV_MB_TR_ADDR, 32'h0, 32'h0000_0FFF, "mbist TR_ADDR");
  cov_reg_rw(COV_MB_TR_WORDS, 32'h0000_1000, 32'h0000_1FFF, "mbist TR_WORDS");

  // a software run holds its configuration
  wr(COV_MB_MEM_EN, 32'h1);
  run_key(MB_TGT_MBIST);
  clocks(20);
  rd_check(COV_MB_STATUS, 32'h1, 32'h1, "mbist STATUS.BUSY in a software run");
  wr(COV_MB_CTRL, 32'h0000_0003);
  wr(COV_MB_MEM_EN, 32'h2);
  wr(COV_MB_BUDGET, 32'h9);
  wr(COV_MB_PAUSE, 32'h0000_0011);
  wr(COV_MB_TR_WORDS, 32'h0000_0010);
  wr(COV_MB_UCODE, 32'h0000_1003);
  rd_check(COV_MB_CTRL, 32'h0000_0050, '1, "mbist CTRL written while busy");
  rd_check(COV_MB_MEM_EN, 32'h1, '1, "mbist MEM_EN written while busy");
  rd_check(COV_MB_BUDGET, 32'h4, '1, "mbist BUDGET written while busy");
  rd_check(COV_MB_PAUSE, 32'h0000_0400, '1, "mbist PAUSE written while busy");
  rd_check(COV_MB_TR_WORDS, 32'h0000_1000, '1, "mbist TR_WORDS written while busy");
  rd_check(COV_MB_UCODE, COV_MARCH_C[0], '1, "mbist UCODE0 written while busy");

  // stopped by its key
  run_key(MB_TGT_MBIST, KEY_STOP);
  waited = 0;
  do begin
    rd(COV_MB_STATUS, data);
    waited += 3;
  end while (data[0] && waited < 5000);
  check_eq("mbist STATUS.BUSY after the stop key", data[0], 1'b0);
endtask

// The microcode registers of window 5, written and read back
task automatic test_cover_mbist_ucode();
  power_on_reset();
  for (int e = 0; e < 8; e++)
    cov_reg_rw(COV_MB_UCODE + 16'(4 * e), (e < 6) ? COV_MARCH_C[e] : 32'h0, 32'h0003_7FFF,
               $sformatf("mbist UCODE%0d", e));
endtask

// CONFIGURATION REGISTERS OF WINDOWS 1, 2, 6 AND 9
// Each written and read back, and the sequencer's back to reset after a
// warm reset
task automatic test_cover_config_regs();
  logic [31:0] seq_reset[7] = '{32'h0000_001F, 32'h0001_2107, 32'h0000_8000, 32'h0000_2000,
                                32'h000C_0000, 32'h0020_0000, 32'h0010_0000};
  logic [15:0] seq_addr[7] = '{16'h1000, 16'h1004, 16'h1010, 16'h1014, 16'h1018, 16'h101C, 16'h1020};
  logic [31:0] seq_mask[7] = '{32'h0000_001F, 32'h0007_7777, 32'h00FF_FFFF, 32'h00FF_FFFF,
                               32'h00FF_FFFF, 32'h00FF_FFFF, 32'h00FF_FFFF};

  power_on_reset();

  // sequencer
  for (int r = 0; r < 7; r++)
    cov_reg_rw(seq_addr[r], seq_reset[r], seq_mask[r], $sformatf("seq register 0x%04h", seq_addr[r]));
  for (int r = 0; r < 7; r++) wr(seq_addr[r], seq_mask[r] & ~seq_reset[r]);
  warm_reset();
  for (int r = 0; r < 7; r++)
    rd_check(seq_addr[r], seq_reset[r], '1, $sformatf("seq register 0x%04h after a warm reset",
                                                      seq_addr[r]));

  // fault collector
  cov_reg_rw(16'h2008, 32'h0, 32'h0000_FFFF, "flt IRQ_EN");
  cov_reg_rw(16'h2010, 32'h0000_0400, 32'h0000_FFFF, "flt MIN_ACT");

  // logic self-test
  cov_reg_rw(16'h6004, 32'h0000_03C3, 32'h0000_0FFF, "lbist SEG_MASK");
  cov_reg_rw(16'h6008, 32'h0000_0001, 32'h0000_3FFF, "lbist RUN_CFG");
  cov_reg_rw(16'h600C, 32'h001C_0000, 32'hFFFF_FFFF, "lbist TIMEOUT");
  cov_reg_rw(16'h6010, 32'h0000_0100, 32'h0000_FFFF, "lbist ISO_TIMEOUT");
  cov_reg_rw(16'h6014, 32'h0000_000F, 32'h0000_001F, "lbist DOM_RST");
  for (int d = 0; d < MB_NDOM; d++)
    cov_reg_rw(16'h6020 + 16'(4 * d), 32'd199, 32'h0000_00FF, $sformatf("lbist CHAIN_LEN%0d", d));

  // run-time scheduler, large build only
  if (MB_HAS_RTS != 0) begin
    cov_reg_rw(16'h9004, 32'hFFFF_000F, 32'hFFFF_000F, "rts ITEM_EN");
    cov_reg_rw(16'h9008, 32'h0000_0100, 32'h0000_0FFF, "rts MEM_WORDS");
    cov_reg_rw(16'h900C, 32'h0001_76FF, 32'h00FF_FFFF, "rts PRESCALE");
    cov_reg_rw(16'h9010, 32'h0000_03E8, 32'h0000_FFFF, "rts PERIOD");
  end
endtask
