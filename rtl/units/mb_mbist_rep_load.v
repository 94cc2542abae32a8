// Repair-chain loader: sends the solution file twice and updates the macros on a clean echo.
`include "mb_widths.vh"
module mb_mbist_rep_load #(
    parameter integer NMEM   = 16,
    parameter integer WORD_W = `MB_REP_WORD_W  // smaller only in the proof
) (
    input  wire                   clk,
    input  wire                   rst_clk_n,
    input  wire                   frz,
    // solution file
    input  wire [WORD_W*NMEM-1:0] sol_word_i,
    // load handshake
    input  wire                   load_i,
    input  wire                   load_abort_i,
    output reg                    load_busy_o,
    output reg                    load_done_o,
    output reg                    load_ok_o,
    output reg                    load_fault_o,
    output reg  [            3:0] load_mem_o,
    // repair chain
    output reg                    rep_shift_o,
    output reg                    rep_sdo_o,
    input  wire                   rep_sdi_i,
    output reg                    rep_upd_o,
    // functional hold around the update
    output reg                    upd_hold_o
);

  localparam integer BIT_W = 6;
  localparam integer MEM_W = 4;
  localparam integer BIT_LAST = WORD_W - 1;
  localparam integer MEM_LAST = NMEM - 1;
  localparam [BIT_W-1:0] BIT_FIRST = BIT_LAST[BIT_W-1:0];
  localparam [MEM_W-1:0] MEM_FIRST = MEM_LAST[MEM_W-1:0];

  // LOADER STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;  // counting, fetching and shifting
  localparam [2:0] ST_CHECK = 3'd2;  // last echo bit registered
  localparam [2:0] ST_UPDATE = 3'd3;  // rep_upd_o high
  localparam [2:0] ST_DONE = 3'd4;

  reg     [       2:0] state_q;
  reg     [       2:0] state_d;
  wire                 stop;

  // count stage: position of the next bit to send
  reg                  cnt_valid_q;
  reg                  cnt_pass_q;
  reg     [ MEM_W-1:0] cnt_mem_q;
  reg     [ BIT_W-1:0] cnt_bit_q;
  wire                 cnt_last;

  // fetch stage: word of that bit
  reg                  fet_valid_q;
  reg                  fet_pass_q;
  reg                  fet_last_q;
  reg     [ MEM_W-1:0] fet_mem_q;
  reg     [ BIT_W-1:0] fet_bit_q;
  reg     [WORD_W-1:0] fet_word_q;
  reg     [WORD_W-1:0] fet_word_d;
  wire    [      63:0] fet_word_pad;  // a power of two for the bit select

  // shift stage: rep_shift_o and rep_sdo_o
  reg                  out_pass_q;
  reg                  out_last_q;
  reg     [ MEM_W-1:0] out_mem_q;

  reg                  fault_q;
  wire                 mismatch;
  integer              m;

  // STOP
  // A registered mismatch stops the load like an abort, so at most one
  // more shift follows the bad one.
  assign stop = load_abort_i || frz || fault_q;

  // STATE MACHINE
  always @(*) begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: begin
        if (load_i) state_d = ST_RUN;
      end
      ST_RUN: begin
        if (stop) state_d = ST_DONE;
        else if (rep_shift_o && out_last_q) state_d = ST_CHECK;
      end
      ST_CHECK: begin
        if (stop) state_d = ST_DONE;
        else state_d = ST_UPDATE;
      end
      ST_UPDATE: state_d = ST_DONE;
      default:   state_d = ST_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      state_q      <= ST_IDLE;
      load_busy_o  <= 1'b0;
      load_done_o  <= 1'b0;
      load_ok_o    <= 1'b0;
      load_fault_o <= 1'b0;
      rep_upd_o    <= 1'b0;
    end else begin
      state_q      <= state_d;
      load_busy_o  <= state_d != ST_IDLE;
      load_done_o  <= state_d == ST_DONE;
      load_ok_o    <= state_q == ST_UPDATE;
      load_fault_o <= (state_d == ST_DONE) && (fault_q || mismatch);
      rep_upd_o    <= (state_q == ST_CHECK) && !stop;
    end
  end

  // UPDATE HOLD
  // High in the three cycles before rep_upd_o, from the fetch of the last bit
  // to ST_CHECK. The collar ready flop lags the hold by one cycle, so the last
  // functional access reaches its macro two cycles before the update and its
  // read data is registered before the update edge.
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      upd_hold_o <= 1'b0;
    end else begin
      upd_hold_o <= !stop && ((cnt_valid_q && cnt_last) || (fet_valid_q && fet_last_q) ||
          (state_d == ST_CHECK));
    end
  end

  // COUNT STAGE
  // Memory NMEM-1 goes first and each word from bit 41 down, so the chain
  // sees C[42*NMEM-1] first.
  assign cnt_last = cnt_pass_q && (cnt_mem_q == {MEM_W{1'b0}}) && (cnt_bit_q == {BIT_W{1'b0}});

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      cnt_valid_q <= 1'b0;
      cnt_pass_q  <= 1'b0;
      cnt_mem_q   <= MEM_FIRST;
      cnt_bit_q   <= BIT_FIRST;
    end else if ((state_q == ST_IDLE) && load_i) begin
      cnt_valid_q <= 1'b1;
      cnt_pass_q  <= 1'b0;
      cnt_mem_q   <= MEM_FIRST;
      cnt_bit_q   <= BIT_FIRST;
    end else if (stop || !cnt_valid_q) begin
      cnt_valid_q <= 1'b0;
    end else if (cnt_bit_q != {BIT_W{1'b0}}) begin
      cnt_bit_q <= cnt_bit_q - 1'b1;
    end else begin
      cnt_bit_q <= BIT_FIRST;
      if (cnt_mem_q != {MEM_W{1'b0}}) begin
        cnt_mem_q <= cnt_mem_q - 1'b1;
      end else begin
        cnt_mem_q   <= MEM_FIRST;
        cnt_pass_q  <= 1'b1;
        cnt_valid_q <= !cnt_pass_q;
      end
    end
  end

  // FETCH STAGE
  always @(*) begin
    fet_word_d = {WORD_W{1'b0}};
    for (m = 0; m < NMEM; m = m + 1) begin
      if (cnt_mem_q == m[MEM_W-1:0]) fet_word_d = sol_word_i[m*WORD_W+:WORD_W];
    end
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      fet_valid_q <= 1'b0;
      fet_pass_q  <= 1'b0;
      fet_last_q  <= 1'b0;
      fet_mem_q   <= {MEM_W{1'b0}};
      fet_bit_q   <= {BIT_W{1'b0}};
      fet_word_q  <= {WORD_W{1'b0}};
    end else begin
      fet_valid_q <= cnt_valid_q && !stop;
      fet_pass_q  <= cnt_pass_q;
      fet_last_q  <= cnt_last;
      fet_mem_q   <= cnt_mem_q;
      fet_bit_q   <= cnt_bit_q;
      fet_word_q  <= fet_word_d;
    end
  end

  // SHIFT STAGE
  assign fet_word_pad = {{(64 - WORD_W) {1'b0}}, fet_word_q};

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rep_shift_o <= 1'b0;
      rep_sdo_o   <= 1'b0;
      out_pass_q  <= 1'b0;
      out_last_q  <= 1'b0;
      out_mem_q   <= {MEM_W{1'b0}};
    end else begin
      rep_shift_o <= fet_valid_q && !stop;
      rep_sdo_o   <= fet_word_pad[fet_bit_q];
      out_pass_q  <= fet_pass_q;
      out_last_q  <= fet_last_q;
      out_mem_q   <= fet_mem_q;
    end
  end

  // ECHO CHECK
  // In the second pass the bit leaving the chain is the one sent at the same
  // shift of the first pass, which is also the bit sent now. The file cannot
  // change during a load, so both passes are fetched from the same words.
  assign mismatch = rep_shift_o && out_pass_q && (rep_sdi_i != rep_sdo_o);

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      fault_q    <= 1'b0;
      load_mem_o <= 4'd0;
    end else if ((state_q == ST_IDLE) && load_i) begin
      fault_q <= 1'b0;
    end else if (mismatch && !fault_q) begin
      fault_q    <= 1'b1;
      load_mem_o <= out_mem_q;
    end
  end

endmodule
