// REGISTER MAP OF EVERY WINDOW
mb_tlm_pkg::mb_tlm_regs reg_map;
logic [31:0] reg_value[$];  // value each register of reg_map holds now

// The tables of windows 6 and 7 reset to the program of the reference
// 200-flop case, whatever chain length the testbench has.
task automatic regs_setup();
  mb_tlm_pkg::mb_tlm_lbist tables;
  string error;
  bit loaded;
  string path;
  path = lbt_case_path((BUILD == 1) ? "reset_small_l200" : "reset_l200");
  tables = new(BUILD);
  loaded = tables.load_case(path, error);
  check(loaded, $sformatf("reset tables from %s: %s", path, error));
  reg_map = new(BUILD, tables);
  reg_value.delete();
  foreach (reg_map.regs[i]) reg_value.push_back(reg_map.regs[i].reset);
  figure("registers_in_map", reg_map.regs.size());
  figure("unused_offsets_in_map", reg_map.holes.size());
endtask

// regs_read(i, what): reads register i and compares its known bits
task automatic regs_read(input int i, input string what);
  mb_tlm_pkg::reg_desc_t desc;
  logic [31:0] data;
  logic err;
  desc = reg_map.regs[i];
  apb.read(desc.addr, data, err);
  tb_checks++;
  if (desc.read_error) begin
    if (err !== 1'b1 || data !== '0)
      fail($sformatf("%s: %s (0x%04h) read 0x%08h with PSLVERR %b, expected zero with PSLVERR",
                     what, desc.name, desc.addr, data, err));
    return;
  end
  if (err !== 1'b0) fail($sformatf("%s: %s (0x%04h) read with PSLVERR", what, desc.name, desc.addr));
  if ((data & desc.known) !== (reg_value[i] & desc.known))
    fail($sformatf("%s: %s (0x%04h) reads 0x%08h, expected 0x%08h (bits 0x%08h compared)", what,
                   desc.name, desc.addr, data, reg_value[i], desc.known));
endtask

task automatic regs_read_all(input string what);
  foreach (reg_map.regs[i]) regs_read(i, what);
endtask

// regs_write(i, value): privileged full-word write, and the model follows
task automatic regs_write(input int i, input logic [31:0] value);
  mb_tlm_pkg::reg_desc_t desc;
  logic err;
  desc = reg_map.regs[i];
  apb.write_err(desc.addr, value, PROT_PRIV, err);
  check(err === 1'b0, $sformatf("write of %s (0x%04h): PSLVERR", desc.name, desc.addr));
  if (desc.writable != 0) reg_value[i] = reg_map.stored(desc, value);
endtask

// Contents without a reset value are taken as read, once.
task automatic regs_take_stale();
  logic [31:0] data;
  logic err;
  foreach (reg_map.regs[i]) begin
    if (reg_map.regs[i].stale) begin
      apb.read(reg_map.regs[i].addr, data, err);
      reg_value[i] = data;
    end
  end
endtask

// Unused offsets read zero without an error and keep nothing.
task automatic regs_holes(input string what);
  logic [31:0] data;
  logic err;
  foreach (reg_map.holes[h]) begin
    apb.write_err(reg_map.holes[h], 32'hFFFF_FFFF, PROT_PRIV, err);
    check(err === 1'b0, $sformatf("%s: write of unused offset 0x%04h with PSLVERR", what,
                                  reg_map.holes[h]));
    apb.read(reg_map.holes[h], data, err);
    check(err === 1'b0 && data === '0, $sformatf(
          "%s: unused offset 0x%04h read 0x%08h with PSLVERR %b", what, reg_map.holes[h], data, err));
  end
endtask

// Unmapped windows give PSLVERR both ways, read zero and alias no window.
task automatic regs_unmapped(input string what);
  logic [31:0] data;
  logic err;
  for (int w = reg_map.first_unmapped; w < 16; w++) begin
    if (reg_map.window_mapped(w)) continue;
    foreach (reg_map.regs[i]) begin
      logic [15:0] addr;
      if (reg_map.regs[i].writable == 0) continue;
      addr = 16'(w << 12) | (reg_map.regs[i].addr & 16'h0FFF);
      if (addr[15:12] != 4'(w)) continue;
      apb.write_err(addr, ~reg_value[i], PROT_PRIV, err);
      check(err === 1'b1, $sformatf("%s: write to unmapped 0x%04h without PSLVERR", what, addr));
      apb.read(addr, data, err);
      check(err === 1'b1 && data === '0, $sformatf(
            "%s: unmapped 0x%04h read 0x%08h with PSLVERR %b", what, addr, data, err));
      break;
    end
  end
endtask

// RESET VALUES, UNUSED OFFSETS AND UNMAPPED WINDOWS
task automatic test_regs_reset();
  power_on_reset();
  regs_setup();
  clocks(200);
  regs_take_stale();
  regs_read_all("after the power-on reset");

  regs_holes("unused offsets");
  regs_unmapped("unmapped windows");
  regs_read_all("after writes to unused offsets and unmapped windows");

  // every writable field back to its reset value on a warm reset
  foreach (reg_map.regs[i]) begin
    if (reg_map.regs[i].writable != 0) regs_write(i, ~reg_map.regs[i].reset);
  end
  regs_read_all("written with the inverted reset values");
  warm_reset(6, 200);
  foreach (reg_map.regs[i]) reg_value[i] = (reg_map.regs[i].stale || reg_map.regs[i].retained) ?
      reg_value[i] : reg_map.regs[i].reset;
  regs_read_all("after a warm reset");

  check_flt("end of regs_reset");
  check(irq === 1'b0, "irq_o high after the register sweeps");
endtask

// WALKING ONES AND ZEROS
// Every writable register takes a one and a zero walked through all 32
// bits, so stuck, shorted and reserved bits show. Read-only and
// write-one-to-clear registers take all ones and all zeros.
task automatic test_regs_walk();
  logic [31:0] unique_value;
  int unsigned walked;

  power_on_reset();
  regs_setup();
  clocks(200);
  regs_take_stale();
  walked = 0;

  foreach (reg_map.regs[i]) begin
    mb_tlm_pkg::reg_desc_t desc;
    desc = reg_map.regs[i];
    if (desc.writable != 0) begin
      for (int b = 0; b < 32; b++) begin
        regs_write(i, 32'h1 << b);
        regs_read(i, $sformatf("walking one, bit %0d", b));
      end
      for (int b = 0; b < 32; b++) begin
        regs_write(i, ~(32'h1 << b));
        regs_read(i, $sformatf("walking zero, bit %0d", b));
      end
      regs_write(i, desc.reset);
      regs_read(i, "reset value written back");
      walked++;
    end else begin
      regs_write(i, 32'hFFFF_FFFF);
      regs_read(i, "read-only after writing ones");
      regs_write(i, 32'h0000_0000);
      regs_read(i, "read-only after writing zeros");
    end
  end
  figure("registers_walked", walked);

  // a value of its own in every writable register, read back after all
  // are written, so two registers that share flops show
  foreach (reg_map.regs[i]) begin
    if (reg_map.regs[i].writable == 0) continue;
    unique_value = {reg_map.regs[i].addr, ~reg_map.regs[i].addr} ^ 32'(i * 32'h9E37_79B9);
    // a key field gets a stop, which finds nothing to stop
    if (reg_map.regs[i].addr == REG_RUN_CTRL || reg_map.regs[i].addr == REG_SELFCHK)
      unique_value[3:0] = KEY_STOP;
    regs_write(i, unique_value);
  end
  regs_read_all("a value of its own in every register");

  check_flt("end of regs_walk");
  check(err_n === 1'b1, "err_n_o low after the register sweeps");
  check(irq === 1'b0, "irq_o high after the register sweeps");
endtask

// EVENT BITS OF WINDOW 0 AND THEIR INTERRUPT ENABLES
// Every event bit is set by its own run, each enable alone raises irq_o
// for its bit only, and the bits clear one at a time.
task automatic test_regs_status_irq();
  logic err;
  logic [7:0] remaining;

  power_on_reset();
  engines_setup();
  rd_check(REG_STATUS, 32'h0, '1, "STATUS after reset");

  // level bits while a POST and a software run are busy
  wr(SEQ_STG_EN, 32'h0000_0010);
  wr(SEQ_WDOG0 + 16'(4 * MB_STG_IMG), 32'd2_000);
  post_start_key();
  clocks(20);
  rd_check(REG_STATUS, 32'h1 << ST_POST_BUSY, 32'h000F_0000, "STATUS.POST_BUSY in a POST");
  wr(REG_STATUS, 32'h000F_0000);
  rd_check(REG_STATUS, 32'h1 << ST_POST_BUSY, 32'h000F_0000, "POST_BUSY after writing ones");
  run_key(MB_TGT_POST, KEY_STOP);
  wait_seq_idle(3_000, "stopped POST");
  wr(REG_STATUS, 32'h0000_00FF);
  run_key(MB_TGT_IMG);
  clocks(20);
  rd_check(REG_STATUS, 32'h1 << ST_SW_BUSY, 32'h000F_0000, "STATUS.SW_BUSY in an IMG run");

  // BUSY_REFUSED, then SW_DONE and SW_FAIL from the stopped run
  run_key(MB_TGT_IMG);
  clocks(4);
  run_key(MB_TGT_IMG, KEY_STOP);
  clocks(60);
  rd_check(REG_STATUS, 32'h0000_004C, '1, "refused and stopped IMG runs");

  // POST_DONE and POST_FAIL from a SUP stage without an entry
  wr(SUP_ORDER_REG, 32'h0);
  wr(SEQ_STG_EN, 32'h0000_0001);
  post_start_key();
  clocks(60);
  rd_check(REG_STATUS, 32'h0000_004F, '1, "failed POST");

  // CHK_DONE and CHK_FAIL from a self-check with fault insertion
  wr(REG_SELFCHK, {27'd0, 1'b1, MB_KEY_START});
  clocks(80);
  rd_check(REG_STATUS, 32'h0000_007F, '1, "failed self-check");

  // ACCESS_ERR
  apb.write_err(REG_IRQ_EN, 32'h0000_00FF, PROT_USER, err);
  rd_check(REG_STATUS, 32'h0000_00FF, '1, "every event bit set");
  rd_check(REG_IRQ_EN, 32'h0, '1, "IRQ_EN after an unprivileged write");

  // each enable alone; the fault collector's enables stay clear
  wr(FLT_IRQ_EN, 32'h0);
  clocks(2);
  check(irq === 1'b0, "irq_o high with every enable clear");
  for (int b = 0; b < 8; b++) begin
    wr(REG_IRQ_EN, 32'h1 << b);
    clocks(2);
    check(irq === 1'b1, $sformatf("irq_o low with STATUS bit %0d enabled", b));
  end
  wr(REG_IRQ_EN, 32'h0);
  clocks(2);
  check(irq === 1'b0, "irq_o high after IRQ_EN cleared");

  // one clear at a time, with every bit enabled
  wr(REG_IRQ_EN, 32'h0000_00FF);
  remaining = 8'hFF;
  for (int b = 0; b < 8; b++) begin
    wr(REG_STATUS, 32'h1 << b);
    remaining[b] = 1'b0;
    rd_check(REG_STATUS, {24'd0, remaining}, 32'h0000_00FF, $sformatf("STATUS after clearing bit %0d",
             b));
    check(irq === (remaining != 0), $sformatf("irq_o %b after clearing bit %0d", irq, b));
    wr(REG_IRQ_EN, {24'd0, ~remaining});
    clocks(2);
    check(irq === 1'b0, $sformatf("irq_o high with only the cleared bits 0 to %0d enabled", b));
    wr(REG_IRQ_EN, 32'h0000_00FF);
  end
  clocks(2);
  check(irq === 1'b0, "irq_o high with every event bit clear");
endtask

// READ-ONLY REGISTERS HOLDING RESULTS
// After runs that leave results in every unit, each read-only register
// keeps its value through a write of its complement and a write of zero.
// CNT_CLR and the log clear act on a write, so those two are left out.
task automatic test_regs_ro_results();
  logic [31:0] data;
  logic [31:0] kept;
  int unsigned nonzero;
  bit done;

  power_on_reset();
  regs_setup();
  engines_setup();
  wr(FLT_MIN_ACT, 32'd16);
  wr(16'hA000, 32'h0);  // the March run below skips its only memory, with no load

  // a passing image run
  ahb.poke(32'h1000, 32'h0);
  ahb.poke(32'h1004, 32'h2144_DF1C);
  wr(IMG_BASE_REG, 32'h1000);
  wr(IMG_LEN_REG, 32'd8);
  run_key(MB_TGT_IMG);
  clocks(60);

  // a memory over the budget, a logic run without a domain
  wr(COV_MB_MEM_EN, 32'h1 << 3);
  wr(COV_MB_WEIGHT0, 32'h0000_9111);
  run_key(MB_TGT_MBIST);
  clocks(200);
  wr(LBT_RUN_CFG, 32'h0);
  run_key(MB_TGT_LBIST);
  clocks(60);

  // a POST whose SUP stage has no entry, then one stopped in MEM
  wr(SUP_ORDER_REG, 32'h0);
  wr(SEQ_STG_EN, 32'h0000_0001);
  post_start_key();
  wait_post_done(200, done);
  check(done, "POST without a supply entry did not finish");
  wr(SEQ_STG_EN, 32'h0000_0004);
  post_start_key();
  clocks(40);
  run_key(MB_TGT_POST, KEY_STOP);
  wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
  check(done, "stopped POST did not finish");
  clocks(20);

  nonzero = 0;
  foreach (reg_map.regs[i]) begin
    mb_tlm_pkg::reg_desc_t desc;
    logic err;
    desc = reg_map.regs[i];
    if (desc.writable != 0 || desc.w1c != 0 || desc.read_error) continue;
    if (desc.addr == FLT_CTRL || desc.addr == COV_MB_LOG_STAT) continue;
    apb.read(desc.addr, kept, err);
    if ((kept & desc.known) != 0) nonzero++;
    apb.write_err(desc.addr, ~kept, PROT_PRIV, err);
    check(err === 1'b0, $sformatf("write of %s: PSLVERR", desc.name));
    rd(desc.addr, data);
    check_eq($sformatf("%s after writing its complement", desc.name), data & desc.known,
             kept & desc.known);
    apb.write_err(desc.addr, 32'h0, PROT_PRIV, err);
    rd(desc.addr, data);
    check_eq($sformatf("%s after writing zero", desc.name), data & desc.known, kept & desc.known);
  end
  figure("read_only_registers_nonzero", nonzero);
  check(nonzero >= 20, $sformatf("only %0d read-only registers held a result", nonzero));
endtask
