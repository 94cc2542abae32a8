// SRAM fault model and reference March runner of the memory-test testbench.
package mbist_tb_pkg;

  localparam int DEPTH = 4096;
  localparam int AW = 12;
  localparam int DW = 64;
  localparam int CW = 3;

  typedef enum int {
    FAULT_STUCK,
    FAULT_TRANSITION,
    FAULT_COUPLING
  } fault_kind_e;

  // value: stuck value, or the value a transition cannot reach, or the
  // aggressor's new value for a coupling fault (victim forced to force_value)
  typedef struct {
    fault_kind_e kind;
    int          addr;
    int          bit_index;
    bit          value;
    int          victim_addr;
    int          victim_bit;
    bit          force_value;
  } fault_t;

  typedef struct {
    int          mem;
    int          addr;
    int          elem;
    int          op;
    bit [DW-1:0] bits;
  } miscompare_t;

  class sram_model;
    bit     [DW-1:0] mem   [DEPTH];
    fault_t          faults[    $];

    function void fill(int seed);
      int unsigned s;
      s = seed;
      for (int a = 0; a < DEPTH; a++) begin
        s = s * 1103515245 + 12345;
        mem[a][31:0] = s;
        s = s * 1103515245 + 12345;
        mem[a][63:32] = s;
      end
    endfunction

    function void copy_from(sram_model other);
      mem = other.mem;
      faults = other.faults;
    endfunction

    function bit [DW-1:0] read(int a);
      bit [DW-1:0] value;
      value = mem[a];
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_STUCK && faults[i].addr == a) begin
          value[faults[i].bit_index] = faults[i].value;
        end
      end
      return value;
    endfunction

    function void write(int a, bit [DW-1:0] data, bit [DW-1:0] mask);
      bit [DW-1:0] old_value;
      bit [DW-1:0] new_value;
      old_value = mem[a];
      new_value = (old_value & ~mask) | (data & mask);
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_TRANSITION && faults[i].addr == a &&
            old_value[faults[i].bit_index] != faults[i].value &&
            new_value[faults[i].bit_index] == faults[i].value) begin
          new_value[faults[i].bit_index] = old_value[faults[i].bit_index];
        end
        if (faults[i].kind == FAULT_STUCK && faults[i].addr == a) begin
          new_value[faults[i].bit_index] = faults[i].value;
        end
      end
      mem[a] = new_value;
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_COUPLING && faults[i].addr == a &&
            old_value[faults[i].bit_index] != faults[i].value &&
            new_value[faults[i].bit_index] == faults[i].value) begin
          mem[faults[i].victim_addr][faults[i].victim_bit] = faults[i].force_value;
        end
      end
    endfunction
  endclass

  // REFERENCE MARCH
  function automatic bit [DW-1:0] background(int bg, int a);
    int row0;
    int col0;
    row0 = (a >> CW) & 1;
    col0 = a & 1;
    case (bg)
      0: return '0;
      1: return ((row0 ^ col0) != 0) ? {(DW / 2) {2'b10}} : {(DW / 2) {2'b01}};
      2: return (row0 != 0) ? '1 : '0;
      default: return (col0 != 0) ? '1 : '0;
    endcase
  endfunction

  function automatic int map_addr(int k, bit row_fast);
    if (!row_fast) return k;
    return ((k & ((1 << (AW - CW)) - 1)) << CW) | (k >> (AW - CW));
  endfunction

  // Element word: ops [11:0], count [14:12], direction [17:16].
  function automatic void run_march(sram_model m, int mem_index, bit [17:0] ucode[8], int last,
                                    int bg, bit row_fast, ref miscompare_t fails[$]);
    for (int e = 0; e <= last; e++) begin
      int dir;
      int count;
      dir   = ucode[e][17:16];
      count = ucode[e][14:12];
      if (dir == 3) continue;
      for (int step = 0; step < DEPTH; step++) begin
        int k;
        int a;
        k = (dir == 1) ? DEPTH - 1 - step : step;
        a = map_addr(k, row_fast);
        for (int o = 0; o < count; o++) begin
          bit          is_write;
          bit [DW-1:0] data;
          is_write = ucode[e][2*o+1];
          data = background(bg, a) ^ {DW{ucode[e][2*o]}};
          if (is_write) begin
            m.write(a, data, '1);
          end else begin
            bit [DW-1:0] value;
            value = m.read(a);
            if (value != data) begin
              miscompare_t f;
              f.mem  = mem_index;
              f.addr = a;
              f.elem = e;
              f.op   = o;
              f.bits = value ^ data;
              fails.push_back(f);
            end
          end
        end
      end
    end
  endfunction

  function automatic void run_transparent(sram_model m, int mem_index, int first, int words,
                                          ref miscompare_t fails[$]);
    for (int w = 0; w < words; w++) begin
      int          a;
      bit [DW-1:0] original;
      bit [DW-1:0] value;
      a = (first + w) % DEPTH;
      original = m.read(a);
      m.write(a, ~original, '1);
      value = m.read(a);
      if (value != ~original) fails.push_back('{mem_index, a, 0, 2, value ^ ~original});
      m.write(a, original, '1);
      value = m.read(a);
      if (value != original) fails.push_back('{mem_index, a, 0, 4, value ^ original});
    end
  endfunction

  function automatic void march_c(ref bit [17:0] ucode[8]);
    ucode[0] = 18'h21002;
    ucode[1] = 18'h0200C;
    ucode[2] = 18'h02009;
    ucode[3] = 18'h1200C;
    ucode[4] = 18'h12009;
    ucode[5] = 18'h21000;
    ucode[6] = 18'h0;
    ucode[7] = 18'h0;
  endfunction

endpackage
