// TAP CONTROLLER
typedef enum int {
  TAP_RESET,
  TAP_IDLE,
  TAP_SELECT_DR,
  TAP_CAPTURE_DR,
  TAP_SHIFT_DR,
  TAP_EXIT1_DR,
  TAP_PAUSE_DR,
  TAP_EXIT2_DR,
  TAP_UPDATE_DR,
  TAP_SELECT_IR,
  TAP_CAPTURE_IR,
  TAP_SHIFT_IR,
  TAP_EXIT1_IR,
  TAP_PAUSE_IR,
  TAP_EXIT2_IR,
  TAP_UPDATE_IR
} tap_state_t;

localparam int TAP_NSTATE = 16;

function automatic tap_state_t tap_next(input tap_state_t state, input bit tms);
  case (state)
    TAP_RESET: return tms ? TAP_RESET : TAP_IDLE;
    TAP_IDLE: return tms ? TAP_SELECT_DR : TAP_IDLE;
    TAP_SELECT_DR: return tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
    TAP_CAPTURE_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
    TAP_SHIFT_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
    TAP_EXIT1_DR: return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
    TAP_PAUSE_DR: return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
    TAP_EXIT2_DR: return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
    TAP_UPDATE_DR: return tms ? TAP_SELECT_DR : TAP_IDLE;
    TAP_SELECT_IR: return tms ? TAP_RESET : TAP_CAPTURE_IR;
    TAP_CAPTURE_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
    TAP_SHIFT_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
    TAP_EXIT1_IR: return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
    TAP_PAUSE_IR: return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
    TAP_EXIT2_IR: return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
    default: return tms ? TAP_SELECT_DR : TAP_IDLE;
  endcase
endfunction

function automatic bit tap_shifting(input tap_state_t state);
  return state == TAP_SHIFT_DR || state == TAP_SHIFT_IR;
endfunction

// tap_path(from, to): the shortest TMS sequence between two states, first bit first
function automatic void tap_path(input tap_state_t from, input tap_state_t to, output bit path[$]);
  bit seen[TAP_NSTATE];
  tap_state_t queue[$];
  tap_state_t parent[TAP_NSTATE];
  bit parent_tms[TAP_NSTATE];
  tap_state_t state;
  path.delete();
  foreach (seen[s]) seen[s] = 1'b0;
  seen[from] = 1'b1;
  queue.push_back(from);
  while (queue.size() != 0 && !seen[to]) begin
    state = queue.pop_front();
    for (int tms = 0; tms < 2; tms++) begin
      tap_state_t next;
      next = tap_next(state, tms[0]);
      if (!seen[next]) begin
        seen[next] = 1'b1;
        parent[next] = state;
        parent_tms[next] = tms[0];
        queue.push_back(next);
      end
    end
  end
  state = to;
  while (state != from) begin
    path.push_front(parent_tms[state]);
    state = parent[state];
  end
endfunction

// INSTRUCTIONS AND THE ACCESS REGISTER
localparam logic [4:0] JTAG_IR_IDCODE = 5'h01;
localparam logic [4:0] JTAG_IR_ACCESS = 5'h11;
localparam logic [4:0] JTAG_IR_BYPASS = 5'h1F;
localparam logic [4:0] JTAG_IR_CAPTURE = 5'b00001;
localparam logic [31:0] JTAG_IDCODE_DEFAULT = 32'h14D4_2001;
localparam int JTAG_ACCESS_LEN = 49;

localparam logic [1:0] JTAG_OP_NOP = 2'd0;
localparam logic [1:0] JTAG_OP_READ = 2'd1;
localparam logic [1:0] JTAG_OP_WRITE = 2'd2;
localparam logic [1:0] JTAG_OP_NOP3 = 2'd3;

localparam logic [1:0] JTAG_OK = 2'd0;
localparam logic [1:0] JTAG_FAILED = 2'd2;
localparam logic [1:0] JTAG_BUSY = 2'd3;

