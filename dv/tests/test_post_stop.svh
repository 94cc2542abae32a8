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

// IMAGE CHECK ENDING AS THE STOP ARRIVES
localparam int STOP_SWEEP_BEFORE = 32;  // stop offsets before the calibrated end of the image, two bursts
localparam int STOP_SWEEP_AFTER = 3;
localparam int STOP_IMG_WORDS = 64;
localparam logic [31:0] STOP_IMG_TRAILER_VALUE = 32'hA663_59F1;  // CRC-32 of 252 zero bytes

// A 256-byte image of zeros that passes, read beside a long MEM stage
task automatic post_stop_short_image();
  power_on_reset();
  engines_setup();
  for (int w = 0; w < STOP_IMG_WORDS - 1; w++) ahb.poke(32'(4 * w), 32'h0);
  ahb.poke(32'(4 * (STOP_IMG_WORDS - 1)), STOP_IMG_TRAILER_VALUE);
  wr(FULL_IMG_BASE, 32'h0);
  wr(FULL_IMG_LEN, 32'(4 * STOP_IMG_WORDS));
  tlm.set_engine(MB_STG_IMG, MB_ST_PASS, MB_UNIT_CRC, MB_CODE_NONE, 8'd0, 100);
  tlm.stg_en = 5'b10100;
  tlm.set_parent(MB_STG_MEM, MB_STG_NONE);
  tlm.set_parent(MB_STG_IMG, MB_STG_NONE);
  tlm.wdog[MB_STG_MEM] = STOP_MEM_LIMIT;
  seq_configure();
endtask

// A stop key swept across the end of the image check
task automatic test_post_stop_img_end();
  logic [31:0] data;
  longint unsigned key;
  int finish;
  int kept;
  int aborted;
  bit done;

  // the end of the image without a stop, as seen by polling
  post_stop_short_image();
  post_start_key();
  key = cycle;
  do rd(FULL_IMG_STATUS, data); while (data[1] !== 1'b1 && cycle - key < 2000);
  check_eq("calibration: IMG_STATUS.DONE", data[1], 1'b1);
  finish = int'(cycle - key);
  figure("short_image_key_to_done_seen", finish);
  run_key(MB_TGT_POST, KEY_STOP);
  tlm.post(MB_STG_MEM, MB_CODE_ABORT_KEY, 1'b1);
  wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
  check(done, "calibration POST did not stop");
  check_bank("calibration");

  // Each stop keeps the image's own result or records ABORTED, as IMG_STATUS tells.
  kept = 0;
  aborted = 0;
  for (int offset = (finish > STOP_SWEEP_BEFORE) ? finish - STOP_SWEEP_BEFORE : 0;
       offset <= finish + STOP_SWEEP_AFTER; offset++) begin
    string what;
    bit finished;
    what = $sformatf("stop %0d cycles after the key", offset);
    post_stop_short_image();
    post_start_key();
    key = cycle;
    while (cycle - key < longint'(offset)) @(posedge clk);
    run_key(MB_TGT_POST, KEY_STOP);
    wait_post_done(mb_tlm_pkg::ABORT_TIMEOUT + 200, done);
    check(done, {what, ": POST did not stop"});
    rd(FULL_IMG_STATUS, data);
    check(data[4:2] == MB_ST_PASS || data[4:2] == MB_ST_ABORTED, $sformatf(
          "%s: IMG_STATUS.STATUS %0d", what, data[4:2]));
    finished = (data[4:2] == MB_ST_PASS);
    if (finished) kept++;
    else aborted++;
    tlm.post(MB_STG_MEM, MB_CODE_ABORT_KEY, finished);
    check_bank(what);
    check_flt(what);
  end
  figure("stops_with_image_result", kept);
  figure("stops_with_image_aborted", aborted);
  check(kept != 0 && aborted != 0, "the stops did not straddle the end of the image");
endtask
