localparam logic [15:0] STOP_IMG_TRAILER = 16'h8014;
localparam logic [15:0] STOP_IMG_ERR_ADDR = 16'h8018;
localparam int STOP_MEM_LIMIT = 100_000;

// A stop key while the image check runs beside the MEM stage
task automatic test_post_stop_img();
  logic [15:0] readonly[4] = '{FULL_IMG_STATUS, FULL_IMG_CRC, STOP_IMG_TRAILER, STOP_IMG_ERR_ADDR};
  logic [31:0] held[4];
  logic [31:0] data;
  bit done;

  power_on_reset();
  engines_setup();
  check(engine_present[MB_STG_MEM] && engine_present[MB_STG_IMG],
        "post_stop_img needs the memory and image engines");
  tlm.stg_en = 5'b10100;
  tlm.set_parent(MB_STG_MEM, MB_STG_NONE);
  tlm.set_parent(MB_STG_IMG, MB_STG_NONE);
  tlm.wdog[MB_STG_MEM] = STOP_MEM_LIMIT;
  seq_configure();

  post_start_key();
  clocks(300);
  rd(SEQ_STATUS, data);
  check(data[SEQ_ST_ACTIVE] === 1'b1, "POST not active");
  check_eq("seq STATUS.STAGE while MEM runs", data[10:8], MB_STG_MEM);
  rd(FULL_IMG_STATUS, data);
  check_eq("IMG_STATUS.BUSY while the image is read", data[0], 1'b1);

  // both running stages record the stop
  run_key(MB_TGT_POST, KEY_STOP);
  tlm.post(MB_STG_MEM, MB_CODE_ABORT_KEY);
  wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
  check(done, "stopped POST never finished");
  figure("stop_img_post_cycles", post_done_cycle - post_start_cycle);
  check(post_pass === 1'b0, "post_pass_o after a stopped POST");
  check_bank("stop in MEM and IMG");
  check_flt("stop in MEM and IMG");
  rd(FULL_IMG_STATUS, data);
  check_eq("IMG_STATUS.BUSY after the stop", data[0], 1'b0);
  check_eq("IMG_STATUS.DONE after the stop", data[1], 1'b1);
  check_eq("IMG_STATUS.STATUS after the stop", data[4:2], MB_ST_ABORTED);

  // the read-only registers of the image reader ignore writes
  foreach (readonly[i]) rd(readonly[i], held[i]);
  foreach (readonly[i]) wr(readonly[i], ~held[i]);
  foreach (readonly[i]) rd_check(readonly[i], held[i], '1, "image register after a write");
endtask