function automatic logic [48:0] jtag_word(input logic [1:0] op, input logic [15:0] byte_addr,
                                          input logic [31:0] data, input bit clear = 1'b0);
  return {clear, data, byte_addr[15:2], op};
endfunction

function automatic string jtag_status_name(input logic [1:0] status);
  case (status)
    JTAG_OK: return "ok";
    JTAG_FAILED: return "failed";
    JTAG_BUSY: return "busy";
    default: return "invalid";
  endcase
endfunction

// CROSSING TIMING
// Cycles are counted from the tck edge that flips the request toggle, which
// comes JTAG_TOGGLE_EDGES tck edges after the update edge. Cycle c ends at
// the c-th rising edge of clk after the flip.
localparam int JTAG_TOGGLE_EDGES = 1;  // tck edges from the update edge to the request toggle
localparam int JTAG_SAMPLE_EDGE = 2;  // the copy sees unlock and trst levels from before this edge
localparam int JTAG_COPY_EDGE = 4;
localparam int JTAG_BUS_CYCLE = JTAG_COPY_EDGE + 2;  // moved one on by an APB access cycle
localparam int JTAG_MAX_CLK = 8;  // update to acknowledge in tck, clk part
localparam int JTAG_MAX_TCK = 4;  // and tck part
localparam int WARM_FREEZE_DELAY = 3;  // rst_n low in cycle c freezes cycle c + 3

// The freeze falls a cycle after the internal reset is released, so it
// lasts one cycle longer after the rise of rst_n than it took to rise.
localparam int WARM_RELEASE_DELAY = WARM_FREEZE_DELAY + 1;  // rst_n high in cycle c frees cycle c + 4

typedef enum int {
  UPD_BAD_SCAN,
  UPD_CLEAR,
  UPD_NOP,
  UPD_DROPPED,
  UPD_STICKY,
  UPD_ACCEPTED
} jtag_update_t;

// What the debugger sees of JTAG accesses, from the ACCESS register rules.
// The tests settle each accepted access with complete() once its result is
// known, or leave it pending while clk is stopped.
class mb_tlm_jtag;
  int          build;
  logic [31:0] idcode;

  // TCK SIDE
  bit          sticky;
  bit          bad_scan;
  bit          pending;
  bit          have_result;
  logic [ 1:0] result;
  bit          result_read;
  logic [31:0] result_data;

  // HELD FIELDS OF THE LATEST ACCEPTED UPDATE
  logic [ 1:0] held_op;
  logic [13:0] held_addr;
  logic [31:0] held_data;

  // FIGURES
  int unsigned accepted;
  int unsigned dropped;
  int unsigned cleared;
  int unsigned bad_scans;

  function new(int build_sel = 0, logic [31:0] idcode_value = JTAG_IDCODE_DEFAULT);
    build  = build_sel;
    idcode = idcode_value;
    power_on_reset();
  endfunction

  function void power_on_reset();
    sticky = 1'b0;
    bad_scan = 1'b0;
    pending = 1'b0;
    have_result = 1'b0;
    result = JTAG_OK;
    result_read = 1'b0;
    result_data = '0;
    held_op = '0;
    held_addr = '0;
    held_data = '0;
  endfunction

  // test_reset(): trst_n_i low keeps the held fields, the toggle and the result
  function void test_reset();
    sticky   = 1'b0;
    bad_scan = 1'b0;
  endfunction

  // cancel(): trst_n_i fell between an accepted update and its toggle edge.
  // The held fields keep the cancelled request, so a later capture can show
  // its ADDR, while the result stays that of the access before it.
  function void cancel();
    test_reset();
    pending = 1'b0;
    accepted--;
  endfunction

  // update(word, count): Update-DR of ACCESS after count shifts
  function jtag_update_t update(logic [48:0] word, int count);
    if (count != JTAG_ACCESS_LEN) begin
      bad_scan = 1'b1;
      bad_scans++;
      return UPD_BAD_SCAN;
    end
    if (word[48]) begin
      sticky = 1'b0;
      cleared++;
      return UPD_CLEAR;
    end
    if (word[1:0] == JTAG_OP_NOP || word[1:0] == JTAG_OP_NOP3) return UPD_NOP;
    if (sticky) begin
      dropped++;
      return UPD_DROPPED;
    end
    if (pending) begin
      sticky = 1'b1;
      dropped++;
      return UPD_STICKY;
    end
    held_op = word[1:0];
    held_addr = word[15:2];
    held_data = word[47:16];
    pending = 1'b1;
    accepted++;
    return UPD_ACCEPTED;
  endfunction

  // complete(failed, data): the acknowledge of the pending access has reached tck
  function void complete(bit failed, logic [31:0] data = '0);
    pending = 1'b0;
    have_result = 1'b1;
    result = failed ? JTAG_FAILED : JTAG_OK;
    result_read = (held_op == JTAG_OP_READ);
    result_data = (!failed && result_read) ? data : '0;
  endfunction

  // status(): STATUS of the next Capture-DR
  function logic [1:0] status();
    if (sticky) return JTAG_BUSY;
    if (bad_scan) return JTAG_FAILED;
    if (pending) return JTAG_BUSY;
    return have_result ? result : JTAG_OK;
  endfunction

  // capture(): the whole captured word, then the bad-scan flag clears
  function logic [48:0] capture();
    logic [1:0] st;
    logic [31:0] data;
    st = status();
    data = (st == JTAG_OK && result_read && !pending) ? result_data : '0;
    bad_scan = 1'b0;
    return {1'b0, data, held_addr, st};
  endfunction

  // CLK SIDE
  function bit unmapped(logic [13:0] word_addr);
    int window;
    window = word_addr[13:10];
    return window >= 11 || (window == 9 && build == 1);
  endfunction

  // fails_at_copy(addr, unlocked, warm, trst_low): the access ends failed at its copy edge
  function bit fails_at_copy(logic [13:0] word_addr, bit unlocked, bit warm, bit trst_low);
    return !unlocked || warm || trst_low || unmapped(word_addr);
  endfunction

  // level_at_copy(change_cycle): a level through two synchronizer flops that
  // changes in cycle change_cycle is seen at the copy edge
  function bit level_at_copy(int change_cycle);
    return change_cycle <= JTAG_SAMPLE_EDGE;
  endfunction

  // warm_fails(reset_cycle): rst_n falls in that cycle and stays low; the
  // access fails when the freeze covers its copy edge or its bus cycle
  function bit warm_fails(int reset_cycle, int bus);
    return reset_cycle + WARM_FREEZE_DELAY <= bus;
  endfunction

  // warm_release_fails(rise_cycle): rst_n rises in that cycle after a long
  // warm reset; the access fails when the freeze still covers its copy edge
  function bit warm_release_fails(int rise_cycle);
    return rise_cycle + WARM_RELEASE_DELAY > JTAG_COPY_EDGE;
  endfunction

  // bus_cycle(apb_access): the bus cycle of an access when an APB transfer
  // has its first access cycle in apb_access (0 for none)
  function int bus_cycle(int apb_access = 0);
    return (apb_access == JTAG_BUS_CYCLE) ? JTAG_BUS_CYCLE + 1 : JTAG_BUS_CYCLE;
  endfunction

  // apb_access_cycle(posted): first access cycle of an APB transfer posted
  // right after the rising edge that ends cycle posted
  function int apb_access_cycle(int posted);
    return posted + 2;
  endfunction

  // earliest_ns(clk_ns, tck_ns): a capture before this time after the
  // update edge finds the access pending; the write acknowledge leaves at
  // the end of the bus cycle and takes two tck edges to arrive
  function real earliest_ns(real clk_ns, real tck_ns);
    return (JTAG_BUS_CYCLE - 1) * clk_ns + (2.0 + JTAG_TOGGLE_EDGES) * tck_ns;
  endfunction

  // latest_ns(clk_ns, tck_ns): update edge to the acknowledge in tck
  function real latest_ns(real clk_ns, real tck_ns);
    return JTAG_MAX_CLK * clk_ns + JTAG_MAX_TCK * tck_ns;
  endfunction
endclass
