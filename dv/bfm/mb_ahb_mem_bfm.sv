module mb_ahb_mem_bfm #(
    parameter int MEM_BYTES = 1 << 20,
    parameter int MAX_ERR_ADDR = 8
) (
    input  logic        hclk,
    input  logic        hresetn,
    input  logic [31:0] haddr,
    input  logic [ 1:0] htrans,
    input  logic [ 2:0] hburst,
    input  logic [ 2:0] hsize,
    input  logic        hwrite,
    input  logic [ 3:0] hprot,
    input  logic        hmastlock,
    input  logic [31:0] hwdata,
    output logic        hready,
    output logic        hresp,
    output logic [31:0] hrdata
);

  localparam int WORDS = MEM_BYTES / 4;
  localparam int INDEX_W = $clog2(WORDS);
  localparam logic [1:0] TRANS_IDLE = 2'b00;
  localparam logic [1:0] TRANS_BUSY = 2'b01;
  localparam logic [1:0] TRANS_NONSEQ = 2'b10;
  localparam logic [1:0] TRANS_SEQ = 2'b11;
  localparam logic [2:0] BURST_SINGLE = 3'b000;
  localparam logic [2:0] BURST_INCR16 = 3'b111;

  logic [31:0] mem[WORDS];

  // SETTINGS
  int unsigned wait_min = 0;  // wait states per beat, drawn in [wait_min, wait_max]
  int unsigned wait_max = 0;
  logic [31:0] rng_state = 32'h1234_5678;
  logic [31:0] err_addr[MAX_ERR_ADDR];
  int unsigned err_count[MAX_ERR_ADDR];  // ERROR responses still to give at err_addr

  // FIGURES
  int unsigned beats;  // completed OKAY beats
  int unsigned bursts;  // INCR16 bursts started
  int unsigned singles;
  int unsigned error_responses;
  int unsigned protocol_errors;
  int unsigned busy_cycles;  // cycles with a data phase in flight

  initial begin
    foreach (err_count[i]) err_count[i] = 0;
  end

  // load_hex(file): $readmemh into the image, word 0 at address 0
  task automatic load_hex(input string file);
    $readmemh(file, mem);
  endtask

  // poke(addr, data) and peek(addr): one word of the image
  task automatic poke(input logic [31:0] addr, input logic [31:0] data);
    mem[addr[INDEX_W+1:2]] = data;
  endtask

  function automatic logic [31:0] peek(input logic [31:0] addr);
    return mem[addr[INDEX_W+1:2]];
  endfunction

  // fill(pattern): every word set to pattern
  task automatic fill(input logic [31:0] pattern);
    foreach (mem[i]) mem[i] = pattern;
  endtask

  // set_waits(min, max, seed): fixed when min equals max
  task automatic set_waits(input int unsigned min_waits, input int unsigned max_waits,
                           input logic [31:0] seed = 32'h1234_5678);
    wait_min  = min_waits;
    wait_max  = max_waits;
    rng_state = (seed == 0) ? 32'h1 : seed;
  endtask

  // set_error(addr, attempts): the next attempts beats at addr get ERROR
  task automatic set_error(input logic [31:0] addr, input int unsigned attempts);
    for (int i = 0; i < MAX_ERR_ADDR; i++) begin
      if (err_count[i] == 0 || err_addr[i] == addr) begin
        err_addr[i]  = addr;
        err_count[i] = attempts;
        return;
      end
    end
    $fatal(1, "ahb: more than %0d error addresses", MAX_ERR_ADDR);
  endtask

  // clear_stats(): figures back to zero
  task automatic clear_stats();
    beats = 0;
    bursts = 0;
    singles = 0;
    error_responses = 0;
    protocol_errors = 0;
    busy_cycles = 0;
  endtask

  function automatic int unsigned draw_waits();
    if (wait_max <= wait_min) return wait_min;
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return wait_min + (rng_state % (wait_max - wait_min + 1));
  endfunction

  function automatic bit take_error(input logic [31:0] addr);
    for (int i = 0; i < MAX_ERR_ADDR; i++) begin
      if (err_count[i] != 0 && err_addr[i] == addr) begin
        err_count[i]--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // DATA PHASE STATE
  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_WAIT,
    PHASE_ERR1,
    PHASE_ERR2
  } phase_t;

  phase_t             phase_q;
  logic        [31:0] data_addr_q;
  int unsigned        waits_left_q;
  logic        [31:0] burst_start_q;
  logic        [31:0] prev_addr_q;
  logic        [ 2:0] burst_q;
  int unsigned        burst_beat_q;
  logic               in_burst_q;

  wire                addr_valid = (htrans == TRANS_NONSEQ) || (htrans == TRANS_SEQ);

  always_comb begin
    hready = 1'b1;
    hresp  = 1'b0;
    case (phase_q)
      PHASE_WAIT: hready = (waits_left_q == 0);
      PHASE_ERR1: begin
        hready = 1'b0;
        hresp  = 1'b1;
      end
      PHASE_ERR2: hresp = 1'b1;
      default: ;
    endcase
  end

  // Read data is driven only in the cycle that completes an OKAY beat.
  always_comb begin
    hrdata = 32'hDEAD_BEEF;
    if (phase_q == PHASE_WAIT && waits_left_q == 0) hrdata = mem[data_addr_q[INDEX_W+1:2]];
  end

  task automatic protocol_error(input string what);
    protocol_errors++;
    $error("ahb: %s (haddr 0x%h htrans %0d)", what, haddr, htrans);
  endtask

  always @(posedge hclk or negedge hresetn) begin
    if (!hresetn) begin
      phase_q      <= PHASE_IDLE;
      data_addr_q  <= '0;
      waits_left_q <= 0;
      in_burst_q   <= 1'b0;
      burst_beat_q <= 0;
      burst_q      <= BURST_SINGLE;
    end else begin
      if (phase_q != PHASE_IDLE) busy_cycles <= busy_cycles + 1;

      // protocol on the address phase
      if (phase_q == PHASE_ERR2 && htrans != TRANS_IDLE) begin
        protocol_error("master not IDLE in the second ERROR cycle");
      end
      if (addr_valid && hready) begin
        if (hwrite !== 1'b0) protocol_error("write to a read-only image");
        if (hsize !== 3'b010) protocol_error("transfer size is not a word");
        if (haddr[1:0] !== 2'b00) protocol_error("unaligned address");
        if (htrans == TRANS_SEQ) begin
          if (!in_burst_q) protocol_error("SEQ without a burst");
          else if (haddr !== prev_addr_q + 32'd4) protocol_error("SEQ address does not increment");
          if (haddr[31:10] !== burst_start_q[31:10])
            protocol_error("burst crosses a 1 KiB boundary");
        end
        if (htrans == TRANS_NONSEQ && hburst == BURST_INCR16) begin
          if ({1'b0, haddr[9:0]} + 11'd60 > 11'd1023) begin
            protocol_error("INCR16 would cross a 1 KiB boundary");
          end
        end
        if (htrans == TRANS_NONSEQ && in_burst_q && burst_q == BURST_INCR16 && burst_beat_q != 16
            && phase_q != PHASE_ERR2) begin
          protocol_error("INCR16 cut short without an ERROR");
        end
        if (hburst !== BURST_SINGLE && hburst !== BURST_INCR16) begin
          protocol_error("burst type other than SINGLE or INCR16");
        end
      end

      // data phase
      case (phase_q)
        PHASE_WAIT: begin
          if (waits_left_q != 0) begin
            waits_left_q <= waits_left_q - 1;
          end else begin
            beats <= beats + 1;
            phase_q <= PHASE_IDLE;
          end
        end
        PHASE_ERR1: phase_q <= PHASE_ERR2;
        PHASE_ERR2: begin
          phase_q <= PHASE_IDLE;
          in_burst_q <= 1'b0;
        end
        default: ;
      endcase

      // address phase accepted
      if (addr_valid && hready && phase_q != PHASE_ERR2) begin
        data_addr_q <= haddr;
        prev_addr_q <= haddr;
        if (htrans == TRANS_NONSEQ) begin
          burst_start_q <= haddr;
          burst_q       <= hburst;
          burst_beat_q  <= 1;
          in_burst_q    <= (hburst == BURST_INCR16);
          if (hburst == BURST_INCR16) bursts <= bursts + 1;
          else singles <= singles + 1;
        end else begin
          burst_beat_q <= burst_beat_q + 1;
        end
        if (take_error(haddr)) begin
          error_responses <= error_responses + 1;
          phase_q <= PHASE_ERR1;
        end else begin
          phase_q      <= PHASE_WAIT;
          waits_left_q <= draw_waits();
        end
      end
    end
  end

endmodule
