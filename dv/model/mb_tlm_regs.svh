// REGISTER MAP OF WINDOWS 0 TO 10
typedef enum int {
  REG_STORE,     // writable bits read back as written
  REG_PARENT,    // a stage parent not below its own stage reads 7
  REG_NOT_ZERO   // a written zero reads one
} reg_rule_t;

typedef struct {
  string       name;
  logic [15:0] addr;
  logic [31:0] reset;
  logic [31:0] known;     // bits whose value is fixed while the unit is idle
  logic [31:0] writable;
  logic [31:0] w1c;
  reg_rule_t   rule;
  bit          stale;     // read-only contents without a reset value
  bit          retained;  // kept through a warm reset
  bit          read_error;  // an idle read ends with PSLVERR and zero data
} reg_desc_t;

class mb_tlm_regs;
  int          build;
  int          ndom;
  int          nchain;
  int          nmem;
  int          nrail;
  int          nclk;
  bit          has_rts;
  reg_desc_t   regs[$];
  logic [15:0] holes[$];  // offsets inside a mapped window that no register uses
  int          first_unmapped;

  // The tables of windows 6 and 7 reset to the program of the LBIST model's
  // reset case, given as a loaded mb_tlm_lbist.
  function new(int build_sel, mb_tlm_lbist tables);
    build = build_sel;
    ndom = (build == 1) ? 1 : 4;
    nchain = (build == 1) ? 16 : 64;
    nmem = (build == 1) ? 4 : 16;
    nrail = (build == 1) ? 4 : 8;
    nclk = (build == 1) ? 2 : 4;
    has_rts = (build == 0);
    first_unmapped = has_rts ? 10 : 9;
    add_reg();
    add_seq();
    add_flt();
    add_sup();
    add_clk();
    add_mbist();
    add_lbist(tables);
    add_pm(tables);
    add_crc();
    if (has_rts) add_rts();
    add_rep();
    add_holes();
  endfunction

  function void add(string name, logic [15:0] addr, logic [31:0] reset, logic [31:0] writable,
                    logic [31:0] w1c = '0, logic [31:0] known = '1,
                    reg_rule_t rule = REG_STORE);
    reg_desc_t desc;
    desc.name = name;
    desc.addr = addr;
    desc.reset = reset;
    desc.known = known;
    desc.writable = writable;
    desc.w1c = w1c;
    desc.rule = rule;
    desc.stale = 1'b0;
    desc.retained = 1'b0;
    desc.read_error = 1'b0;
    regs.push_back(desc);
  endfunction

  // stored(desc, value): what a write of value leaves in the register
  function logic [31:0] stored(reg_desc_t desc, logic [31:0] value);
    logic [31:0] kept;
    kept = value & desc.writable;
    case (desc.rule)
      REG_PARENT: begin
        for (int s = 0; s < NSTG; s++) if (kept[4*s+:3] >= 3'(s)) kept[4*s+:3] = 3'd7;
      end
      REG_NOT_ZERO: if (kept == 0) kept = 32'd1;
      default: ;
    endcase
    return kept | (desc.reset & ~desc.writable);
  endfunction

  // WINDOW 0
  function void add_reg();
    add("ID", 16'h0000, {16'h4D42, 8'h01, 8'(build)}, '0);
    add("RUN_CTRL", 16'h0004, '0, 32'h0000_3FF0);
    add("SELFCHK", 16'h0008, '0, 32'h0000_0010);
    add("STATUS", 16'h000C, '0, '0, 32'h0000_00FF);
    add("IRQ_EN", 16'h0010, '0, 32'h0000_00FF);
    add("RUN", 16'h0100, '0, '0);
    add("BANK_CLR", 16'h0104, '0, '0);
    add("FIRST", 16'h0108, '0, '0);
    add("ABORT", 16'h010C, '0, '0);
    add("PEND", 16'h0110, '0, '0);
    for (int s = 0; s < NSTG; s++) add($sformatf("STAGE%0d", s), 16'h0120 + 16'(4 * s), '0, '0);
    add("PREV_RUN", 16'h0140, '0, '0);
    for (int s = 0; s < NSTG; s++)
      add($sformatf("PREV_STAGE%0d", s), 16'h0160 + 16'(4 * s), '0, '0);
  endfunction

  // WINDOW 1
  function void add_seq();
    int unsigned limits[NSTG] = '{32_768, 8_192, 786_432, 2_097_152, 1_048_576};
    add("seq STG_EN", 16'h1000, 32'h0000_001F, 32'h0000_001F);
    add("seq STG_PARENT", 16'h1004, 32'h0001_2107, 32'h0007_7777, '0, '1, REG_PARENT);
    for (int s = 0; s < NSTG; s++)
      add($sformatf("seq WDOG%0d", s), 16'h1010 + 16'(4 * s), limits[s], 32'h00FF_FFFF);
    add("seq STATUS", 16'h1030, '0, '0);
    add("seq OWNER", 16'h1034, '0, '0);
  endfunction

  // WINDOW 2
  function void add_flt();
    add("flt STATUS", 16'h2000, '0, '0, 32'h0000_FFFF);
    add("flt CAUSE", 16'h2004, '0, '0);
    add("flt IRQ_EN", 16'h2008, '0, 32'h0000_FFFF);
    add("flt CTRL", 16'h200C, '0, '0);
    add("flt MIN_ACT", 16'h2010, 32'h0000_0400, 32'h0000_FFFF);
    add("flt ERR", 16'h2014, 32'h0000_0001, '0);
    add("flt FIRST", 16'h2020, '0, '0, 32'h8000_0000);
    add("flt FIRST_TIME", 16'h2024, '0, '0);
    for (int k = 0; k < MB_NUM_SRC / 4; k++)
      add($sformatf("flt COUNT%0d", k), 16'h2040 + 16'(4 * k), '0, '0);
  endfunction

  // WINDOW 3
  function void add_sup();
    int unsigned window;
    add("sup SUP_CTRL", 16'h3000, 32'h0000_0001, 32'h0000_0001);
    add("sup SUP_ORDER", 16'h3004, {4'h0, 4'(nrail), 24'hFAC688}, 32'h0FFF_FFFF);
    add("sup SUP_TIMEOUT", 16'h3008, 32'd256, 32'h0000_FFFF);
    add("sup SUP_STATUS", 16'h300C, '0, '0);
    add("sup SUP_RESULT", 16'h3010, '0, '0);
    for (int r = 0; r < 8; r++) begin
      logic [15:0] base;
      base = 16'h3100 + 16'(16 * r);
      if (r < nrail) begin
        if (build == 1) window = (r == 0) ? 30 : (r == 1) ? 50 : 20;
        else window = (r < 3) ? 30 : (r < 6) ? 50 : 20;
        add($sformatf("sup RAIL_NOM%0d", r), base, 32'h0000_0800, 32'h0000_0FFF);
        add($sformatf("sup RAIL_WIN%0d", r), base + 16'h4, {16'd5, 16'(window)}, 32'h03FF_03FF);
        add($sformatf("sup RAIL_PARENT%0d", r), base + 16'h8, 32'h0000_0008, 32'h0000_000F);
        add($sformatf("sup RAIL_STAT%0d", r), 16'h3200 + 16'(4 * r), '0, '0);
      end else begin
        add($sformatf("sup RAIL_NOM%0d (absent)", r), base, '0, '0);
        add($sformatf("sup RAIL_WIN%0d (absent)", r), base + 16'h4, '0, '0);
        add($sformatf("sup RAIL_PARENT%0d (absent)", r), base + 16'h8, '0, '0);
        add($sformatf("sup RAIL_STAT%0d (absent)", r), 16'h3200 + 16'(4 * r), '0, '0);
      end
    end
  endfunction

  // WINDOW 4
  // STATUS.LOADING follows every write and STATE.COUNT counts the last
  // window of each clock, so neither has a fixed value.
  function void add_clk();
    logic [31:0] cfg[4] = '{32'h03, 32'h05, 32'h07, 32'h01};
    int unsigned expect_count[4] = '{768, 384, 1600, 320};
    int unsigned fail_band[4] = '{38, 19, 80, 16};
    int unsigned drift_band[4] = '{15, 7, 32, 6};
    int unsigned ready[4] = '{1536, 512, 1536, 2048};
    int unsigned lock[4] = '{1024, 0, 1024, 0};
    add("clk CTRL", 16'h4000, 32'h0020_0080, 32'h833F_0FFF);
    add("clk STATUS", 16'h4004, 32'h0000_0004, '0, '0, 32'hFFFF_FFFD);
    add("clk RESULT", 16'h4008, '0, '0);
    for (int k = 0; k < 4; k++) begin
      logic [15:0] base;
      base = 16'h4020 + 16'(32 * k);
      if (k < nclk) begin
        add($sformatf("clk CFG%0d", k), base, cfg[k], 32'h0000_0037);
        add($sformatf("clk EXPECT%0d", k), base + 16'h4, expect_count[k], 32'h0000_7FFF);
        add($sformatf("clk BAND%0d", k), base + 16'h8, {16'(drift_band[k]), 16'(fail_band[k])},
            32'h0FFF_0FFF);
        add($sformatf("clk TIMEOUT%0d", k), base + 16'hC, {16'(lock[k]), 16'(ready[k])},
            32'h0FFF_0FFF);
        add($sformatf("clk STATE%0d", k), base + 16'h10, '0, '0, '0, 32'h0000_FFFF);
      end else begin
        add($sformatf("clk CFG%0d (absent)", k), base, '0, '0);
        add($sformatf("clk EXPECT%0d (absent)", k), base + 16'h4, '0, '0);
        add($sformatf("clk BAND%0d (absent)", k), base + 16'h8, '0, '0);
        add($sformatf("clk TIMEOUT%0d (absent)", k), base + 16'hC, '0, '0);
        add($sformatf("clk STATE%0d (absent)", k), base + 16'h10, '0, '0);
      end
    end
  endfunction

  // WINDOW 5
  function void add_mbist();
    logic [31:0] march_c[6] = '{
        32'h0002_1002, 32'h0000_200C, 32'h0000_2009, 32'h0001_200C, 32'h0001_2009, 32'h0002_1000
    };
    logic [31:0] mem_all;
    logic [31:0] weights;
    mem_all = 32'((64'd1 << nmem) - 1);
    weights = (nmem >= 8) ? 32'hFFFF_FFFF : 32'((64'd1 << (4 * nmem)) - 1);
    add("mbist CTRL", 16'h5000, 32'h0000_0050, 32'h0000_007F);
    add("mbist STATUS", 16'h5004, '0, '0);
    add("mbist RESULT", 16'h5008, '0, '0);
    add("mbist FAIL_MAP", 16'h500C, '0, '0);
    add("mbist MEM_EN", 16'h5010, mem_all, mem_all);
    add("mbist BUDGET", 16'h5014, 32'd4, 32'h0000_00FF);
    add("mbist WEIGHT0", 16'h5018, 32'h1111_1111 & weights, weights);
    if (nmem > 8) add("mbist WEIGHT1", 16'h501C, 32'h1111_1111, 32'hFFFF_FFFF);
    else add("mbist WEIGHT1 (absent)", 16'h501C, '0, '0);
    add("mbist PAUSE", 16'h5020, 32'h0000_0400, 32'h00FF_FFFF);
    add("mbist TR_MEM", 16'h5024, '0, 32'h0000_000F);
    add("mbist TR_ADDR", 16'h5028, '0, 32'h0000_0FFF);
    add("mbist TR_WORDS", 16'h502C, 32'h0000_1000, 32'h0000_1FFF);
    add("mbist TR_NEXT", 16'h5030, '0, '0);
    for (int e = 0; e < 8; e++)
      add($sformatf("mbist UCODE%0d", e), 16'h5040 + 16'(4 * e), (e < 6) ? march_c[e] : '0,
          32'h0003_7FFF);
    add("mbist LOG_STAT", 16'h5080, '0, '0);
    for (int i = 0; i < 16; i++) begin
      string names[4] = '{"LOG_INFO", "LOG_BITS0", "LOG_BITS1", "LOG_BITS2"};
      for (int w = 0; w < 4; w++) begin
        add($sformatf("mbist %s[%0d]", names[w], i), 16'h5100 + 16'(16 * i + 4 * w), '0, '0);
        regs[regs.size()-1].stale = 1'b1;
      end
    end
  endfunction

  // WINDOW 6
  function void add_lbist(mb_tlm_lbist tables);
    add("lbist STATUS", 16'h6000, '0, '0, 32'h0000_00F7);
    add("lbist SEG_MASK", 16'h6004, 32'h0000_03C3, 32'h0000_0FFF);
    add("lbist RUN_CFG", 16'h6008, 32'h0000_0001, 32'h0000_3FFF);
    add("lbist TIMEOUT", 16'h600C, 32'h001C_0000, 32'hFFFF_FFFF);
    add("lbist ISO_TIMEOUT", 16'h6010, 32'h0000_0100, 32'h0000_FFFF);
    add("lbist DOM_RST", 16'h6014, 32'h0000_000F, 32'h0000_001F);
    add("lbist RESULT", 16'h6018, '0, '0);
    for (int d = 0; d < ndom; d++)
      add($sformatf("lbist CHAIN_LEN%0d", d), 16'h6020 + 16'(4 * d), 32'd199, 32'h0000_00FF);
    for (int s = 0; s < 4; s++)
      add($sformatf("lbist SEG_DESC%0d", s), 16'h6030 + 16'(4 * s),
          {17'd0, 7'(tables.seg_count[s]), 2'd0, 6'(tables.seg_start[s])}, 32'h0000_7F3F);
    for (int d = 0; d < ndom; d++) add($sformatf("lbist LANE%0d", d), 16'h6040 + 16'(4 * d), '0, '0);
    for (int r = 0; r < LB_NREC; r++)
      add($sformatf("lbist RECORD%0d", r), 16'h6100 + 16'(4 * r), {6'd0, tables.rec[r]},
          32'h03FF_FFFF);
  endfunction

  // WINDOW 7
  // SIG reads end with an error while STATUS.DONE is clear, as after reset.
  function void add_pm(mb_tlm_lbist tables);
    logic [63:0] chains;
    chains = (nchain >= 64) ? '1 : (64'd1 << nchain) - 1;
    for (int e = 0; e < LB_NENTRY; e++)
      add($sformatf("pm SEED%0d", e), 16'h7000 + 16'(4 * e), tables.seed[e], 32'hFFFF_FFFF);
    for (int e = 0; e < LB_NENTRY; e++) begin
      add($sformatf("pm GOLDEN%0d low", e), 16'h7080 + 16'(8 * e), tables.golden[e][31:0], '1);
      add($sformatf("pm GOLDEN%0d high", e), 16'h7084 + 16'(8 * e), tables.golden[e][63:32], '1);
    end
    for (int i = 0; i < 4 * ndom; i++) begin
      add($sformatf("pm XMASK%0d low", i), 16'h7100 + 16'(8 * i), tables.xmask[i][31:0] & chains[31:0],
          chains[31:0]);
      add($sformatf("pm XMASK%0d high", i), 16'h7104 + 16'(8 * i),
          tables.xmask[i][63:32] & chains[63:32], chains[63:32]);
    end
    for (int d = 0; d < ndom; d++) begin
      add($sformatf("pm SIG%0d low", d), 16'h7180 + 16'(8 * d), '0, '0);
      regs[regs.size()-1].read_error = 1'b1;
      add($sformatf("pm SIG%0d high", d), 16'h7184 + 16'(8 * d), '0, '0);
      regs[regs.size()-1].read_error = 1'b1;
    end
  endfunction

  // WINDOW 8
  function void add_crc();
    add("crc IMG_BASE", 16'h8000, '0, 32'hFFFF_FFFF);
    add("crc IMG_LEN", 16'h8004, '0, 32'hFFFF_FFFF);
    add("crc IMG_RETRY", 16'h8008, 32'd2, 32'h0000_000F);
    add("crc IMG_STATUS", 16'h800C, '0, '0);
    add("crc IMG_CRC", 16'h8010, '0, '0);
    add("crc IMG_TRAILER", 16'h8014, '0, '0);
    add("crc IMG_ERR_ADDR", 16'h8018, '0, '0);
  endfunction

  // WINDOW 9
  function void add_rts();
    add("rts STATUS", 16'h9000, '0, '0);
    add("rts ITEM_EN", 16'h9004, 32'hFFFF_000F, 32'hFFFF_000F);
    add("rts MEM_WORDS", 16'h9008, 32'd256, 32'h0000_0FFF, '0, '1, REG_NOT_ZERO);
    add("rts PRESCALE", 16'h900C, 32'd95_999, 32'h00FF_FFFF);
    add("rts PERIOD", 16'h9010, 32'd1_000, 32'h0000_FFFF);
    add("rts LAST", 16'h9014, '0, '0);
    add("rts SLICES", 16'h9018, '0, '0);
    add("rts PREEMPTS", 16'h901C, '0, '0);
    add("rts COVERED", 16'h9020, '0, '0, 32'hFFFF_000F);
    add("rts LATE", 16'h9024, '0, '0);
    for (int d = 0; d < 4; d++) add($sformatf("rts DOM_STATE%0d", d), 16'h9040 + 16'(4 * d), '0, '0);
    for (int m = 0; m < 16; m++) add($sformatf("rts MEM_STATE%0d", m), 16'h9080 + 16'(4 * m), '0, '0);
    for (int i = 0; i < 32; i++) add($sformatf("rts AGE%0d", i), 16'h9100 + 16'(4 * i), '0, '0);
  endfunction

  // WINDOW 10
  // The solution file is on the power-on reset only.
  function void add_rep();
    add("rep CTRL", 16'hA000, 32'h0000_0001, 32'h0000_0003);
    add("rep STATUS", 16'hA004, '0, '0, 32'h0000_0007);
    add("rep STATE", 16'hA008, '0, (nmem == 16) ? 32'hFFFF_FFFF : 32'h0000_00FF);
    regs[regs.size()-1].retained = 1'b1;
    for (int m = 0; m < 16; m++) begin
      add($sformatf("rep ROWS%0d", m), 16'hA100 + 16'(8 * m), '0, (m < nmem) ? 32'h1FFF_1FFF : '0);
      regs[regs.size()-1].retained = 1'b1;
      add($sformatf("rep COLS%0d", m), 16'hA104 + 16'(8 * m), '0, (m < nmem) ? 32'h0000_FFFF : '0);
      regs[regs.size()-1].retained = 1'b1;
    end
  endfunction

  // window_mapped(w): the window has a unit in this build
  function bit window_mapped(int w);
    return w < 9 || (w == 9 && has_rts) || w == 10;
  endfunction

  // UNUSED OFFSETS
  // Gaps between registers, the last word of each window, and every
  // register's offset with bit 11 or bit 10 flipped, which no window uses.
  function void add_holes();
    logic [11:0] gaps[11][$];
    gaps[0] = '{12'h014, 12'h0FC, 12'h114, 12'h134, 12'h144, 12'h174};
    gaps[1] = '{12'h008, 12'h00C, 12'h024, 12'h02C, 12'h038};
    gaps[2] = '{12'h018, 12'h01C, 12'h028, 12'h03C, 12'h050};
    gaps[3] = '{12'h014, 12'h0FC, 12'h10C, 12'h180, 12'h220};
    gaps[4] = '{12'h00C, 12'h01C, 12'h034, 12'h03C, 12'h0A0};
    gaps[5] = '{12'h034, 12'h03C, 12'h060, 12'h084, 12'h200};
    gaps[6] = '{12'h01C, 12'h050, 12'h0FC, 12'h200};
    gaps[7] = '{12'h040, 12'h07C, 12'h1C0, 12'h200};
    gaps[8] = '{12'h01C, 12'h100};
    gaps[9] = '{12'h028, 12'h03C, 12'h050, 12'h0C0, 12'h180};
    gaps[10] = '{12'h00C, 12'h010, 12'h0FC, 12'h180, 12'h200};
    for (int w = 0; w < 11; w++) begin
      if (!window_mapped(w)) continue;
      for (int i = 0; i < gaps[w].size(); i++) holes.push_back(16'(w << 12) | 16'(gaps[w][i]));
      holes.push_back(16'(w << 12) | 16'hFFC);
    end
    foreach (regs[i]) begin
      holes.push_back(regs[i].addr ^ 16'h0800);
      holes.push_back(regs[i].addr ^ 16'h0400);
    end
  endfunction

endclass
