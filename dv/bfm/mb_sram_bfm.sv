module mb_sram_bfm #(
    parameter int DEPTH = 4096,
    parameter int ADDR_W = 12,
    parameter int WIDTH = 64,
    parameter int MAX_FAULTS = 8
) (
    input  logic              clk,
    input  logic              cs,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata
);

  typedef enum int {
    FAULT_NONE,
    FAULT_STUCK,         // cell reads and stays at value
    FAULT_TRANSITION,    // cell cannot make the transition towards value
    FAULT_COUPLING_INV,  // victim inverts when the aggressor goes to value
    FAULT_COUPLING_SET   // victim is forced to set_value when the aggressor goes to value
  } fault_kind_t;

  typedef struct {
    fault_kind_t kind;
    int          addr;
    int          bit_index;
    bit          value;
    int          victim_addr;
    int          victim_bit;
    bit          set_value;
  } fault_t;

  logic        [WIDTH-1:0] mem                                              [     DEPTH];
  fault_t                  faults                                           [MAX_FAULTS];
  int unsigned             fault_count;

  bit                      check_en;  // unknown select is an error once set

  // FIGURES
  int unsigned             reads;
  int unsigned             writes;

  // peek(addr), poke(addr, data), fill(data): backdoor, faults not applied
  function automatic logic [WIDTH-1:0] peek(input int a);
    return mem[a];
  endfunction

  task automatic poke(input int a, input logic [WIDTH-1:0] data);
    mem[a] = data;
  endtask

  task automatic fill(input logic [WIDTH-1:0] data);
    foreach (mem[i]) mem[i] = data;
  endtask

  // set_checks(on): report unknown select, for use after the reset of the driver
  task automatic set_checks(input bit on);
    check_en = on;
  endtask

  // clear_faults(): remove every injected fault
  task automatic clear_faults();
    fault_count = 0;
  endtask

  task automatic add_fault(input fault_t f);
    if (fault_count >= MAX_FAULTS) $fatal(1, "sram: more than %0d faults", MAX_FAULTS);
    faults[fault_count] = f;
    fault_count++;
  endtask

  // stuck_at(addr, bit, value)
  task automatic stuck_at(input int a, input int b, input bit value);
    fault_t f;
    f = '{FAULT_STUCK, a, b, value, 0, 0, 1'b0};
    add_fault(f);
    mem[a][b] = value;
  endtask

  // transition_fault(addr, bit, value): the cell fails to go to value when it holds the other
  task automatic transition_fault(input int a, input int b, input bit value);
    fault_t f;
    f = '{FAULT_TRANSITION, a, b, value, 0, 0, 1'b0};
    add_fault(f);
  endtask

  // coupling_inv(aggr_addr, aggr_bit, aggr_value, victim_addr, victim_bit)
  task automatic coupling_inv(input int a, input int b, input bit value, input int victim_a,
                              input int victim_b);
    fault_t f;
    f = '{FAULT_COUPLING_INV, a, b, value, victim_a, victim_b, 1'b0};
    add_fault(f);
  endtask

  // coupling_set(aggr_addr, aggr_bit, aggr_value, victim_addr, victim_bit, set_value)
  task automatic coupling_set(input int a, input int b, input bit value, input int victim_a,
                              input int victim_b, input bit set_value);
    fault_t f;
    f = '{FAULT_COUPLING_SET, a, b, value, victim_a, victim_b, set_value};
    add_fault(f);
  endtask

  // ACCESS
  task automatic do_write(input int a, input logic [WIDTH-1:0] data, input logic [WIDTH-1:0] mask);
    logic [WIDTH-1:0] old_word;
    logic [WIDTH-1:0] new_word;
    old_word = mem[a];
    new_word = (old_word & ~mask) | (data & mask);
    for (int i = 0; i < fault_count; i++) begin
      if (faults[i].addr != a) continue;
      case (faults[i].kind)
        FAULT_STUCK: new_word[faults[i].bit_index] = faults[i].value;
        FAULT_TRANSITION: begin
          if (old_word[faults[i].bit_index] == !faults[i].value &&
              new_word[faults[i].bit_index] == faults[i].value) begin
            new_word[faults[i].bit_index] = !faults[i].value;
          end
        end
        default: ;
      endcase
    end
    mem[a] = new_word;

    // aggressor transitions
    for (int i = 0; i < fault_count; i++) begin
      if (faults[i].addr != a) continue;
      if (faults[i].kind != FAULT_COUPLING_INV && faults[i].kind != FAULT_COUPLING_SET) continue;
      if (old_word[faults[i].bit_index] != faults[i].value &&
          new_word[faults[i].bit_index] == faults[i].value) begin
        if (faults[i].kind == FAULT_COUPLING_INV) begin
          mem[faults[i].victim_addr][faults[i].victim_bit] =
              !mem[faults[i].victim_addr][faults[i].victim_bit];
        end else begin
          mem[faults[i].victim_addr][faults[i].victim_bit] = faults[i].set_value;
        end
      end
    end
  endtask

  function automatic logic [WIDTH-1:0] do_read(input int a);
    logic [WIDTH-1:0] word;
    word = mem[a];
    for (int i = 0; i < fault_count; i++) begin
      if (faults[i].kind == FAULT_STUCK && faults[i].addr == a) begin
        word[faults[i].bit_index] = faults[i].value;
      end
    end
    return word;
  endfunction

  always @(posedge clk) begin
    if (cs === 1'b1) begin
      if ($isunknown(addr) || $isunknown(we) || (we && $isunknown(wmask))) begin
        $error("sram %m: select with unknown address or write enable");
      end else if (int'(addr) >= DEPTH) begin
        $error("sram %m: address %0d out of range", addr);
      end else if (we) begin
        writes <= writes + 1;
        do_write(int'(addr), wdata, wmask);
      end else begin
        reads <= reads + 1;
        rdata <= do_read(int'(addr));
      end
    end else if (cs !== 1'b0 && check_en) begin
      $error("sram %m: unknown select");
    end
  end

endmodule
