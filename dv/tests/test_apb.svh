// SMOKE
task automatic test_smoke();
  power_on_reset();
  rd_check(REG_ID, {ID_VALUE_HIGH[31:8], 8'(BUILD)}, '1, "ID");
  check(err_n === 1'b1, "err_n_o low after a clean power-on reset");
  check(irq === 1'b0, "irq_o high after reset");
  check(post_done === 1'b0, "post_done_o high after reset without the strap");
  check_bank("after reset");
  check_flt("after reset");
endtask

// APB PROTOCOL
task automatic test_apb_protocol();
  logic [31:0] data;
  logic err;
  int unsigned unmapped_from;

  power_on_reset();
  engines_setup();

  // reads need no privilege, one wait state, writes none
  apb.read(REG_ID, data, err, PROT_USER);
  check(!err, "unprivileged read of ID returned PSLVERR");
  check_eq("ID", data, {ID_VALUE_HIGH[31:8], 8'(BUILD)});
  figure("apb_read_cycles", apb.last_cycles);
  wr(SEQ_WDOG0, 32'h0012_3456);
  figure("apb_write_cycles", apb.last_cycles);
  rd_check(SEQ_WDOG0, 32'h0012_3456, '1, "WDOG0 after a privileged write");

  // back-to-back transfers with no idle cycle between them
  for (int i = 0; i < 4; i++) begin
    wr(SEQ_WDOG0 + 16'(4 * (i + 1)), 32'(24'h10_0000 + i));
    rd_check(SEQ_WDOG0 + 16'(4 * (i + 1)), 32'(24'h10_0000 + i), '1, "back-to-back read");
  end
  for (int i = 0; i < 4; i++) rd_check(SEQ_WDOG0 + 16'(4 * (i + 1)), 32'(24'h10_0000 + i));

  // unprivileged write changes nothing and raises the access fault
  apb.write_err(SEQ_WDOG0, 32'h0000_0777, PROT_USER, err);
  check(err === 1'b1, "unprivileged write without PSLVERR");
  tlm.flt_event(MB_SRC_ACCESS, MB_CODE_ACCESS, 8'(MB_WIN_SEQ));
  rd_check(SEQ_WDOG0, 32'h0012_3456, '1, "WDOG0 after an unprivileged write");
  rd_check(REG_STATUS, 32'h1 << ST_ACCESS_ERR, 32'h0000_00FF, "STATUS.ACCESS_ERR");
  check_flt("unprivileged write");

  // unprivileged write to window 0, other privilege bits set
  apb.write_err(REG_IRQ_EN, 32'h0000_00FF, 3'b110, err);
  check(err === 1'b1, "write with PPROT 3'b110 without PSLVERR");
  tlm.flt_event(MB_SRC_ACCESS, MB_CODE_ACCESS, 8'(MB_WIN_REG));
  rd_check(REG_IRQ_EN, 32'h0, '1, "IRQ_EN after an unprivileged write");
  check_flt("second unprivileged write");

  // partial strobes give PSLVERR and no access fault
  for (int strb = 0; strb < 15; strb++) begin
    apb.write_strb(SEQ_WDOG0, 32'h00AB_CDEF, 4'(strb), PROT_PRIV, err);
    check(err === 1'b1, $sformatf("write with PSTRB %b without PSLVERR", 4'(strb)));
  end
  rd_check(SEQ_WDOG0, 32'h0012_3456, '1, "WDOG0 after partial-strobe writes");
  check_flt("partial strobes");

  // unmapped windows give PSLVERR both ways and read zero
  unmapped_from = MB_HAS_RTS ? 10 : 9;
  for (int w = unmapped_from; w < 16; w++) begin
    if (w == MB_WIN_REP) continue;
    apb.read(16'(w << 12), data, err);
    check(err === 1'b1, $sformatf("read of unmapped window %0d without PSLVERR", w));
    check_eq($sformatf("read data of unmapped window %0d", w), data, 32'h0);
    apb.write_err(16'(w << 12) | 16'h0010, 32'hFFFF_FFFF, PROT_PRIV, err);
    check(err === 1'b1, $sformatf("write to unmapped window %0d without PSLVERR", w));
  end
  check_flt("unmapped windows");

  // an unprivileged write to an unmapped window is still an access fault
  apb.write_err(16'hF000, 32'h1, PROT_USER, err);
  check(err === 1'b1, "unprivileged write to window 15 without PSLVERR");
  tlm.flt_event(MB_SRC_ACCESS, MB_CODE_ACCESS, 8'd15);
  check_flt("unprivileged write to window 15");

  // offsets a window does not implement read zero without an error
  rd_check(16'h0FFC, 32'h0, '1, "unimplemented offset in window 0");
  rd_check(16'h1FFC, 32'h0, '1, "unimplemented offset in window 1");
  rd_check(16'h2FFC, 32'h0, '1, "unimplemented offset in window 2");
  wr(16'h1FFC, 32'hFFFF_FFFF);

  // W1C of the access status bits
  wr(REG_STATUS, 32'h1 << ST_ACCESS_ERR);
  rd_check(REG_STATUS, 32'h0, 32'h0000_00FF, "STATUS after W1C");
  wr(FLT_STATUS, 32'h1 << MB_SRC_ACCESS);
  tlm.flt_clear(16'h1 << MB_SRC_ACCESS);
  check_flt("after W1C");
  check(err_n === 1'b1, "err_n_o asserted by non-fatal access faults");
endtask
