// A program whose reads expect the other background, so that every read miscompares
task automatic test_mem_log_saturate();
  bit w[6];
  bit inv[6];

  mem_begin();
  mem_model.ucode_sel = 1'b1;
  mem_model.mem_en = 16'h0003;

  // up (w1, r0 x5), then up (r0 x6): eleven failing reads at every word
  w = '{1, 0, 0, 0, 0, 0};
  inv = '{1, 0, 0, 0, 0, 0};
  mem_model.ucode[0] = mb_tlm_pkg::mem_element(w, inv, 6, 0);
  w = '{0, 0, 0, 0, 0, 0};
  inv = '{0, 0, 0, 0, 0, 0};
  mem_model.ucode[1] = mb_tlm_pkg::mem_element(w, inv, 6, 0);
  for (int e = 2; e < 8; e++) mem_model.ucode[e] = '0;
  mem_model.ucode_len = 1;
  mem_write_config();
  mem_fill(0, '0);
  mem_fill(1, '0);
  mem_model.run_destructive();
  figure("saturate_model_overflow", mem_model.overflow);
  check(mem_model.overflow > 32'hFFFF, "model: the program loses fewer than 65,536 miscompares");

  mem_sw_run("saturate");
  mem_check_result("saturate");
  rd_check(MBI_LOG_STAT, 32'hFFFF_0010, '1, "LOG_STAT saturated with a full log");

  // the clear takes the count and the saturated overflow back to zero
  wr(MBI_LOG_STAT, 32'h0000_0100);
  rd_check(MBI_LOG_STAT, 32'h0, '1, "LOG_STAT after the clear");
endtask
