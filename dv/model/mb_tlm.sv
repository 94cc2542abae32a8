package mb_tlm_pkg;

  `include "mb_defs.vh"

  localparam int NSTG = MB_NUM_STAGES;
  localparam int ABORT_TIMEOUT = 1024;  // engine abort answer limit of the sequencer
  localparam int STAGE_SLACK = 16;  // decision and handshake cycles allowed per stage

  // RECORD LAYOUTS
  function automatic logic [31:0] record(input logic [2:0] status, input logic [3:0] unit,
                                         input logic [7:0] code, input logic [7:0] item);
    return {8'h00, item, code, unit, 1'b0, status};
  endfunction

  function automatic logic [31:0] first_record(input int stage, input logic [31:0] rec);
    return {1'b1, 7'h00, rec[23:16], rec[15:8], rec[7:4], 1'b0, 3'(stage)};
  endfunction

  function automatic logic [31:0] abort_record(input int run, input int stage,
                                               input logic [7:0] code);
    return {1'b1, 4'h0, 3'(stage), code, 16'(run)};
  endfunction

  // SOFTWARE PORTS
  // RUN.PORT and PREV_RUN.PORT take the port of the POST; STATUS.SW_PORT is
  // 0 for APB and 1 for JTAG.
  localparam logic [1:0] PORT_STRAP = 2'd0;
  localparam logic [1:0] PORT_APB = 2'd1;
  localparam logic [1:0] PORT_JTAG = 2'd2;

  function automatic logic [31:0] port_field(input logic [1:0] port);
    return {6'd0, port, 24'd0};
  endfunction

  // POST KEY AGAINST A WARM RESET
  localparam int KEY_TO_REQUEST = 2;  // APB setup to the run request at mb_seq
  localparam int REQUEST_TO_BEGIN = 1;  // run request to the start of the test in the bank
  localparam int RST_TO_FREEZE = 3;  // rst_n low to the first frozen cycle: two synchronizer flops, then the freeze flop
  localparam int KEY_TO_ABORT = 2;  // stop key's access cycle to the first abort cycle of a software run
  localparam int KEY_TO_POST_ABORT = 3;  // the same for the engines of a POST, which takes the stop first

  typedef enum int {
    POST_KEY_TAKEN,    // recorded, then recovered
    POST_KEY_DROPPED,  // no trace in the bank
    POST_KEY_REFUSED   // served after the reset, before the strap is sampled
  } post_key_t;

  // post_key_fate(lead): a POST key set up lead cycles before the first
  // frozen cycle. The freeze wins unless the bank begins the test before it.
  function automatic post_key_t post_key_fate(input int lead);
    if (lead <= 0) return POST_KEY_REFUSED;
    if (KEY_TO_REQUEST + REQUEST_TO_BEGIN < lead) return POST_KEY_TAKEN;
    return POST_KEY_DROPPED;
  endfunction

  function automatic string status_name(input logic [2:0] status);
    case (status)
      MB_ST_NOT_RUN: return "NOT_RUN";
      MB_ST_PASS: return "PASS";
      MB_ST_FAIL: return "FAIL";
      MB_ST_DEGRADED: return "DEGRADED";
      MB_ST_SKIPPED: return "SKIPPED";
      MB_ST_ABORTED: return "ABORTED";
      default: return "?";
    endcase
  endfunction

  function automatic string record_text(input logic [31:0] rec);
    return $sformatf("%s unit %0d code 0x%02h item %0d", status_name(rec[2:0]), rec[7:4], rec[15:8],
                     rec[23:16]);
  endfunction

  // Engine behaviour seen by the sequencer. A missing engine never answers,
  // neither start nor abort.
  typedef struct {
    bit          present;
    logic [2:0]  status;
    logic [3:0]  unit;
    logic [7:0]  code;
    logic [7:0]  item;
    int unsigned cycles;   // start to done
  } engine_t;

  class mb_tlm;
    int                 build;

    // SEQUENCER CONFIGURATION
    bit          [ 4:0] stg_en;
    int                 parent                                                   [      NSTG];
    int unsigned        wdog                                                     [      NSTG];
    engine_t            engine                                                   [      NSTG];

    // RESULT BANK
    int unsigned        run_number;
    logic        [31:0] stage_rec                                                [      NSTG];
    int unsigned        prev_number;
    logic        [31:0] prev_rec                                                 [      NSTG];
    logic        [31:0] first;
    logic        [31:0] first_before_run;  // FIRST at the start of the latest POST
    logic        [31:0] abort;
    logic        [31:0] pend;
    bit                 run_active;
    int                 cleared_below;  // stages of this run recorded before a bank clear
    logic        [ 1:0] run_port;
    logic        [ 1:0] prev_port;
    logic        [ 1:0] start_port;  // port of the next POST the bank begins
    bit                 sw_port;  // STATUS.SW_PORT

    // FAULT COLLECTOR AND STATUS
    logic        [15:0] flt_status;
    int unsigned        flt_count                                                [MB_NUM_SRC];
    logic        [31:0] flt_first;
    logic        [ 7:0] reg_status;
    bit                 post_done;
    bit                 post_pass;

    // PREDICTED TIMING, clk cycles from the POST start request
    int unsigned        rec_time_min                                             [      NSTG];
    int unsigned        rec_time_max                                             [      NSTG];
    int unsigned        fail_time                                                [      NSTG];
    int unsigned        post_min;
    int unsigned        post_max;
    bit                 hangs;  // a stage waits for an engine that never answers

    // HUNG ENGINES, indexed by MB_ENG_* (the same number as the stage)
    bit                 eng_stuck                                                [      NSTG];  // ignores its abort
    bit                 eng_hung                                                 [      NSTG];  // busy past the abort limit

    function new(int build_sel = 0);
      build = build_sel;
      power_on_reset();
    endfunction

    // power_on_reset(): every register, the bank and the fault collector
    function void power_on_reset();
      run_number  = 0;
      prev_number = 0;
      foreach (stage_rec[s]) begin
        stage_rec[s] = '0;
        prev_rec[s]  = '0;
      end
      first      = '0;
      first_before_run = '0;
      abort      = '0;
      pend       = '0;
      run_active = 1'b0;
      cleared_below = 0;
      run_port   = PORT_STRAP;
      prev_port  = PORT_STRAP;
      start_port = PORT_STRAP;
      sw_port    = 1'b0;
      flt_status = '0;
      foreach (flt_count[i]) flt_count[i] = 0;
      flt_first = '0;
      config_defaults();
      reg_status = '0;
      post_done  = 1'b0;
      post_pass  = 1'b0;
      foreach (eng_hung[e]) begin
        eng_hung[e]  = 1'b0;
        eng_stuck[e] = 1'b0;
      end
    endfunction

    // warm_reset(): software registers back to reset, the bank recovers an interrupted POST
    function void warm_reset();
      config_defaults();
      start_port = PORT_STRAP;
      sw_port = 1'b0;
      reg_status = '0;
      post_done  = 1'b0;
      post_pass  = 1'b0;
      flt_status = flt_status & MB_SRC_FATAL;
      foreach (flt_count[i]) flt_count[i] = 0;
      flt_first = '0;
      if (run_active) begin
        int lowest;
        lowest = lowest_unrecorded();
        if (pend[31]) begin
          stage_rec[MB_STG_IMG] = {8'h00, pend[23:0]};
          pend = '0;
        end
        foreach (stage_rec[s]) begin
          if (stage_rec[s][2:0] == MB_ST_NOT_RUN) begin
            stage_rec[s] = record(MB_ST_ABORTED, MB_UNIT_SEQ, MB_CODE_ABORT_RESET, 8'd0);
          end
        end
        abort = abort_record(run_number, lowest, MB_CODE_ABORT_RESET);
        run_active = 1'b0;
      end
    endfunction

    function void config_defaults();
      stg_en = 5'b11111;
      parent[MB_STG_SUP] = MB_STG_NONE;
      parent[MB_STG_CLK] = MB_STG_SUP;
      parent[MB_STG_MEM] = MB_STG_CLK;
      parent[MB_STG_LOGIC] = MB_STG_MEM;
      parent[MB_STG_IMG] = MB_STG_CLK;
      wdog[MB_STG_SUP] = 32_768;
      wdog[MB_STG_CLK] = 8_192;
      wdog[MB_STG_MEM] = 786_432;
      wdog[MB_STG_LOGIC] = 2_097_152;
      wdog[MB_STG_IMG] = 1_048_576;
    endfunction

    // set_parent(stage, parent): stored as 7 unless lower than the stage
    function void set_parent(int stage, int parent_stage);
      parent[stage] = (parent_stage < stage) ? parent_stage : MB_STG_NONE;
    endfunction

    function logic [31:0] parent_word();
      logic [31:0] word;
      word = '0;
      foreach (parent[s]) word[4*s+:3] = 3'(parent[s]);
      return word;
    endfunction

    // set_missing(stage): the stage's engine is not built yet
    function void set_missing(int stage);
      engine[stage] = '{1'b0, MB_ST_PASS, MB_UNIT_NONE, MB_CODE_NONE, 8'd0, 0};
    endfunction

    // set_engine(stage, status, unit, code, item, cycles): an engine that answers
    function void set_engine(int stage, logic [2:0] status, logic [3:0] unit, logic [7:0] code,
                             logic [7:0] item, int unsigned cycles);
      engine[stage] = '{1'b1, status, unit, code, item, cycles};
    endfunction

    // engine_hang(engine): no answer within the abort limit, so the engine is
    // released with a fatal fault and refused until its busy falls
    function void engine_hang(int e);
      eng_hung[e] = 1'b1;
      flt_event(MB_SRC_WDOG, MB_CODE_ENG_HUNG, 8'(e));
    endfunction

    // hung_request(engine): a software request, self-check or slice for a hung
    // engine, answered with the hang fault instead of a start
    function void hung_request(int e);
      flt_event(MB_SRC_WDOG, MB_CODE_ENG_HUNG, 8'(e));
    endfunction

    // hung_status(): sequencer STATUS.HUNG, one bit each for mb_mbist, mb_lbist and mb_crc
    function logic [2:0] hung_status();
      return {eng_hung[MB_ENG_CRC], eng_hung[MB_ENG_LBIST], eng_hung[MB_ENG_MBIST]};
    endfunction

    // engine_recover(engine): its busy has fallen
    function void engine_recover(int e);
      eng_hung[e]  = 1'b0;
      eng_stuck[e] = 1'b0;
    endfunction

    // lowest_unrecorded(): RUN.CUR_STAGE. Records written before a clear
    // still count, although the clear has set them to NOT RUN.
    function int lowest_unrecorded();
      for (int s = cleared_below; s < NSTG; s++)
        if (stage_rec[s][2:0] == MB_ST_NOT_RUN) return s;
      return NSTG;
    endfunction

    function bit satisfied(int stage);
      logic [31:0] rec;
      rec = stage_rec[stage];
      return rec[2:0] == MB_ST_PASS || rec[2:0] == MB_ST_DEGRADED ||
          (rec[2:0] == MB_ST_SKIPPED && rec[15:8] == MB_CODE_DISABLED);
    endfunction

    function bit record_passes(logic [31:0] rec);
      return rec[2:0] == MB_ST_PASS || rec[2:0] == MB_ST_DEGRADED ||
          (rec[2:0] == MB_ST_SKIPPED && rec[15:8] == MB_CODE_DISABLED);
    endfunction

    // flt_event(source, code, item): one event into the fault collector
    function void flt_event(int source, logic [7:0] code, logic [7:0] item);
      flt_status[source] = 1'b1;
      if (flt_count[source] < 255) flt_count[source]++;
      if (!flt_first[31]) flt_first = {1'b1, 7'h00, item, code, 4'h0, 4'(source)};
    endfunction

    // flt_clear(mask, cause): write-one-to-clear, ignored where the cause is high
    function void flt_clear(logic [15:0] mask, logic [15:0] cause = '0);
      flt_status = flt_status & ~(mask & ~cause);
    endfunction

    function bit err_asserted();
      return (flt_status & MB_SRC_FATAL) != 0;
    endfunction

    // bank_clear(): keyed clear of the result bank
    function void bank_clear();
      if (run_active) cleared_below = lowest_unrecorded();
      run_number  = 0;
      prev_number = 0;
      run_port    = PORT_STRAP;
      prev_port   = PORT_STRAP;
      foreach (stage_rec[s]) begin
        stage_rec[s] = '0;
        prev_rec[s]  = '0;
      end
      first = '0;
      abort = '0;
      pend  = '0;
    endfunction

    // register_write(addr, data, jtag): a privileged full-word write of
    // window 0 as it reaches the bank and the port of the next POST, the
    // same from APB and from JTAG
    function void register_write(logic [15:0] addr, logic [31:0] data, bit jtag);
      if (addr == 16'h0004 && data[3:0] == MB_KEY_START && data[7:4] == MB_TGT_POST)
        start_port = jtag ? PORT_JTAG : PORT_APB;
      if (addr == 16'h0104 && data[3:0] == MB_KEY_START) bank_clear();
    endfunction

    // post_begin(): what the bank does at the start of a power-on test
    function void post_begin();
      prev_number = run_number;
      prev_port = run_port;
      run_port = start_port;
      foreach (stage_rec[s]) begin
        prev_rec[s]  = stage_rec[s];
        stage_rec[s] = '0;
      end
      run_number = (run_number + 1) & 16'hFFFF;
      first_before_run = first;
      pend       = '0;
      run_active = 1'b1;
      cleared_below = 0;
      post_done  = 1'b0;
      post_pass  = 1'b0;
    endfunction

    // Outcome of one engine run: the record, its least length in cycles and
    // how much longer it may take. An engine that is present answers its
    // watchdog abort within the abort time-out. A missing or stuck one never
    // answers, and its stage records the hang at exactly the time-out.
    function void engine_outcome(int stage, output logic [31:0] rec, output int unsigned length,
                                 output bit hang, output int unsigned spread);
      hang   = 1'b0;
      spread = 0;
      if (stage == MB_STG_CLK) begin
        // mb_clk keeps its own watchdog on clk_ref
        if (!engine[stage].present) begin
          hang = 1'b1;
          rec = record(MB_ST_FAIL, MB_UNIT_CLK, MB_CODE_WDOG, 8'(stage));
          length = 0;
        end else begin
          rec = record(engine[stage].status, engine[stage].unit, engine[stage].code,
                       engine[stage].item);
          length = engine[stage].cycles;
        end
      end else if (!engine[stage].present || eng_stuck[stage]) begin
        // no answer to the watchdog abort, so the stage records the hang
        rec = record(MB_ST_FAIL, MB_UNIT_SEQ, MB_CODE_ENG_HUNG, 8'(stage));
        length = wdog[stage] + ABORT_TIMEOUT;
      end else if (engine[stage].cycles >= wdog[stage]) begin
        rec = record(MB_ST_FAIL, MB_UNIT_SEQ, MB_CODE_WDOG, 8'(stage));
        length = wdog[stage];
        spread = ABORT_TIMEOUT;
      end else begin
        rec = record(engine[stage].status, engine[stage].unit, engine[stage].code,
                     engine[stage].item);
        length = engine[stage].cycles;
      end
    endfunction

    // post(stop_at, stop_code, img_finished, stage_finished): predicts one
    // power-on test from the configuration and the engines, and updates the
    // bank, the faults and the timing. With stop_at set, the test is stopped
    // while that stage runs; img_finished tells whether IMG had its result by
    // then, and stage_finished whether the engine of stage stop_at had.
    function void post(int stop_at = -1, logic [7:0] stop_code = MB_CODE_ABORT_KEY,
                       bit img_finished = 1'b0, bit stage_finished = 1'b0);
      logic [31:0] rec;
      logic [31:0] img_rec;
      int unsigned length;
      int unsigned img_length;
      int unsigned spread;
      int unsigned spread_sum;
      int unsigned img_spread;
      int unsigned now;
      int unsigned img_done;
      bit hang;
      bit img_decided;
      logic [31:0] fails[$];
      int unsigned fail_at[$];
      int fail_stage[$];

      post_begin();
      hangs = 1'b0;
      now = 2;
      img_decided = 1'b0;
      img_done = 0;
      img_length = 0;
      img_rec = '0;
      spread = 0;
      spread_sum = 0;
      img_spread = 0;
      foreach (fail_time[s]) fail_time[s] = 0;

      for (int s = 0; s <= MB_STG_LOGIC; s++) begin
        if (stop_at >= 0 && s >= stop_at && !(s == stop_at && stage_finished)) begin
          rec = record(MB_ST_ABORTED, MB_UNIT_SEQ, stop_code, 8'(s));
          length = 0;
          spread = 0;
        end else begin
          decide(s, rec, length, hang, spread);
          if (hang) begin
            hangs = 1'b1;
            return;
          end
        end
        if (rec[2:0] == MB_ST_FAIL && length > 0) begin
          fails.push_back(rec);
          fail_at.push_back(now + length);
          fail_stage.push_back(s);
        end
        spread_sum += spread;
        rec_time_min[s] = now + length;
        rec_time_max[s] = now + length + spread_sum + STAGE_SLACK * (s + 1);
        now = now + length + 1;
        stage_rec[s] = rec;

        // IMG is decided once CLK and its own parent have recorded
        if (!img_decided && s >= MB_STG_CLK && (stop_at < 0 || s < stop_at) &&
            (parent[MB_STG_IMG] == MB_STG_NONE || parent[MB_STG_IMG] <= s)) begin
          img_decided = 1'b1;
          decide(MB_STG_IMG, img_rec, img_length, hang, img_spread);
          if (hang) begin
            hangs = 1'b1;
            return;
          end
          img_done = now + img_length;
        end
      end

      if (!img_decided || (stop_at >= 0 && img_length != 0 && !img_finished)) begin
        img_rec = record(MB_ST_ABORTED, MB_UNIT_SEQ, stop_code, 8'(MB_STG_IMG));
        img_length = 0;
      end
      if (img_rec[2:0] == MB_ST_FAIL && img_length > 0) begin
        fails.push_back(img_rec);
        fail_at.push_back(img_done);
        fail_stage.push_back(MB_STG_IMG);
      end

      // IMG records after LOGIC, and after its own result
      rec_time_min[MB_STG_IMG] = (img_done > now) ? img_done : now;
      rec_time_max[MB_STG_IMG] = rec_time_min[MB_STG_IMG] + STAGE_SLACK * NSTG +
          ((img_spread > spread_sum) ? img_spread : spread_sum);
      stage_rec[MB_STG_IMG] = img_rec;
      post_min = rec_time_min[MB_STG_IMG];
      post_max = rec_time_max[MB_STG_IMG];

      // failures in time order go to FIRST and the fault collector
      while (fails.size() != 0) begin
        int best;
        best = 0;
        foreach (fail_at[i]) if (fail_at[i] < fail_at[best]) best = i;
        fail_time[fail_stage[best]] = fail_at[best];
        if (!first[31]) first = first_record(fail_stage[best], fails[best]);
        // a hang replaces the stage's watchdog event, and a stuck engine stays hung
        if (fails[best][15:8] == MB_CODE_ENG_HUNG) begin
          flt_event(MB_SRC_WDOG, MB_CODE_ENG_HUNG, 8'(fail_stage[best]));
          if (eng_stuck[fail_stage[best]]) eng_hung[fail_stage[best]] = 1'b1;
        end
        // every stage watchdog is fatal, the CLK stage's counted by the clock monitor
        if (fails[best][15:8] == MB_CODE_WDOG &&
            (fails[best][7:4] == MB_UNIT_SEQ || fails[best][7:4] == MB_UNIT_CLK)) begin
          flt_event(MB_SRC_WDOG, MB_CODE_WDOG, 8'(fail_stage[best]));
        end
        fails.delete(best);
        fail_at.delete(best);
        fail_stage.delete(best);
      end

      if (stop_at >= 0) abort = abort_record(run_number, stop_at, stop_code);
      post_end();
    endfunction

    function void decide(int s, output logic [31:0] rec, output int unsigned length,
                         output bit hang, output int unsigned spread);
      hang   = 1'b0;
      length = 0;
      spread = 0;
      if (!stg_en[s]) begin
        rec = record(MB_ST_SKIPPED, MB_UNIT_SEQ, MB_CODE_DISABLED, 8'(s));
      end else if (parent[s] != MB_STG_NONE && !satisfied(parent[s])) begin
        rec = record(MB_ST_SKIPPED, MB_UNIT_SEQ, MB_CODE_PARENT, 8'(parent[s]));
      end else if (eng_hung[s]) begin
        // not started, failed at its decision
        rec = record(MB_ST_FAIL, MB_UNIT_SEQ, MB_CODE_ENG_HUNG, 8'(s));
        length = 1;
      end else begin
        engine_outcome(s, rec, length, hang, spread);
      end
    endfunction

    function void post_end();
      post_done = 1'b1;
      post_pass = 1'b1;
      foreach (stage_rec[s]) if (!record_passes(stage_rec[s])) post_pass = 1'b0;
      reg_status[0] = 1'b1;
      if (!post_pass) reg_status[1] = 1'b1;
      run_active = 1'b0;
    endfunction

    // interrupt(running, img_pending): takes a post() prediction back to the
    // moment a warm reset hits while stage running is in progress. Every
    // stage before it has reported, including a failure reported up to the
    // cycle before the internal reset, which keeps its record and FIRST. A
    // FIRST loaded by this run from a stage that had not reported goes back
    // to its value before the run, because that failure was the run's first.
    function void interrupt(int running, bit img_pending);
      logic [31:0] img_rec;
      int first_stage;
      img_rec = stage_rec[MB_STG_IMG];
      first_stage = first[2:0];
      if (first != first_before_run && first_stage >= running &&
          !(first_stage == MB_STG_IMG && img_pending))
        first = first_before_run;
      for (int s = running; s < NSTG; s++) stage_rec[s] = '0;
      pend = img_pending ? {1'b1, 7'h00, img_rec[23:0]} : '0;
      run_active = 1'b1;
      post_done = 1'b0;
      post_pass = 1'b0;
      reg_status[1:0] = 2'b00;
    endfunction

    function void print_bank(string prefix = "tlm");
      $display("%s: run %0d prev %0d active %0d", prefix, run_number, prev_number, run_active);
      foreach (stage_rec[s]) $display("%s:   stage %0d %s", prefix, s, record_text(stage_rec[s]));
      $display("%s:   first %h abort %h pend %h", prefix, first, abort, pend);
    endfunction

  endclass

  `include "mb_tlm_clk.svh"
`include "mb_tlm_mem.svh"
  `include "mb_tlm_rep.svh"
`include "mb_tlm_lbist.svh"
`include "mb_tlm_post.svh"
  `include "mb_tlm_eng.svh"
  `include "mb_tlm_regs.svh"
  `include "mb_tlm_arb.svh"
  `include "mb_tlm_jtag.svh"

endpackage
