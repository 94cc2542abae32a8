module mb_sram_bfm #(
    parameter int DEPTH = 4096,
    parameter int ADDR_W = 12,
    parameter int WIDTH = 64,
    parameter int COL_W = 3,  // column address bits, the row is addr >> COL_W
    parameter int MAX_FAULTS = 32
) (
    input  logic              clk,
    input  logic              cs,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata,

    // repair chain
    input  logic        rep_shift,
    input  logic        rep_upd,
    input  logic        rep_si,
    output logic        rep_so,
    output logic [41:0] rep_word   // active repair word, for the testbench
);

  `include "mb_defs.vh"

  localparam int REP_W = MB_REP_WORD_W;
  localparam int ROW_WORDS = 1 << COL_W;

  typedef enum int {
    FAULT_NONE,
    FAULT_STUCK,         // cells read and stay at value
    FAULT_TRANSITION,    // cell cannot make the transition towards value
    FAULT_COUPLING_INV,  // victim inverts when the aggressor goes to value
    FAULT_COUPLING_SET   // victim is forced to set_value when the aggressor goes to value
  } fault_kind_t;

  typedef enum int {
    PLACE_ARRAY,
    PLACE_SPARE_ROW,  // addr is the word in the row
    PLACE_SPARE_COL   // addr is the word address, the bit is the spare's own
  } fault_place_t;

  // A stuck-at fault covers every address a with (a & addr_mask) == addr and
  // every bit set in bits, so one entry can hold a whole row or column.
  typedef struct {
    fault_kind_t      kind;
    int               addr;
    int               bit_index;
    bit               value;
    int               victim_addr;
    int               victim_bit;
    bit               set_value;
    fault_place_t     place;
    int               spare;
    int               addr_mask;
    logic [WIDTH-1:0] bits;
  } fault_t;

  logic        [WIDTH-1:0] mem           [     DEPTH];
  logic        [WIDTH-1:0] spare_row_mem [         2] [ROW_WORDS];
  logic                    spare_col_mem [         2] [    DEPTH];
  fault_t                  faults        [MAX_FAULTS];
  int unsigned             fault_count;

  bit                      check_en;  // unknown select is an error once set

  // REPAIR CHAIN AND LATCHES
  // Both start empty. The macro's latches have no reset, and a testbench
  // memory without a repair behaves as the old model did.
  logic        [REP_W-1:0] rep_chain = '0;
  logic        [REP_W-1:0] rep_active = '0;

  // FIGURES
  int unsigned             reads;
  int unsigned             writes;
  int unsigned             rep_updates;

  assign rep_so   = rep_chain[REP_W-1];
  assign rep_word = rep_active;

  always @(posedge clk) begin
    if (rep_upd === 1'b1) begin
      rep_active <= rep_chain;
      rep_updates <= rep_updates + 1;
      if ($isunknown(rep_chain)) $error("sram %m: update with an unknown repair word %h", rep_chain);
    end
    if (rep_shift === 1'b1) rep_chain <= {rep_chain[REP_W-2:0], rep_si};
    if (check_en && ($isunknown(rep_shift) || $isunknown(rep_upd))) begin
      $error("sram %m: unknown repair shift or update");
    end
  end

  // REPAIR DECODE
  // Spare row 0 wins over spare row 1 on the same row, and spare column 0
  // over spare column 1 on the same bit. A spare column replaces its bit in
  // a word that a spare row serves as well.
  function automatic int row_spare(input int a);
    int row;
    row = a >> COL_W;
    if (rep_active[MB_REP_ROW0+MB_REP_ROW_W] && int'(rep_active[MB_REP_ROW0+:MB_REP_ROW_W]) == row)
      return 0;
    if (rep_active[MB_REP_ROW1+MB_REP_ROW_W] && int'(rep_active[MB_REP_ROW1+:MB_REP_ROW_W]) == row)
      return 1;
    return -1;
  endfunction

  // col_bit(c): data bit of spare column c, -1 when off or beyond the word
  function automatic int col_bit(input int c);
    int base;
    int b;
    base = (c == 0) ? MB_REP_COL0 : MB_REP_COL1;
    if (!rep_active[base+MB_REP_BIT_W]) return -1;
    b = int'(rep_active[base+:MB_REP_BIT_W]);
    return (b < WIDTH) ? b : -1;
  endfunction

  function automatic logic [WIDTH-1:0] col_mask();
    logic [WIDTH-1:0] mask;
    mask = '0;
    for (int c = 0; c < 2; c++) if (col_bit(c) >= 0) mask[col_bit(c)] = 1'b1;
    return mask;
  endfunction

  // BACKDOOR
  // peek, poke and fill see the words as a read does through the active
  // repair, with no fault applied.
  function automatic logic [WIDTH-1:0] peek(input int a);
    logic [WIDTH-1:0] word;
    int s;
    s = row_spare(a);
    word = (s >= 0) ? spare_row_mem[s][a%ROW_WORDS] : mem[a];
    for (int c = 1; c >= 0; c--) if (col_bit(c) >= 0) word[col_bit(c)] = spare_col_mem[c][a];
    return word;
  endfunction

  task automatic poke(input int a, input logic [WIDTH-1:0] data);
    int s;
    s = row_spare(a);
    if (s >= 0) spare_row_mem[s][a%ROW_WORDS] = data;
    else mem[a] = data;
    for (int c = 0; c < 2; c++) if (col_bit(c) >= 0) spare_col_mem[c][a] = data[col_bit(c)];
  endtask

  task automatic fill(input logic [WIDTH-1:0] data);
    foreach (mem[i]) mem[i] = data;
    for (int s = 0; s < 2; s++) for (int w = 0; w < ROW_WORDS; w++) spare_row_mem[s][w] = data;
    for (int c = 0; c < 2; c++) begin
      bit value;
      value = (col_bit(c) >= 0) ? data[col_bit(c)] : 1'b0;
      for (int a = 0; a < DEPTH; a++) spare_col_mem[c][a] = value;
    end
  endtask

  function automatic logic [REP_W-1:0] rep_chain_word();
    return rep_chain;
  endfunction

  // rep_force(word): loads chain and latches at once, without a shift
  task automatic rep_force(input logic [REP_W-1:0] word);
    rep_chain  = word;
    rep_active = word;
  endtask

  // set_checks(on): report unknown select, for use after the reset of the driver
  task automatic set_checks(input bit on);
    check_en = on;
  endtask

  // FAULT INJECTION
  task automatic clear_faults();
    fault_count = 0;
  endtask

  // clear_spare_faults(): the array faults stay
  task automatic clear_spare_faults();
    int kept;
    kept = 0;
    for (int i = 0; i < fault_count; i++) begin
      if (faults[i].place == PLACE_ARRAY) begin
        faults[kept] = faults[i];
        kept++;
      end
    end
    fault_count = kept;
  endtask

  task automatic add_fault(input fault_t f);
    if (fault_count >= MAX_FAULTS) $fatal(1, "sram: more than %0d faults", MAX_FAULTS);
    faults[fault_count] = f;
    fault_count++;
  endtask

  function automatic fault_t new_fault(input fault_kind_t kind, input int a, input int b,
                                       input bit value);
    fault_t f;
    f = '{kind, a, b, value, 0, 0, 1'b0, PLACE_ARRAY, 0, DEPTH - 1, '0};
    f.bits[b] = 1'b1;
    return f;
  endfunction

  // stuck_at(addr, bit, value)
  task automatic stuck_at(input int a, input int b, input bit value);
    add_fault(new_fault(FAULT_STUCK, a, b, value));
    mem[a][b] = value;
  endtask

  // stuck_region(addr, addr_mask, bits, value): every matching array cell
  task automatic stuck_region(input int a, input int addr_mask, input logic [WIDTH-1:0] bits,
                              input bit value);
    fault_t f;
    f = new_fault(FAULT_STUCK, a & addr_mask, 0, value);
    f.addr_mask = addr_mask;
    f.bits = bits;
    add_fault(f);
    for (int i = 0; i < DEPTH; i++) begin
      if ((i & addr_mask) == f.addr) mem[i] = value ? (mem[i] | bits) : (mem[i] & ~bits);
    end
  endtask

  // spare_row_stuck(spare, word in row, bit, value)
  task automatic spare_row_stuck(input int s, input int w, input int b, input bit value);
    fault_t f;
    f = new_fault(FAULT_STUCK, w, b, value);
    f.place = PLACE_SPARE_ROW;
    f.spare = s;
    f.addr_mask = ROW_WORDS - 1;
    add_fault(f);
    spare_row_mem[s][w][b] = value;
  endtask

  // spare_col_stuck(spare, addr, value)
  task automatic spare_col_stuck(input int c, input int a, input bit value);
    fault_t f;
    f = new_fault(FAULT_STUCK, a, 0, value);
    f.place = PLACE_SPARE_COL;
    f.spare = c;
    add_fault(f);
    spare_col_mem[c][a] = value;
  endtask

  // transition_fault(addr, bit, value): the cell fails to go to value when it holds the other
  task automatic transition_fault(input int a, input int b, input bit value);
    add_fault(new_fault(FAULT_TRANSITION, a, b, value));
  endtask

  // coupling_inv(aggr_addr, aggr_bit, aggr_value, victim_addr, victim_bit)
  task automatic coupling_inv(input int a, input int b, input bit value, input int victim_a,
                              input int victim_b);
    fault_t f;
    f = new_fault(FAULT_COUPLING_INV, a, b, value);
    f.victim_addr = victim_a;
    f.victim_bit = victim_b;
    add_fault(f);
  endtask

  // coupling_set(aggr_addr, aggr_bit, aggr_value, victim_addr, victim_bit, set_value)
  task automatic coupling_set(input int a, input int b, input bit value, input int victim_a,
                              input int victim_b, input bit set_value);
    fault_t f;
    f = new_fault(FAULT_COUPLING_SET, a, b, value);
    f.victim_addr = victim_a;
    f.victim_bit = victim_b;
    f.set_value = set_value;
    add_fault(f);
  endtask

  function automatic bit hits(input int i, input fault_place_t place, input int spare, input int a);
    return faults[i].place == place && (place == PLACE_ARRAY || faults[i].spare == spare) &&
        (a & faults[i].addr_mask) == faults[i].addr;
  endfunction

  function automatic logic [WIDTH-1:0] apply_stuck(input logic [WIDTH-1:0] word, input int i);
    return faults[i].value ? (word | faults[i].bits) : (word & ~faults[i].bits);
  endfunction

  // ARRAY
  task automatic array_write(input int a, input logic [WIDTH-1:0] data,
                             input logic [WIDTH-1:0] mask);
    logic [WIDTH-1:0] old_word;
    logic [WIDTH-1:0] new_word;
    old_word = mem[a];
    new_word = (old_word & ~mask) | (data & mask);
    for (int i = 0; i < fault_count; i++) begin
      if (!hits(i, PLACE_ARRAY, 0, a)) continue;
      case (faults[i].kind)
        FAULT_STUCK: new_word = apply_stuck(new_word, i);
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
      if (!hits(i, PLACE_ARRAY, 0, a)) continue;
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

  function automatic logic [WIDTH-1:0] array_read(input int a);
    logic [WIDTH-1:0] word;
    word = mem[a];
    for (int i = 0; i < fault_count; i++) begin
      if (faults[i].kind == FAULT_STUCK && hits(i, PLACE_ARRAY, 0, a)) word = apply_stuck(word, i);
    end
    return word;
  endfunction

  // SPARE CELLS
  function automatic logic [WIDTH-1:0] spare_row_read(input int s, input int w);
    logic [WIDTH-1:0] word;
    word = spare_row_mem[s][w];
    for (int i = 0; i < fault_count; i++) begin
      if (faults[i].kind == FAULT_STUCK && hits(i, PLACE_SPARE_ROW, s, w)) word = apply_stuck(word, i);
    end
    return word;
  endfunction

  function automatic bit spare_col_read(input int c, input int a);
    bit value;
    value = spare_col_mem[c][a];
    for (int i = 0; i < fault_count; i++) begin
      if (faults[i].kind == FAULT_STUCK && hits(i, PLACE_SPARE_COL, c, a)) value = faults[i].value;
    end
    return value;
  endfunction

  // ACCESS THROUGH THE ACTIVE REPAIR
  // Replaced cells of the array are not written, so a bypassed aggressor
  // disturbs nothing.
  task automatic do_write(input int a, input logic [WIDTH-1:0] data, input logic [WIDTH-1:0] mask);
    logic [WIDTH-1:0] cell_mask;
    int s;
    cell_mask = mask & ~col_mask();
    s = row_spare(a);
    if (s >= 0) begin
      spare_row_mem[s][a%ROW_WORDS] = (spare_row_mem[s][a%ROW_WORDS] & ~cell_mask) |
          (data & cell_mask);
      spare_row_mem[s][a%ROW_WORDS] = spare_row_read(s, a % ROW_WORDS);
    end else begin
      array_write(a, data, cell_mask);
    end
    for (int c = 0; c < 2; c++) begin
      if (col_bit(c) >= 0 && mask[col_bit(c)]) begin
        spare_col_mem[c][a] = data[col_bit(c)];
        spare_col_mem[c][a] = spare_col_read(c, a);
      end
    end
  endtask

  function automatic logic [WIDTH-1:0] do_read(input int a);
    logic [WIDTH-1:0] word;
    int s;
    s = row_spare(a);
    word = (s >= 0) ? spare_row_read(s, a % ROW_WORDS) : array_read(a);
    for (int c = 1; c >= 0; c--) if (col_bit(c) >= 0) word[col_bit(c)] = spare_col_read(c, a);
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
