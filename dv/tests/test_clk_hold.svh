localparam int HOLD_WINDOW = 4000;  // clk_ref cycles between commit boundaries
localparam int HOLD_STOP_DELAY = 64;  // key to stop, in clk_ref cycles

// A stop key while the core holds the CLK stage's start for a pending commit
task automatic test_clk_held_stop();
  logic [31:0] data;

  // a long window, so that a commit staged now waits thousands of cycles
  clkm_reset(1'b1);
  clk_model.window = HOLD_WINDOW;
  clkm_program();
  ref_clocks(2 * 128 + 8);
  clkm_plan_sources();

  // one word staged again just before the start holds it in the core
  wr(clkm_reg(CLKM_EXPECT0, 0), clk_model.expect_word(0));
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  ref_clocks(HOLD_STOP_DELAY);
  @(posedge clk);
  rd(CLKM_STATUS, data);
  check_eq("held start: clock STATUS.BUSY", data[0], 1'b1);
  for (int k = 0; k < clk_model.nclk; k++)
    rd_check(clkm_reg(CLKM_STATE0, k), 32'(clk_model.ST_OFF), 32'h7, $sformatf(
             "held start: STATE%0d", k));

  run_key(MB_TGT_POST, KEY_STOP);
  tlm.post(MB_STG_CLK, MB_CODE_ABORT_KEY);
  clkm_post_wait("held stop", 20_000);
  check_bank("held stop");
  clk_model.result = mb_tlm_pkg::record(MB_ST_ABORTED, MB_UNIT_CLK, MB_CODE_NONE, 8'd0);
  clkm_check_registers("held stop");
  clkm_check_faults("held stop");
  rd(SEQ_OWNER, data);
  check_eq("held stop: OWNER", data, 32'h0);

  // the reference window again, and a stage that passes with it
  clk_model.window = 128;
  clkm_program();
  @(posedge clk);
  clkm_post_start(CLKM_STG_CLK);
  clkm_model_plain();
  clk_model.run(8_192);
  clkm_post_predict();
  clkm_post_wait("after the held stop", 300_000);
  check_eq("after the held stop: post_pass_o", post_pass, 1'b1);
  check_bank("after the held stop");
  clkm_check_registers("after the held stop");
  clkm_check_faults("after the held stop");
endtask
