// POWER-ON BUDGET WITH THE WORST REPAIR FLOW
// Every memory has one bad cell and a stuck cell in its first spare row,
// so each is analyzed, repaired, retried and repaired again: four Marches
// per lane and four loads. The strap POST starts at the reset release, so
// the faults go in before it. The POST's own state lives in
// test_post_full.svh, which is compiled later and reached by name.
localparam longint unsigned REP_BUDGET = 2_500_000;

task automatic test_post_budget_repair();
  int unsigned spread;
  longint unsigned took;
  longint unsigned mem_took;
  longint unsigned mem_low;
  longint unsigned mem_high;
  longint unsigned clk_recorded;
  longint unsigned mem_recorded;
  logic [31:0] data;
  bit done;

  check(BUILD == 0 && CHAIN_LEN == 200, "the budget run needs the large build on 200-flop chains");
  full_prepare("reset", "ref1m", 1);
  check(tb_top.full_img.len == 32'h0010_0000, "the budget image must be 1 MiB");

  // faults and the model's flow, before the strap POST
  if (mem_model == null) mem_model = new(BUILD);
  mem_model.config_defaults();
  mem_model.rep_power_on();
  mem_clear_faults();
  for (int m = 0; m < MB_NMEM; m++) begin
    int row;
    row = (37 * m + 5) % 512;
    sram_rep_force(m, '0);
    rep_cell(m, (row << 3) + m % 8, 2 * m);
    rep_spare_row(m, 0, (m + 3) % 8, 63 - m, m % 2);
  end
  mem_model.run_destructive();
  mem_model.print_flow("budget_repair");
  check_eq("budget_repair: memories repaired in the model", mem_model.repaired_count, MB_NMEM);
  check_eq("budget_repair: loads in the model", mem_model.loads, 4);
  check_eq("budget_repair: Marches in the model", mem_model.marches, 4);
  mem_low = mem_model.run_ops() - mem_model.marches * REP_LANE * mb_tlm_pkg::MEM_GAP_CYCLES;
  mem_high = mem_model.run_ops() + mem_model.run_slack();
  figure("budget_repair_model_mem_low_cycles", mem_low);
  figure("budget_repair_model_mem_high_cycles", mem_high);

  rep_mark();
  power_on_reset(1'b1);
  post_en = 1'b0;
  full_program(1'b0);
  full_expect(1'b1, 1'b0, 1'b1);
  tb_top.full_model.status[MB_STG_MEM] = mem_model.status;
  tb_top.full_model.code[MB_STG_MEM] = mem_model.code;
  tb_top.full_model.item[MB_STG_MEM] = mem_model.item;
  tb_top.full_model.low[MB_STG_MEM] = 32'(mem_low);
  tb_top.full_model.high[MB_STG_MEM] = 32'(mem_high);
  spread = tb_top.full_model.apply(tlm);
  tlm.post();
  tb_top.full_model.raise(tlm, 5'b11111);
  mem_model.events(tlm);
  figure("budget_repair_model_low_cycles", tlm.post_min);
  figure("budget_repair_model_high_cycles", tlm.post_max + spread);

  // the times at which CLK and MEM recorded, from RUN.CUR_STAGE
  clk_recorded = 0;
  mem_recorded = 0;
  while (post_done !== 1'b1 && cycle - tb_top.full_release_cycle < REP_BUDGET + 200_000) begin
    rd(REG_RUN, data);
    if (data[16] === 1'b1 && int'(data[22:20]) > MB_STG_CLK && clk_recorded == 0) clk_recorded = cycle;
    if (data[16] === 1'b1 && int'(data[22:20]) > MB_STG_MEM && mem_recorded == 0) mem_recorded = cycle;
    clocks(64);
  end
  wait_post_done(REP_BUDGET + 200_000, done);
  check(done, "budget_repair: POST did not finish");
  post_done_cycle = full_done_at(tb_top.full_release_cycle);
  took = post_done_cycle - tb_top.full_release_cycle;
  figure("budget_repair", took);
  check(took < REP_BUDGET, $sformatf("budget_repair: POST took %0d cycles, target %0d", took,
                                     REP_BUDGET));
  mem_took = mem_recorded - clk_recorded;
  figure("budget_repair_mem_stage_cycles", mem_took);
  check(clk_recorded != 0 && mem_recorded != 0, "budget_repair: CLK and MEM records not seen");
  check(mem_took + 200 >= mem_low && mem_took <= mem_high + 200, $sformatf(
        "budget_repair: MEM took %0d cycles, model %0d to %0d", mem_took, mem_low, mem_high));
  check(mem_took < tlm.wdog[MB_STG_MEM], "budget_repair: MEM beyond its reset watchdog");
  clocks(8);
  full_check("budget_repair");
  check_eq("budget_repair: err_n_o", err_n, 1'b1);
  full_image_regs("budget_repair");
  rd_check(MBI_RESULT, mem_model.result_word(), '1, "budget_repair: MBIST RESULT");
  rep_check_file("budget_repair");
  rep_check_macros("budget_repair");
  check_eq("budget_repair: rep_upd_o pulses", rep_updates - rep_updates_base, mem_model.updates);
endtask
