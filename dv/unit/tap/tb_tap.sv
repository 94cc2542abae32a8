module tb_tap #(
    parameter int BUILD = 0
);

  `include "mb_jtag.vh"

  // Build 1 gives an identification code with bit 0 clear, which the TAP sets.
  localparam logic [31:0] IDCODE = (BUILD == 0) ? MB_JTAG_IDCODE_DEFAULT : 32'h8C3A_5F7E;
  localparam logic [31:0] IDCODE_READ = {IDCODE[31:1], 1'b1};
  localparam int TCK_HALF = 10;  // ns, 50 MHz
  localparam int DR_W = MB_JTAG_DR_W;
  localparam int SETTLE_LIMIT = 400;  // tck cycles

  // MODEL STATES
  typedef enum int {
    S_RESET,
    S_IDLE,
    S_SELECT_DR,
    S_CAPTURE_DR,
    S_SHIFT_DR,
    S_EXIT1_DR,
    S_PAUSE_DR,
    S_EXIT2_DR,
    S_UPDATE_DR,
    S_SELECT_IR,
    S_CAPTURE_IR,
    S_SHIFT_IR,
    S_EXIT1_IR,
    S_PAUSE_IR,
    S_EXIT2_IR,
    S_UPDATE_IR
  } tap_state_e;

  localparam int NSTATE = 16;

  // Transitions of the standard, {TMS low, TMS high} for each state.
  tap_state_e next_state[NSTATE][2] = '{
      '{S_IDLE, S_RESET},
      '{S_IDLE, S_SELECT_DR},
      '{S_CAPTURE_DR, S_SELECT_IR},
      '{S_SHIFT_DR, S_EXIT1_DR},
      '{S_SHIFT_DR, S_EXIT1_DR},
      '{S_PAUSE_DR, S_UPDATE_DR},
      '{S_PAUSE_DR, S_EXIT2_DR},
      '{S_SHIFT_DR, S_UPDATE_DR},
      '{S_IDLE, S_SELECT_DR},
      '{S_CAPTURE_IR, S_RESET},
      '{S_SHIFT_IR, S_EXIT1_IR},
      '{S_SHIFT_IR, S_EXIT1_IR},
      '{S_PAUSE_IR, S_UPDATE_IR},
      '{S_PAUSE_IR, S_EXIT2_IR},
      '{S_SHIFT_IR, S_UPDATE_IR},
      '{S_IDLE, S_SELECT_DR}
  };

  // State codes of the design, the example encoding of the standard.
  logic [3:0] state_code[NSTATE] = '{
      4'hF,
      4'hC,
      4'h7,
      4'h6,
      4'h2,
      4'h1,
      4'h3,
      4'h0,
      4'h5,
      4'h4,
      4'hE,
      4'hA,
      4'h9,
      4'hB,
      4'h8,
      4'hD
  };

  // PINS AND DUT
  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic rst_ret_n;  // unknown until the first power-on reset
  wire tdo;
  wire tdo_en;
  wire req_tgl;
  wire [1:0] op;
  wire [13:0] addr;
  wire [31:0] wdata;
  logic ack_tgl;
  logic cs_fail;
  logic [31:0] cs_rdata;

  mb_tap #(
      .JTAG_IDCODE(IDCODE)
  ) u_dut (
      .tck_i         (tck),
      .trst_n_i      (trst_n),
      .tms_i         (tms),
      .tdi_i         (tdi),
      .tdo_o         (tdo),
      .tdo_en_o      (tdo_en),
      .rst_ret_n     (rst_ret_n),
      .jtag_req_tgl_o(req_tgl),
      .jtag_op_o     (op),
      .jtag_addr_o   (addr),
      .jtag_wdata_o  (wdata),
      .jtag_ack_tgl_i(ack_tgl),
      .jtag_fail_i   (cs_fail),
      .jtag_rdata_i  (cs_rdata)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $error("%s", text);
    end
  endfunction

  // TAP MODEL STATE
  tap_state_e        m_state = S_RESET;
  logic       [ 4:0] m_ir = MB_JTAG_INS_IDCODE;
  logic       [ 4:0] m_ir_shift;
  logic       [31:0] m_id_shift;
  logic              m_bypass;
  logic       [48:0] m_access;
  int                m_count = 0;
  bit                m_busy = 1'b0;
  bit                m_bad = 1'b0;
  logic              m_req = 1'b0;
  logic              m_commit = 1'b0;
  logic       [ 1:0] m_op = '0;
  logic       [13:0] m_addr = '0;
  logic       [31:0] m_wdata = '0;
  logic              m_ack_s1 = 1'b0;
  logic              m_ack_s2 = 1'b0;
  int                m_por_edges = 0;
  int                accepted = 0;
  int                refused = 0;
  int                bad_scans = 0;
  bit                visited                   [NSTATE][2];

  // CLK SIDE
  // The clock's edges fall half a nanosecond off every tck edge, so the two
  // sides never act in the same time step.
  logic              clk = 1'b0;
  initial begin
    #0.5;
    forever #4 clk = ~clk;
  end

  int          ack_delay;  // clk cycles from the copy to the acknowledge, -1 never
  bit          fail_next;
  logic [31:0] memory                                                              [logic [13:0]];
  logic        cs_req_s1;
  logic        cs_req_s2;
  bit          cs_active;
  int          cs_wait;
  logic [ 1:0] cs_op;
  logic [13:0] cs_addr;
  logic [31:0] cs_wdata;
  int          cs_done;

  function automatic logic [31:0] read_value(logic [13:0] word);
    return memory.exists(word) ? memory[word] : {2'b10, word, ~word, 2'b01};
  endfunction

  function automatic void clk_side_reset();
    cs_req_s1 = 1'b0;
    cs_req_s2 = 1'b0;
    ack_tgl   = 1'b0;
    cs_fail   = 1'b0;
    cs_rdata  = '0;
    cs_active = 1'b0;
  endfunction

  function automatic void clk_side_complete();
    cs_active = 1'b0;
    cs_done++;
    ack_tgl = ~ack_tgl;
    cs_fail = 1'b0;
    if (fail_next) begin
      fail_next = 1'b0;
      cs_fail   = 1'b1;
      cs_rdata  = 32'h0;
    end else if (cs_op == MB_JTAG_OP_WRITE) begin
      memory[cs_addr] = cs_wdata;
      cs_rdata = 32'h0;
    end else begin
      cs_rdata = read_value(cs_addr);
    end
  endfunction

  function automatic void clk_side_edge();
    if (cs_active) begin
      if (cs_wait > 0) cs_wait--;
      else if (cs_wait == 0) clk_side_complete();
    end else if (cs_req_s2 != ack_tgl) begin
      check(
          op == m_op && addr == m_addr && wdata == m_wdata, $sformatf(
          "copied request %0d %h %h, model holds %0d %h %h", op, addr, wdata, m_op, m_addr, m_wdata
          ));
      check(op == MB_JTAG_OP_READ || op == MB_JTAG_OP_WRITE, $sformatf("request with op %0d", op));
      cs_op     = op;
      cs_addr   = addr;
      cs_wdata  = wdata;
      cs_active = 1'b1;
      cs_wait   = ack_delay;
    end
    cs_req_s2 = cs_req_s1;
    cs_req_s1 = req_tgl;
  endfunction

  initial begin
    ack_delay  = 2;
    fail_next  = 1'b0;
    cs_done    = 0;
    clk_side_reset();
    forever begin
      @(posedge clk or negedge rst_ret_n);
      if (!rst_ret_n) clk_side_reset();
      else clk_side_edge();
    end
  end

  // TAP MODEL
  function automatic bit m_pending();
    return m_req != m_ack_s2 || m_commit;
  endfunction

  function automatic logic [48:0] access_capture();
    logic [ 1:0] status;
    logic [31:0] data;
    if (m_busy) status = MB_JTAG_ST_BUSY;
    else if (m_bad) status = MB_JTAG_ST_FAILED;
    else if (m_pending()) status = MB_JTAG_ST_BUSY;
    else if (cs_fail) status = MB_JTAG_ST_FAILED;
    else status = MB_JTAG_ST_OK;
    data = (status == MB_JTAG_ST_OK) ? cs_rdata : 32'h0;
    return {1'b0, data, m_addr, status};
  endfunction

  function automatic void access_update();
    logic [1:0] shifted_op = m_access[1:0];
    if (m_count != DR_W) begin
      m_bad = 1'b1;
      bad_scans++;
    end else if (m_access[MB_JTAG_CLEAR_BIT]) begin
      m_busy = 1'b0;
    end else
    if (shifted_op == MB_JTAG_OP_NOP || shifted_op == MB_JTAG_OP_NOP3) begin
    end else
    if (m_busy) begin
    end else if (m_pending()) begin
      m_busy = 1'b1;
      refused++;
    end else begin
      m_op    = shifted_op;
      m_addr  = m_access[15:2];
      m_wdata = m_access[47:16];
      m_commit = 1'b1;
      accepted++;
    end
  endfunction

  // One rising edge of tck, from the values before it.
  function automatic void model_rise(bit tms_value, bit tdi_value);
    tap_state_e next;
    bit commit_before;
    if (!rst_ret_n) return;
    if (m_por_edges < 2) begin
      m_por_edges++;
      return;
    end
    if (trst_n) begin
      commit_before = m_commit;
      m_commit = 1'b0;
      next = next_state[m_state][tms_value];
      visited[m_state][tms_value] = 1'b1;
      case (m_state)
        S_CAPTURE_IR: m_ir_shift = MB_JTAG_IR_CAPTURE;
        S_SHIFT_IR: m_ir_shift = {tdi_value, m_ir_shift[4:1]};
        S_UPDATE_IR: m_ir = m_ir_shift;
        S_CAPTURE_DR: begin
          m_count = 0;
          if (m_ir == MB_JTAG_INS_ACCESS) begin
            m_access = access_capture();
            m_bad = 1'b0;
          end else if (m_ir == MB_JTAG_INS_IDCODE) begin
            m_id_shift = IDCODE_READ;
          end else begin
            m_bypass = 1'b0;
          end
        end
        S_SHIFT_DR: begin
          m_count++;
          if (m_ir == MB_JTAG_INS_ACCESS) m_access = {tdi_value, m_access[48:1]};
          else if (m_ir == MB_JTAG_INS_IDCODE) m_id_shift = {tdi_value, m_id_shift[31:1]};
          else m_bypass = tdi_value;
        end
        S_UPDATE_DR: if (m_ir == MB_JTAG_INS_ACCESS) access_update();
        default: ;
      endcase
      if (next == S_RESET) m_ir = MB_JTAG_INS_IDCODE;
      if (commit_before) m_req = ~m_req;
      m_state = next;
    end
    m_ack_s2 = m_ack_s1;
    m_ack_s1 = ack_tgl;
  endfunction

  function automatic void model_trst();
    m_state = S_RESET;
    m_ir    = MB_JTAG_INS_IDCODE;
    m_busy   = 1'b0;
    m_bad    = 1'b0;
    m_count  = 0;
    m_commit = 1'b0;
  endfunction

  function automatic void model_por();
    model_trst();
    m_req       = 1'b0;
    m_op        = '0;
    m_addr      = '0;
    m_wdata     = '0;
    m_ack_s1    = 1'b0;
    m_ack_s2    = 1'b0;
    m_por_edges = 0;
  endfunction

  function automatic bit model_tdo();
    if (m_state == S_SHIFT_IR) return m_ir_shift[0];
    if (m_ir == MB_JTAG_INS_ACCESS) return m_access[0];
    if (m_ir == MB_JTAG_INS_IDCODE) return m_id_shift[0];
    return m_bypass;
  endfunction

  function automatic void compare_state();
    check(u_dut.state_q == state_code[m_state], $sformatf(
          "state %h, model %s", u_dut.state_q, m_state.name()));
    check(u_dut.ir_q == m_ir, $sformatf("instruction %h, model %h", u_dut.ir_q, m_ir));
    check(u_dut.busy_q == m_busy && u_dut.bad_scan_q == m_bad, $sformatf(
          "busy %b bad scan %b, model %b %b", u_dut.busy_q, u_dut.bad_scan_q, m_busy, m_bad));
    check(req_tgl == m_req && op == m_op && addr == m_addr && wdata == m_wdata, $sformatf(
          "request %b %0d %h %h, model %b %0d %h %h",
          req_tgl,
          op,
          addr,
          wdata,
          m_req,
          m_op,
          m_addr,
          m_wdata
          ));
  endfunction

  // TCK DRIVER
  // Pins change after the falling edge. tdo is looked at just before the
  // rising edge, where the debugger samples it.
  task automatic clock(input bit tms_value, input bit tdi_value, output bit tdo_seen);
    bit shifting;
    tms = tms_value;
    tdi = tdi_value;
    #(TCK_HALF);
    tdo_seen = tdo;
    shifting = rst_ret_n && m_por_edges >= 2 && trst_n &&
        (m_state == S_SHIFT_IR || m_state == S_SHIFT_DR);
    check(tdo_en == shifting, $sformatf("tdo_en %b in %s", tdo_en, m_state.name()));
    if (shifting) check(tdo == model_tdo(), $sformatf("tdo %b in %s", tdo, m_state.name()));
    model_rise(tms_value, tdi_value);
    tck = 1'b1;
    #1;
    compare_state();
    #(TCK_HALF - 1);
    tck = 1'b0;
  endtask

  task automatic step(input bit tms_value);
    bit unused_tdo;
    clock(tms_value, 1'($urandom_range(1)), unused_tdo);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step(m_state == S_RESET ? 1'b0 : (m_state == S_IDLE ? 1'b0 : 1'b1));
  endtask

  // Shortest TMS sequence between two states, searched over the table.
  function automatic void path_to(input tap_state_e from, input tap_state_e to, ref bit tms_seq[$]);
    int previous[NSTATE];
    bit previous_tms[NSTATE];
    int queue[$];
    tap_state_e s;
    tms_seq.delete();
    foreach (previous[k]) previous[k] = -1;
    previous[from] = from;
    queue.push_back(from);
    while (queue.size() != 0) begin
      int cur;
      cur = queue.pop_front();
      for (int t = 0; t < 2; t++) begin
        int nxt;
        nxt = next_state[cur][t];
        if (previous[nxt] < 0) begin
          previous[nxt] = cur;
          previous_tms[nxt] = 1'(t);
          queue.push_back(nxt);
        end
      end
    end
    s = to;
    while (s != from) begin
      tms_seq.push_front(previous_tms[s]);
      s = tap_state_e'(previous[s]);
    end
  endfunction

  task automatic go_to(input tap_state_e to);
    bit tms_seq[$];
    path_to(m_state, to, tms_seq);
    foreach (tms_seq[k]) step(tms_seq[k]);
    check(m_state == to, $sformatf("walk ended in %s, not %s", m_state.name(), to.name()));
  endtask

  task automatic tms_reset();
    repeat (5) step(1'b1);
    check(m_state == S_RESET, "five TMS-high clocks did not reach Test-Logic-Reset");
    step(1'b0);
  endtask

  // SCANS
  // Both scans start and end in Run-Test/Idle. pause_at splits a data scan
  // with a pass through Pause-DR after that many bits (0 means none).
  task automatic scan_ir(input logic [127:0] bits, input int length, output logic [127:0] out);
    bit seen;
    out = '0;
    go_to(S_SHIFT_IR);
    for (int k = 0; k < length; k++) begin
      clock(k == length - 1, bits[k], seen);
      out[k] = seen;
    end
    step(1'b1);
    step(1'b0);
  endtask

  task automatic load_ir(input logic [4:0] instruction);
    logic [127:0] out;
    scan_ir({123'b0, instruction}, 5, out);
    check(out[4:0] == MB_JTAG_IR_CAPTURE, $sformatf("IR capture %b", out[4:0]));
    check(m_ir == instruction, "instruction not loaded");
  endtask

  task automatic scan_dr(input logic [127:0] bits, input int length, input int pause_at,
                         output logic [127:0] out);
    bit seen;
    out = '0;
    go_to(S_CAPTURE_DR);
    if (length == 0) begin
      step(1'b1);
    end else begin
      step(1'b0);
      for (int k = 0; k < length; k++) begin
        clock(k == length - 1 || k + 1 == pause_at, bits[k], seen);
        out[k] = seen;
        if (k + 1 == pause_at && k != length - 1) begin
          step(1'b0);
          repeat ($urandom_range(2)) step(1'b0);
          step(1'b1);
          step(1'b0);
        end
      end
    end
    step(1'b1);
    step(1'b0);
  endtask

  function automatic logic [48:0] access_word(logic [1:0] op_value, logic [13:0] addr_value,
                                              logic [31:0] data_value, bit clear_value);
    return {clear_value, data_value, addr_value, op_value};
  endfunction

  task automatic access (input logic [48:0] word, output logic [48:0] captured);
    logic [127:0] out;
    check(m_ir == MB_JTAG_INS_ACCESS, "access scan without the ACCESS instruction");
    scan_dr({79'b0, word}, DR_W, 0, out);
    captured = out[48:0];
  endtask

  task automatic expect_capture(input logic [48:0] captured, input logic [1:0] status,
                                input logic [13:0] addr_value, input logic [31:0] data_value,
                                input string text);
    check(
        captured[1:0] == status && captured[15:2] == addr_value &&
              captured[47:16] == data_value && !captured[48],
        $sformatf(
        "%s: captured status %0d addr %h data %h clear %b, expected %0d %h %h",
        text,
        captured[1:0],
        captured[15:2],
        captured[47:16],
        captured[48],
        status,
        addr_value,
        data_value
        ));
  endtask

  // Idle clocks until the model has nothing pending.
  task automatic settle();
    int n = 0;
    while (m_pending() && n < SETTLE_LIMIT) begin
      idle(1);
      n++;
    end
    check(!m_pending(), "access still pending after the settle limit");
  endtask

  task automatic pulse_trst(input int edges);
    #3;
    trst_n = 1'b0;
    model_trst();
    #2;
    repeat (edges) step(1'($urandom_range(1)));
    #4;
    trst_n = 1'b1;
  endtask

  // The reset is raised for a moment first, so that it falls even where the
  // simulator has started it low and no falling edge would reach the flops.
  task automatic power_on(input int edges);
    #3;
    rst_ret_n = 1'b1;
    #1;
    rst_ret_n = 1'b0;
    model_por();
    ack_delay = 2;
    fail_next = 1'b0;
    #2;
    repeat (edges) step(1'($urandom_range(1)));
    #4;
    rst_ret_n = 1'b1;
  endtask

  // TESTS
  task automatic test_power_on();
    logic [127:0] out;
    $display("tb_tap: power-on reset and IDCODE");
    power_on(3);
    step(1'b0);
    step(1'b0);
    check(m_state == S_RESET && u_dut.state_q == state_code[S_RESET],
          "TAP left reset within two edges of the power-on release");
    step(1'b0);
    check(m_state == S_IDLE, "TAP not running on the third edge after the power-on release");
    scan_dr('0, 32, 0, out);
    check(out[31:0] == IDCODE_READ, $sformatf("IDCODE %h after power-on", out[31:0]));
  endtask

  task automatic test_transitions();
    bit tms_seq[$];
    $display("tb_tap: every state transition");
    for (int s = 0; s < NSTATE; s++) begin
      for (int t = 0; t < 2; t++) begin
        tms_reset();
        go_to(tap_state_e'(s));
        step(1'(t));
        check(m_state == next_state[s][t], "transition");
      end
    end
    foreach (visited[s, t]) check(visited[s][t], $sformatf("transition %0d/%0d never taken", s, t));
    path_to(m_state, S_IDLE, tms_seq);
    foreach (tms_seq[k]) step(tms_seq[k]);
  endtask

  task automatic test_ir_capture();
    logic [127:0] out;
    logic [  9:0] bits;
    $display("tb_tap: instruction capture");
    load_ir(MB_JTAG_INS_BYPASS);
    bits = 10'($urandom);
    scan_ir({118'b0, bits}, 10, out);
    check(out[9:0] == {bits[4:0], MB_JTAG_IR_CAPTURE}, $sformatf("10-bit IR scan out %b", out[9:0]
          ));
    check(m_ir == bits[9:5], "long IR scan kept the wrong bits");
    // Through Pause-IR, with the capture shifted out on the way.
    go_to(S_SHIFT_IR);
    step(1'b0);
    go_to(S_PAUSE_IR);
    go_to(S_SHIFT_IR);
    go_to(S_UPDATE_IR);
    step(1'b0);
  endtask

  task automatic test_idcode_resets();
    logic [127:0] out;
    $display("tb_tap: IDCODE after trst_n_i and after five TMS-high clocks");
    load_ir(MB_JTAG_INS_ACCESS);
    pulse_trst(0);
    check(m_ir == MB_JTAG_INS_IDCODE, "trst_n_i did not select IDCODE");
    step(1'b0);
    scan_dr('0, 32, 0, out);
    check(out[31:0] == IDCODE_READ, $sformatf("IDCODE %h after trst_n_i", out[31:0]));
    load_ir(MB_JTAG_INS_BYPASS);
    pulse_trst(4);
    step(1'b0);
    scan_dr('0, 32, 0, out);
    check(out[31:0] == IDCODE_READ, $sformatf("IDCODE %h after a clocked trst_n_i", out[31:0]));
    for (int s = 0; s < NSTATE; s++) begin
      load_ir((s % 2) ? MB_JTAG_INS_BYPASS : MB_JTAG_INS_ACCESS);
      go_to(tap_state_e'(s));
      repeat (5) step(1'b1);
      check(m_state == S_RESET && m_ir == MB_JTAG_INS_IDCODE, "five TMS-high clocks");
      step(1'b0);
      scan_dr('0, 32, 0, out);
      check(out[31:0] == IDCODE_READ, $sformatf(
            "IDCODE %h after five TMS-high clocks from state %0d", out[31:0], s));
    end
  endtask

  task automatic test_bypass();
    logic [127:0] out;
    logic [127:0] bits;
    logic [  4:0] opcodes[$] = '{MB_JTAG_INS_BYPASS, 5'h00, 5'h02, 5'h10, 5'h12, 5'h1E, 5'h15};
    $display("tb_tap: BYPASS and unused opcodes");
    opcodes.push_back(5'($urandom));
    foreach (opcodes[k]) begin
      if (opcodes[k] == MB_JTAG_INS_IDCODE || opcodes[k] == MB_JTAG_INS_ACCESS) continue;
      load_ir(opcodes[k]);
      bits = {$urandom, $urandom, $urandom, $urandom};
      scan_dr(bits, 40, 0, out);
      check(out[39:0] == {bits[38:0], 1'b0}, $sformatf(
            "opcode %h: bypass out %h for %h", opcodes[k], out[39:0], bits[39:0]));
    end
  endtask

  task automatic test_exact_length();
    logic [48:0] captured;
    logic [ 1:0] request_before;
    $display("tb_tap: exact-length accesses");
    load_ir(MB_JTAG_INS_ACCESS);
    ack_delay = 3;
    // The walks before leave the bad-scan flag set.
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    access (access_word(MB_JTAG_OP_WRITE, 14'h0123, 32'hA5A5_0F0F, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0, 32'h0, "first access after power-on");
    settle();
    check(memory.exists(14'h0123) && memory[14'h0123] == 32'hA5A5_0F0F, "write not performed");
    access (access_word(MB_JTAG_OP_READ, 14'h0123, 32'hFFFF_FFFF, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0123, 32'h0, "after the write");
    settle();
    access (access_word(MB_JTAG_OP_NOP, 14'h3FFF, 32'h1234_5678, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0123, 32'hA5A5_0F0F, "after the read");
    // Both no-operation codes leave the request alone.
    request_before = {req_tgl, u_dut.busy_q};
    access (access_word(MB_JTAG_OP_NOP3, 14'h0001, 32'h1, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0123, 32'hA5A5_0F0F, "after no operation");
    check({req_tgl, u_dut.busy_q} == request_before, "no operation changed the request");
    // A read of another word, split by Pause-DR, still has the full length.
    begin
      logic [127:0] out;
      scan_dr({79'b0, access_word(MB_JTAG_OP_READ, 14'h2222, 32'h0, 1'b0)}, DR_W, 17, out);
      settle();
      access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
      expect_capture(captured, MB_JTAG_ST_OK, 14'h2222, read_value(14'h2222), "paused read");
    end
  endtask

  task automatic test_bad_lengths();
    int lengths[$] = '{0, 1, 2, 48, 50, 63, 64, 112, 49 + 64};
    logic [127:0] out;
    logic [48:0] captured;
    logic req_before;
    int done_before;
    $display("tb_tap: cut-short and over-long scans");
    load_ir(MB_JTAG_INS_ACCESS);
    foreach (lengths[k]) begin
      logic [127:0] bits;
      req_before = req_tgl;
      done_before = cs_done;
      // An over-long scan carries a valid write in its last 49 bits.
      bits = {79'b0, access_word(MB_JTAG_OP_WRITE, 14'h0BAD, 32'h0000_0BAD, 1'b0)};
      if (lengths[k] > DR_W) bits = bits << (lengths[k] - DR_W);
      scan_dr(bits, lengths[k], (k % 3 == 2) ? 20 : 0, out);
      idle(20);
      check(req_tgl == req_before && cs_done == done_before && !memory.exists(14'h0BAD), $sformatf(
            "scan of %0d bits performed an access", lengths[k]));
      access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
      check(captured[1:0] == MB_JTAG_ST_FAILED, $sformatf(
            "status %0d after a scan of %0d bits", captured[1:0], lengths[k]));
      access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
      check(captured[1:0] == MB_JTAG_ST_OK, "bad-scan flag not cleared by the capture");
    end
    // 48 bits, paused in the middle, is still short.
    scan_dr({79'b0, access_word(MB_JTAG_OP_WRITE, 14'h0BAD, 32'h1, 1'b0)}, 48, 24, out);
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    check(captured[1:0] == MB_JTAG_ST_FAILED && !memory.exists(14'h0BAD), "paused short scan");
  endtask

  task automatic test_sticky_busy();
    logic [48:0] captured;
    $display("tb_tap: sticky busy, CLEAR and an acknowledge that never comes");
    load_ir(MB_JTAG_INS_ACCESS);
    ack_delay = -1;
    access (access_word(MB_JTAG_OP_WRITE, 14'h0010, 32'h1111_1111, 1'b0), captured);
    idle(10);
    check(m_pending() && cs_active, "first write not pending");
    access (access_word(MB_JTAG_OP_WRITE, 14'h0020, 32'h2222_2222, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_BUSY, 14'h0010, 32'h0, "capture while pending");
    check(m_busy && u_dut.busy_q, "update while pending did not set the sticky busy");
    check(addr == 14'h0010 && wdata == 32'h1111_1111 && op == MB_JTAG_OP_WRITE,
          "update while pending changed the held fields");
    idle(30);
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_BUSY, 14'h0010, 32'h0, "sticky busy and pending");
    // The clk side answers at last.
    #1;
    cs_wait = 0;
    settle();
    check(memory[14'h0010] == 32'h1111_1111 && !memory.exists(14'h0020), "writes after release");
    access (access_word(MB_JTAG_OP_WRITE, 14'h0030, 32'h3333_3333, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_BUSY, 14'h0010, 32'h0, "sticky busy after the acknowledge");
    idle(20);
    check(!memory.exists(14'h0030) && !m_pending(), "update with sticky busy not dropped");
    ack_delay = 1;
    access (access_word(MB_JTAG_OP_WRITE, 14'h0040, 32'h4444_4444, 1'b1), captured);
    expect_capture(captured, MB_JTAG_ST_BUSY, 14'h0010, 32'h0, "capture before CLEAR");
    idle(20);
    check(!m_busy && !memory.exists(14'h0040), "CLEAR did more than clear the sticky busy");
    access (access_word(MB_JTAG_OP_READ, 14'h0010, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0010, 32'h0, "after CLEAR");
    settle();
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0010, 32'h1111_1111, "read after CLEAR");
  endtask

  task automatic test_capture_priority();
    logic [127:0] out;
    logic [ 48:0] captured;
    $display("tb_tap: capture priority");
    load_ir(MB_JTAG_INS_ACCESS);

    // sticky busy over bad scan
    ack_delay  = -1;
    access (access_word(MB_JTAG_OP_READ, 14'h0050, 32'h0, 1'b0), captured);
    access (access_word(MB_JTAG_OP_READ, 14'h0051, 32'h0, 1'b0), captured);
    scan_dr('0, 12, 0, out);
    check(m_busy && m_bad, "sticky busy and bad scan not both set");
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b1), captured);
    check(captured[1:0] == MB_JTAG_ST_BUSY, "sticky busy does not win over the bad scan");

    // bad scan over pending
    scan_dr('0, 60, 0, out);
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    check(captured[1:0] == MB_JTAG_ST_FAILED, "bad scan does not win over pending");
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_BUSY, 14'h0050, 32'h0, "pending alone");

    // failed read, failed write, ok write with read data on the bus
    #1;
    fail_next = 1'b1;
    cs_wait   = 0;
    settle();
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_FAILED, 14'h0050, 32'h0, "failed read");
    ack_delay = 0;
    fail_next = 1'b1;
    access (access_word(MB_JTAG_OP_WRITE, 14'h0060, 32'h6, 1'b0), captured);
    settle();
    access (access_word(MB_JTAG_OP_WRITE, 14'h0061, 32'h7, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_FAILED, 14'h0060, 32'h0, "failed write");
    settle();
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0061, 32'h0, "ok write");
    access (access_word(MB_JTAG_OP_READ, 14'h0061, 32'h0, 1'b0), captured);
    settle();
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0061, 32'h7, "ok read");
  endtask

  task automatic test_trst_mid_access();
    logic [127:0] out;
    logic [48:0] captured;
    bit seen;
    $display("tb_tap: trst_n_i in mid-access");
    load_ir(MB_JTAG_INS_ACCESS);

    // pending request kept through trst_n_i
    ack_delay = 300;
    access (access_word(MB_JTAG_OP_WRITE, 14'h0070, 32'h7070_7070, 1'b0), captured);
    access (access_word(MB_JTAG_OP_WRITE, 14'h0071, 32'h7171_7171, 1'b0), captured);
    check(m_busy, "no sticky busy before the reset");
    pulse_trst(0);
    check(req_tgl == m_req && addr == 14'h0070 && wdata == 32'h7070_7070,
          "trst_n_i changed the held request");
    step(1'b0);
    load_ir(MB_JTAG_INS_ACCESS);
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_BUSY, 14'h0070, 32'h0, "pending after trst_n_i");
    settle();
    check(memory[14'h0070] == 32'h7070_7070, "write lost across trst_n_i");
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0070, 32'h0, "after trst_n_i");

    // trst_n_i in the middle of a shift, with tck stopped and with tck running
    for (int edges = 0; edges < 3; edges += 2) begin
      logic [48:0] word;
      word = access_word(MB_JTAG_OP_WRITE, 14'h0072, 32'h72, 1'b0);
      ack_delay = 1;
      go_to(S_SHIFT_DR);
      for (int k = 0; k < 20; k++) clock(1'b0, word[k], seen);
      pulse_trst(edges);
      check(m_state == S_RESET, "trst_n_i did not reset the controller");
      go_to(S_IDLE);
      idle(10);
      check(!memory.exists(14'h0072), "cut scan performed a write");
      load_ir(MB_JTAG_INS_ACCESS);
      access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
      expect_capture(captured, MB_JTAG_ST_OK, 14'h0070, 32'h0, "after a cut scan");
    end

    // bad-scan flag cleared by trst_n_i
    scan_dr('0, 7, 0, out);
    pulse_trst(1);
    step(1'b0);
    load_ir(MB_JTAG_INS_ACCESS);
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0070, 32'h0, "bad scan then trst_n_i");
  endtask

  task automatic test_power_on_mid_access();
    logic [48:0] captured;
    $display("tb_tap: power-on reset in mid-access");
    load_ir(MB_JTAG_INS_ACCESS);
    ack_delay = -1;
    access (access_word(MB_JTAG_OP_WRITE, 14'h0080, 32'h8080_8080, 1'b0), captured);
    idle(4);
    power_on(2);
    check(req_tgl == 1'b0 && op == 2'b0 && addr == 14'h0 && wdata == 32'h0,
          "power-on reset kept the held request");
    idle(4);
    load_ir(MB_JTAG_INS_ACCESS);
    access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'b0), captured);
    expect_capture(captured, MB_JTAG_ST_OK, 14'h0, 32'h0, "after the power-on reset");
  endtask

  // Random scans, walks, resets and acknowledge delays, checked by the model alone.
  task automatic test_random(input int rounds);
    logic [127:0] out;
    logic [48:0] captured;
    logic [4:0] ins[4] = '{MB_JTAG_INS_ACCESS, MB_JTAG_INS_IDCODE, MB_JTAG_INS_BYPASS, 5'h0A};
    $display("tb_tap: %0d random rounds", rounds);
    for (int r = 0; r < rounds; r++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 8) begin
        load_ir((pick < 5) ? MB_JTAG_INS_ACCESS : ins[$urandom_range(3)]);
      end else if (pick < 60) begin
        int length;
        logic [1:0] op_value;
        logic [13:0] addr_value;
        length = ($urandom_range(3) != 0) ? DR_W : $urandom_range(70);
        op_value = 2'($urandom);
        addr_value = 14'($urandom_range(15));
        scan_dr({79'b0, access_word(op_value, addr_value, $urandom, $urandom_range(9) == 0)},
                length, ($urandom_range(4) == 0) ? $urandom_range(1, 48) : 0, out);
      end else if (pick < 70) begin
        repeat ($urandom_range(1, 12)) step(1'($urandom_range(1)));
        go_to(S_IDLE);
      end else if (pick < 78) begin
        idle($urandom_range(1, 30));
      end else if (pick < 86) begin
        #1;
        case ($urandom_range(
            9
        ))
          0: ack_delay = -1;
          1, 2: ack_delay = $urandom_range(100, 400);
          default: ack_delay = $urandom_range(12);
        endcase
        if ($urandom_range(3) == 0) fail_next = 1'b1;
        if (cs_active && cs_wait < 0 && $urandom_range(1)) cs_wait = 0;
      end else if (pick < 90) begin
        pulse_trst($urandom_range(3));
        go_to(S_IDLE);
      end else if (pick < 91) begin
        power_on($urandom_range(2, 4));
        idle(3);
      end else begin
        if (m_ir == MB_JTAG_INS_ACCESS) begin
          access (access_word(MB_JTAG_OP_NOP, 14'h0, 32'h0, 1'($urandom)), captured);
        end else begin
          idle(2);
        end
      end
    end
    #1;
    ack_delay = 0;
    if (cs_active) cs_wait = 0;
    settle();
  endtask

  initial begin
    int rounds;
    $display("tb_tap: start, build %0d, IDCODE %h", BUILD, IDCODE);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3000;
    test_power_on();
    test_transitions();
    test_ir_capture();
    test_idcode_resets();
    test_bypass();
    test_exact_length();
    test_bad_lengths();
    test_sticky_busy();
    test_capture_priority();
    test_trst_mid_access();
    test_power_on_mid_access();
    test_random(rounds);
    $display("accesses accepted %0d, refused %0d, bad scans %0d, performed %0d, checks %0d",
             accepted, refused, bad_scans, cs_done, checks);
    if (accepted < 50 || refused < 5 || bad_scans < 20) fail_count("too few accesses of a kind");
    if (errors == 0) $display("PASS tb_tap");
    else $display("FAIL tb_tap: %0d errors", errors);
    $finish;
  end

  function automatic void fail_count(string text);
    check(1'b0, text);
  endfunction

endmodule
