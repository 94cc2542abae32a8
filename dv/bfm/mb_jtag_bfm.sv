package mb_jtag_pkg;
  import mb_tlm_pkg::*;

  // A class, because a Verilator model copies a module task into every call
  // site, and the tests call these tasks from hundreds of places. Class
  // methods stay single functions.
  class mb_jtag_bfm;
    virtual mb_jtag_if pins;

    // SETTINGS
    real         period_ns = 100.0;
    realtime     grid_origin = 0.0;
    bit          free_run;  // idle clocks in the background between tasks
    bit          check_en = 1'b1;  // tdo_en against the tracked state
    int unsigned poll_limit = 64;
    int unsigned poll_idle = 2;  // Run-Test/Idle clocks between polls

    // TRACKED STATE
    tap_state_t  state = TAP_RESET;
    logic [ 4:0] ir = JTAG_IR_IDCODE;
    logic [ 4:0] ir_shift;
    bit          busy;
    logic        hold_tms = 1'b1;

    // EVENTS AND FIGURES
    int unsigned ticks;
    int unsigned updates;  // Update-DR edges
    int unsigned captures;  // Capture-DR edges
    realtime     update_time;
    realtime     capture_time;
    logic [ 4:0] update_ir;
    int unsigned requests;  // edges at which the toggle of an update of ACCESS flips
    realtime     request_time;
    int unsigned request_of;  // the update, counted in updates, of the latest toggle
    int          toggle_wait = -1;  // edges left to the toggle of the last update
    int unsigned toggle_update;
    int unsigned shift_count;  // Shift-DR edges since the last Capture-DR
    int unsigned update_shifts;  // that count at the last update
    int unsigned state_visits[TAP_NSTATE];
    int unsigned tdo_en_errors;
    int unsigned tdo_unknown;
    int unsigned tdo_edge_errors;  // tdo_o or tdo_en_o moved while tck was high
    realtime     last_rise;
    real         shortest_ns;  // shortest time between two rising edges
    int unsigned full_rate_edges;  // rising edges one period after the one before

    // Tasks nest, so the port is held by a depth count.
    int unsigned depth;

    function new(virtual mb_jtag_if port);
      pins = port;
      pins.bfm = this;
    endfunction

    // one clock of the background, between tasks
    task idle_clock();
      logic unused;
      edge_pair(hold_tms, 1'b0, unused, 0.0, 1'b1);
    endtask

    // CLOCK
    // set_clock(period, phase): a phase of zero or more puts the rising edges
    // that many ns after a rising edge of ref_clk, a negative one leaves them free
    task set_clock(input real period, input real phase = -1.0);
      period_ns = period;
      if (phase >= 0.0) begin
        @(posedge pins.ref_clk);
        grid_origin = $realtime + phase;
      end else begin
        grid_origin = $realtime;
      end
    endtask

    // Times are kept to 1 ps, so a grid point a rounding error before the
    // earliest time still counts; without the allowance every other edge of
    // a back-to-back scan slipped by a whole period.
    function realtime next_rise(input realtime earliest);
      real steps;
      if (earliest <= grid_origin) return grid_origin;
      steps = $ceil((earliest - grid_origin) / period_ns - 0.001);
      return grid_origin + steps * period_ns;
    endfunction

    function void claim();
      depth++;
      busy = 1'b1;
    endfunction

    function void release_port();
      if (depth != 0) depth--;
      busy = (depth != 0);
    endfunction

    // One rising and falling edge. TMS and TDI change half a period ahead of
    // the rising edge, where tdo_o is sampled; tck stays high for hold_high
    // more ns when asked.
    // An idle clock of the background gives way at its edge to a task that
    // took the port meanwhile, and keeps TMS and TDI as they are.
    task edge_pair(input bit tms_value, input bit tdi_value, output logic tdo_value,
                   input real hold_high = 0.0, input bit background = 1'b0);
      realtime rise;
      tap_state_t from_state;
      if (!background) begin
        pins.tms = tms_value;
        pins.tdi = tdi_value;
      end
      rise = next_rise($realtime + period_ns / 2.0);
      #(rise - $realtime);
      tdo_value = pins.tdo;
      if (background && (busy || !free_run)) return;
      from_state = state;
      if (check_en && pins.trst_n === 1'b1) begin
        if (pins.tdo_en !== tap_shifting(state)) begin
          if (tdo_en_errors < 8) $error("jtag: tdo_en_o is %b in %s", pins.tdo_en, state.name());
          tdo_en_errors++;
        end
        if (tap_shifting(state) && $isunknown(pins.tdo)) tdo_unknown++;
      end
      pins.tck = 1'b1;
      ticks++;
      if (ticks > 1 && (shortest_ns == 0.0 || rise - last_rise < shortest_ns))
        shortest_ns = rise - last_rise;
      if (ticks > 1 && rise - last_rise < 1.001 * period_ns) full_rate_edges++;
      last_rise = rise;
      track(from_state, tms_value, tdi_value, rise);
      #(period_ns / 2.0 + hold_high);
      pins.tck = 1'b0;
    endtask

    // the TAP as the debugger expects it to move
    function void track(input tap_state_t from_state, input bit tms_value, input bit tdi_value,
                        input realtime rise);
      if (toggle_wait > 0) toggle_wait--;
      if (from_state == TAP_UPDATE_DR && ir == JTAG_IR_ACCESS) begin
        toggle_wait   = JTAG_TOGGLE_EDGES;
        toggle_update = updates + 1;
      end
      if (toggle_wait == 0) begin
        requests++;
        request_time = rise;
        request_of   = toggle_update;
        toggle_wait  = -1;
      end
      case (from_state)
        TAP_CAPTURE_DR: begin
          captures++;
          capture_time = rise;
          shift_count = 0;
        end
        TAP_SHIFT_DR: shift_count++;
        TAP_UPDATE_DR: begin
          updates++;
          update_time = rise;
          update_ir = ir;
          update_shifts = shift_count;
        end
        TAP_CAPTURE_IR: ir_shift = JTAG_IR_CAPTURE;
        TAP_SHIFT_IR: ir_shift = {tdi_value, ir_shift[4:1]};
        TAP_UPDATE_IR: ir = ir_shift;
        default: ;
      endcase
      state = tap_next(from_state, tms_value);
      if (state == TAP_RESET) ir = JTAG_IR_IDCODE;
      state_visits[state]++;
    endfunction

    task tick(input bit tms_value, input bit tdi_value, output logic tdo_value);
      edge_pair(tms_value, tdi_value, tdo_value);
      hold_tms = tms_value;
    endtask

    // idle(n): n clocks with TMS held, which keeps a stable state
    task idle(input int unsigned n);
      logic unused;
      claim();
      repeat (n) tick(hold_tms, 1'b0, unused);
      release_port();
    endtask

    // stop(ns, high): no clock for ns, tck held low, or high after one more rising edge
    task stop(input real ns, input bit high = 1'b0);
      logic unused;
      claim();
      if (high) begin
        edge_pair(hold_tms, 1'b0, unused, ns);
      end else begin
        #(ns);
      end
      release_port();
    endtask

    // RESETS
    task test_reset(input real low_ns = 0.0);
      claim();
      pins.trst_n = 1'b0;
      #((low_ns > 0.0) ? low_ns : period_ns);
      state = TAP_RESET;
      ir = JTAG_IR_IDCODE;
      toggle_wait = -1;  // an update whose toggle edge has not come is cancelled
      pins.trst_n = 1'b1;
      hold_tms = 1'b1;
      release_port();
    endtask

    // five_tms(): five rising edges with TMS high
    task five_tms();
      logic unused;
      claim();
      repeat (5) tick(1'b1, 1'b0, unused);
      release_port();
    endtask

    // lost(): the TAP was reset behind the debugger's back (power-on reset)
    function void lost();
      state = TAP_RESET;
      ir = JTAG_IR_IDCODE;
      hold_tms = 1'b1;
    endfunction

    function void set_unlock(input bit value);
      pins.jtag_unlock = value;
    endfunction

    // TMS SEQUENCES
    task tms_sequence(input bit bits[$], input bit tdi_value = 1'b0);
      logic unused;
      claim();
      foreach (bits[i]) tick(bits[i], tdi_value, unused);
      release_port();
    endtask

    task go(input tap_state_t target, input bit tdi_value = 1'b0);
      bit path[$];
      tap_path(state, target, path);
      tms_sequence(path, tdi_value);
    endtask

    // SCANS
    // scan_ir(value, captured): back to Run-Test/Idle through Update-IR
    task scan_ir(input logic [4:0] value, output logic [4:0] captured);
      logic out;
      claim();
      go(TAP_SHIFT_IR);
      for (int i = 0; i < 5; i++) begin
        tick(i == 4, value[i], out);
        captured[i] = out;
      end
      tick(1'b1, 1'b0, out);
      tick(1'b0, 1'b0, out);
      release_port();
    endtask

    // scan_dr(data, length, captured, pause_at, pause_clocks, update, stop_at,
    // stop_ns, stop_high): length shifts LSB first (none goes from Capture-DR
    // straight to Exit1-DR), with a detour through Pause-DR after pause_at
    // shifts and tck stopped for stop_ns after stop_at shifts. Without update
    // the scan stops in Exit1-DR.
    task scan_dr(input logic [127:0] data, input int length, output logic [127:0] captured,
                 input int pause_at = -1, input int pause_clocks = 2, input bit update = 1'b1,
                 input int stop_at = -1, input real stop_ns = 0.0, input bit stop_high = 1'b0);
      logic out;
      bit leave;
      claim();
      captured = '0;
      if (length == 0) begin
        go(TAP_CAPTURE_DR);
        tick(1'b1, 1'b0, out);
      end else begin
        go(TAP_SHIFT_DR);
        for (int i = 0; i < length; i++) begin
          leave = (i == length - 1) || (i == pause_at - 1);
          if (i == stop_at && stop_high) begin
            edge_pair(leave, data[i], out, stop_ns);
            hold_tms = leave;
          end else begin
            if (i == stop_at) #(stop_ns);
            tick(leave, data[i], out);
          end
          captured[i] = out;
          if (leave && i != length - 1) begin
            repeat (pause_clocks) tick(1'b0, 1'b0, out);
            tick(1'b1, 1'b0, out);
            tick(1'b0, 1'b0, out);
          end
        end
      end
      if (update) begin
        tick(1'b1, 1'b0, out);
        tick(1'b0, 1'b0, out);
      end
      release_port();
    endtask

    task instruction(input logic [4:0] value);
      logic [4:0] unused;
      if (ir !== value) scan_ir(value, unused);
    endtask

    // ACCESS REGISTER
    // access_scan(word, length, captured): one scan of ACCESS, any length
    task access_scan(input logic [48:0] word, input int length, output logic [48:0] captured,
                     input int pause_at = -1, input int stop_at = -1, input real stop_ns = 0.0,
                     input bit stop_high = 1'b0);
      logic [127:0] wide;
      instruction(JTAG_IR_ACCESS);
      scan_dr({79'd0, word}, length, wide, pause_at, 2, 1'b1, stop_at, stop_ns, stop_high);
      captured = wide[48:0];
    endtask

    // access(op, addr, data, status, rdata, polls): the request, then no-operation
    // scans until the status is no longer busy or the poll limit is reached
    task access(input logic [1:0] op, input logic [15:0] byte_addr, input logic [31:0] data,
                output logic [1:0] status, output logic [31:0] rdata, output int unsigned polls);
      logic [48:0] captured;
      access_scan(jtag_word(op, byte_addr, data), JTAG_ACCESS_LEN, captured);
      polls = 0;
      do begin
        idle(poll_idle);
        access_scan(jtag_word(JTAG_OP_NOP, 16'h0, 32'h0), JTAG_ACCESS_LEN, captured);
        polls++;
      end while (captured[1:0] === JTAG_BUSY && polls < poll_limit);
      status = captured[1:0];
      rdata  = captured[47:16];
    endtask

    task read(input logic [15:0] byte_addr, output logic [1:0] status, output logic [31:0] rdata);
      int unsigned polls;
      access(JTAG_OP_READ, byte_addr, 32'h0, status, rdata, polls);
    endtask

    task write(input logic [15:0] byte_addr, input logic [31:0] data, output logic [1:0] status);
      logic [31:0] unused;
      int unsigned polls;
      access(JTAG_OP_WRITE, byte_addr, data, status, unused, polls);
    endtask

    // clear_busy(captured): CLEAR, which also captures the status before it
    task clear_busy(output logic [48:0] captured);
      access_scan(jtag_word(JTAG_OP_NOP, 16'h0, 32'h0, 1'b1), JTAG_ACCESS_LEN, captured);
    endtask

  endclass

endpackage

// The background processes run here rather than in the class, because
// every wait inside a class method is resumed by a Verilator model at each
// time step of every test.
interface mb_jtag_if (
    input logic ref_clk,  // phase reference for set_clock
    input logic tdo,
    input logic tdo_en
);

  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic jtag_unlock = 1'b0;  // set here, as a test may drive it before the initial block runs

  mb_jtag_pkg::mb_jtag_bfm bfm;  // set by the debugger that drives these pins

  // The TAP stays in reset until a test takes the port with test_reset().
  initial begin
    tck = 1'b0;
    trst_n = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
  end

  // tdo_o and tdo_en_o change on the falling edge only
  always @(tdo or tdo_en) begin
    if (tck === 1'b1 && trst_n === 1'b1 && bfm.check_en) begin
      if (bfm.tdo_edge_errors < 4) $error("jtag: tdo_o or tdo_en_o changed with tck high");
      bfm.tdo_edge_errors++;
    end
  end

  // IDLE CLOCKS
  always begin
    wait (bfm.free_run && !bfm.busy);
    bfm.idle_clock();
  end

endinterface
