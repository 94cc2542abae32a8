// AHB-Lite boot-image reader with a CRC-32 trailer check.
`include "mb_widths.vh"
module mb_crc (
    input wire clk,
    input wire rst_clk_n,
    input wire frz,

    // register bus, window 8
    input  wire        rb_sel_i,
    input  wire [11:0] rb_addr_i,
    input  wire [31:0] rb_wdata_i,
    input  wire        rb_wr_i,
    input  wire        rb_rd_i,
    output reg  [31:0] rb_rdata_o,
    output wire        rb_err_o,

    // engine handshake
    input  wire                  start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The owner field does not change how the image is read.
    input  wire [`MB_MODE_W-1:0] mode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  abort_i,
    output reg                   busy_o,
    output reg                   done_o,
    output reg  [ `MB_RES_W-1:0] result_o,

    // fault sources, bit 0 MB_SRC_IMG and bit 1 MB_SRC_IMG_CFG
    output reg  [             1:0] flt_evt_o,
    output wire [             1:0] flt_cause_o,
    output reg  [2*`MB_CODE_W-1:0] flt_code_o,
    output wire [2*`MB_ITEM_W-1:0] flt_item_o,

    // AHB-Lite master
    output wire [31:0] haddr_o,
    output wire [ 1:0] htrans_o,
    output wire [ 2:0] hburst_o,
    output wire [ 2:0] hsize_o,
    output wire        hwrite_o,
    output wire [ 3:0] hprot_o,
    output wire        hmastlock_o,
    output wire [31:0] hwdata_o,
    input  wire        hready_i,
    input  wire        hresp_i,
    input  wire [31:0] hrdata_i
);

  // The shared include holds every unit's codes, most of them unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REGISTER OFFSETS
  localparam [11:0] OFF_BASE = 12'h000;
  localparam [11:0] OFF_LEN = 12'h004;
  localparam [11:0] OFF_RETRY = 12'h008;
  localparam [11:0] OFF_STATUS = 12'h00C;
  localparam [11:0] OFF_CRC = 12'h010;
  localparam [11:0] OFF_TRAILER = 12'h014;
  localparam [11:0] OFF_ERR_ADDR = 12'h018;

  // FIELDS AND CONSTANTS
  localparam integer WORDS_W = 30;
  localparam integer RETRY_W = 4;
  localparam [RETRY_W-1:0] RETRY_RESET = 4'd2;
  localparam [3:0] BEATS_INCR16 = 4'd15;
  localparam [WORDS_W-1:0] WORDS_BURST = 30'd16;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;
  localparam [32:0] ADDR_SPACE_END = 33'h1_0000_0000;
  localparam integer OPEN_W = 32 + 2 + WORDS_W + 3 + 4;  // {haddr, htrans, left, hburst, beats}

  // AHB CODES
  localparam [1:0] HTRANS_IDLE = 2'b00;
  localparam [1:0] HTRANS_NONSEQ = 2'b10;
  localparam [1:0] HTRANS_SEQ = 2'b11;
  localparam [2:0] HBURST_SINGLE = 3'b000;
  localparam [2:0] HBURST_INCR16 = 3'b111;
  localparam [2:0] HSIZE_WORD = 3'b010;
  localparam [3:0] HPROT_DATA_PRIV = 4'b0011;

  // REGISTERS
  reg  [       31:0] crc_base_q;
  reg  [       31:0] crc_len_q;
  reg                crc_over_q;  // the image runs past the address space
  reg                crc_len_borrow_q;  // bits 17:2 of IMG_LEN all clear
  reg  [RETRY_W-1:0] crc_retry_cfg_q;
  reg                crc_ended_q;  // STATUS.DONE
  reg  [        2:0] crc_last_status_q;
  reg  [        7:0] crc_last_code_q;
  reg  [RETRY_W-1:0] crc_retries_q;
  reg  [       31:0] crc_value_q;
  reg  [       31:0] crc_trailer_q;
  reg  [       31:0] crc_err_addr_q;

  // RUN CONTROL
  reg                crc_run_q;
  reg                crc_halt_q;  // stopped early by abort or freeze
  reg  [RETRY_W-1:0] crc_retry_left_q;
  reg                crc_err_q;  // between the two ERROR response cycles

  // ADDRESS PHASE
  reg  [       31:0] crc_haddr_q;
  reg  [        1:0] crc_htrans_q;
  reg  [        2:0] crc_hburst_q;
  reg  [        3:0] crc_beats_q;  // SEQ beats left in the burst
  reg  [WORDS_W-1:0] crc_left_q;  // words left to issue after this one
  reg                crc_haddr_carry_q;  // bits 15:2 of the address all set
  reg                crc_left_borrow_q;  // bits 15:0 of the words left all clear

  // DATA PHASE
  reg                crc_dp_valid_q;
  reg  [       31:0] crc_dp_addr_q;
  reg                crc_dp_last_q;
  reg                crc_dp_trailer_q;
  reg  [WORDS_W-1:0] crc_dp_left_q;

  // CAPTURED BEAT
  reg                crc_valid_s1;
  reg  [       31:0] crc_data_s1;
  reg  [       31:0] crc_addr_s1;
  reg                crc_last_s1;
  reg                crc_trailer_s1;
  reg  [WORDS_W-1:0] crc_left_s1;

  // CRC STATE AND BURST RESTART POINT
  reg  [       31:0] crc_state_q;
  reg  [       31:0] crc_burst_state_q;
  reg  [       31:0] crc_restart_addr_q;
  reg  [WORDS_W-1:0] crc_restart_words_q;
  reg                crc_restart_borrow_q;  // bits 15:0 of the restart words all clear

  // DECODE
  wire               crc_stop;
  wire               crc_cfg_bad;
  wire [       31:0] crc_base_d;
  wire [       31:0] crc_len_d;
  wire [       32:0] crc_image_end;
  wire [WORDS_W-1:0] crc_words;
  wire               crc_start;
  wire               crc_accept;
  wire               crc_err_first;
  wire               crc_err_second;
  wire               crc_retry;
  wire               crc_commit;
  wire               crc_finish_trailer;
  wire               crc_finish_bus;
  wire               crc_finish_abort;
  wire [       31:0] crc_state_next;
  wire [       31:0] crc_haddr_next;
  wire [WORDS_W-1:0] crc_left_next;
  wire               crc_wr;
  wire               crc_rd;
  reg  [       31:0] crc_rdata_d;
  reg  [        2:0] crc_end_status_d;
  reg  [        7:0] crc_end_code_d;

  // Bit-serial form of the reflected CRC. Synthesis flattens it into one XOR tree per output bit.
  function [31:0] crc32_word;
    input [31:0] state;
    input [31:0] data;
    reg [31:0] value;
    integer bit_index;
    begin
      value = state ^ data;
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        value = value[0] ? ((value >> 1) ^ CRC_POLY_REFLECTED) : (value >> 1);
      end
      crc32_word = value;
    end
  endfunction

  // Address phase of the NONSEQ beat that opens a burst at addr with words
  // still to read, words_m1 being one less. An INCR16 burst must start
  // 64-byte aligned and have sixteen words to read.
  function [OPEN_W-1:0] burst_open;
    input [31:0] addr;
    input [WORDS_W-1:0] words;
    input [WORDS_W-1:0] words_m1;
    reg incr16;
    begin
      incr16 = (addr[5:0] == 6'd0) && (words >= WORDS_BURST);
      burst_open = {
        addr,
        HTRANS_NONSEQ,
        words_m1,
        incr16 ? HBURST_INCR16 : HBURST_SINGLE,
        incr16 ? BEATS_INCR16 : 4'd0
      };
    end
  endfunction

  // One less than a word count, from its two halves and the borrow of the
  // lower one, which the caller keeps in a register.
  function [WORDS_W-1:0] words_less_one;
    input [WORDS_W-1:0] words;
    input borrow;
    begin
      words_less_one = {
        words[WORDS_W-1:16] - {{(WORDS_W - 17) {1'b0}}, borrow}, words[15:0] - 16'd1
      };
    end
  endfunction

  // START CHECKS
  assign crc_words = crc_len_q[31:2];
  assign crc_cfg_bad = (crc_len_q[1:0] != 2'b00) ||
                       (crc_len_q < 32'd8) ||
                       (crc_base_q[1:0] != 2'b00) ||
                       crc_over_q;
  assign crc_start = start_i && !busy_o;

  // BUS EVENTS
  assign crc_stop = abort_i || frz;
  assign crc_accept = (crc_htrans_q != HTRANS_IDLE) && hready_i;
  assign crc_err_first = crc_dp_valid_q && !hready_i && hresp_i && !crc_err_q;
  assign crc_err_second = crc_err_q && hready_i;
  assign crc_retry = crc_err_second && !crc_stop && (crc_retry_left_q != {RETRY_W{1'b0}});

  // The carry into bit 16 of the address and the borrows into bit 16 of the
  // word counts come from registers that every load of a count or address
  // sets, so the halves of each increment and decrement do not chain.
  assign crc_haddr_next = {
    crc_haddr_q[31:16] + {15'd0, crc_haddr_carry_q}, crc_haddr_q[15:2] + 14'd1, crc_haddr_q[1:0]
  };
  assign crc_left_next = words_less_one(crc_left_q, crc_left_borrow_q);

  // CRC DATAPATH
  assign crc_state_next = crc32_word(crc_state_q, crc_data_s1);
  assign crc_commit = crc_valid_s1 && crc_last_s1 && !crc_trailer_s1;

  // RUN END
  assign crc_finish_trailer = crc_run_q && crc_valid_s1 && crc_trailer_s1;
  assign crc_finish_bus = crc_run_q && crc_err_second && !crc_stop &&
                          (crc_retry_left_q == {RETRY_W{1'b0}});
  assign crc_finish_abort = crc_run_q && crc_halt_q && !crc_dp_valid_q && !crc_valid_s1 &&
                            !crc_err_q;

  always @(*) begin
    crc_end_status_d = MB_ST_ABORTED;
    crc_end_code_d   = MB_CODE_NONE;
    if (crc_finish_trailer) begin
      if (~crc_state_q == crc_data_s1) begin
        crc_end_status_d = MB_ST_PASS;
      end else begin
        crc_end_status_d = MB_ST_FAIL;
        crc_end_code_d   = MB_CODE_IMG_CRC;
      end
    end else if (crc_finish_bus) begin
      crc_end_status_d = MB_ST_FAIL;
      crc_end_code_d   = MB_CODE_IMG_BUS;
    end
  end

  // ENGINE HANDSHAKE
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      crc_run_q <= 1'b0;
      busy_o    <= 1'b0;
      done_o    <= 1'b0;
      result_o  <= {MB_RES_W{1'b0}};
      flt_evt_o <= 2'b00;
      flt_code_o <= 16'h0000;
    end else begin
      done_o    <= 1'b0;
      flt_evt_o <= 2'b00;
      if (crc_start) begin
        busy_o <= 1'b1;
        if (crc_cfg_bad) begin
          done_o <= 1'b1;
          result_o <= {MB_ST_FAIL, MB_UNIT_CRC, MB_CODE_IMG_CFG, 8'h00};
          flt_evt_o <= 2'b10;
          flt_code_o <= {MB_CODE_IMG_CFG, MB_CODE_NONE};
        end else begin
          crc_run_q <= 1'b1;
        end
      end else if (done_o) begin
        busy_o <= 1'b0;
      end

      if (crc_finish_trailer || crc_finish_bus || crc_finish_abort) begin
        crc_run_q <= 1'b0;
        done_o <= 1'b1;
        result_o <= {crc_end_status_d, MB_UNIT_CRC, crc_end_code_d, 8'h00};
        if (crc_end_status_d == MB_ST_FAIL) begin
          flt_evt_o  <= 2'b01;
          flt_code_o <= {MB_CODE_NONE, crc_end_code_d};
        end
      end
    end
  end

  assign flt_cause_o = flt_evt_o;
  assign flt_item_o  = 16'h0000;

  // ADDRESS PHASE
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      crc_haddr_q  <= 32'h0000_0000;
      crc_htrans_q <= HTRANS_IDLE;
      crc_hburst_q <= HBURST_SINGLE;
      crc_beats_q  <= 4'd0;
      crc_left_q   <= {WORDS_W{1'b0}};
      crc_halt_q   <= 1'b0;
      crc_haddr_carry_q <= 1'b0;
      crc_left_borrow_q <= 1'b1;
    end else begin
      if (crc_start && !crc_cfg_bad) begin
        crc_halt_q <= 1'b0;
        {crc_haddr_q, crc_htrans_q, crc_left_q, crc_hburst_q, crc_beats_q} <=
            burst_open(crc_base_q, crc_words, words_less_one(crc_words, crc_len_borrow_q));
        crc_haddr_carry_q <= &crc_base_q[15:2];
        crc_left_borrow_q <= (crc_words[15:0] == 16'd1);
      end else if (crc_err_first) begin
        // Drop whatever waits in the address phase, as the second error cycle must be IDLE.
        crc_htrans_q <= HTRANS_IDLE;
      end else if (crc_err_second) begin
        if (crc_retry) begin
          {crc_haddr_q, crc_htrans_q, crc_left_q, crc_hburst_q, crc_beats_q} <=
              burst_open(crc_restart_addr_q, crc_restart_words_q,
                         words_less_one(crc_restart_words_q, crc_restart_borrow_q));
          crc_haddr_carry_q <= &crc_restart_addr_q[15:2];
          crc_left_borrow_q <= (crc_restart_words_q[15:0] == 16'd1);
        end else if (crc_stop) begin
          crc_halt_q <= 1'b1;
        end
      end else if (crc_accept) begin
        if (crc_beats_q != 4'd0) begin
          crc_haddr_q  <= crc_haddr_next;
          crc_haddr_carry_q <= &crc_haddr_next[15:2];
          crc_htrans_q <= HTRANS_SEQ;
          crc_beats_q  <= crc_beats_q - 1'b1;
          crc_left_q   <= crc_left_next;
          crc_left_borrow_q <= (crc_left_q[15:0] == 16'd1);
        end else if (crc_left_q == {WORDS_W{1'b0}}) begin
          crc_htrans_q <= HTRANS_IDLE;
        end else if (crc_stop) begin
          crc_htrans_q <= HTRANS_IDLE;
          crc_halt_q   <= 1'b1;
        end else begin
          {crc_haddr_q, crc_htrans_q, crc_left_q, crc_hburst_q, crc_beats_q} <=
              burst_open(crc_haddr_next, crc_left_q, crc_left_next);
          crc_haddr_carry_q <= &crc_haddr_next[15:2];
          crc_left_borrow_q <= (crc_left_q[15:0] == 16'd1);
        end
      end
    end
  end

  // DATA PHASE
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      crc_dp_valid_q   <= 1'b0;
      crc_dp_addr_q    <= 32'h0000_0000;
      crc_dp_last_q    <= 1'b0;
      crc_dp_trailer_q <= 1'b0;
      crc_dp_left_q    <= {WORDS_W{1'b0}};
      crc_err_q        <= 1'b0;
    end else begin
      if (hready_i) begin
        crc_dp_valid_q   <= crc_accept;
        crc_dp_addr_q    <= crc_haddr_q;
        crc_dp_last_q    <= (crc_beats_q == 4'd0);
        crc_dp_trailer_q <= (crc_left_q == {WORDS_W{1'b0}});
        crc_dp_left_q    <= crc_left_q;
      end

      if (crc_err_first) begin
        crc_err_q <= 1'b1;
      end else if (crc_err_second) begin
        crc_err_q <= 1'b0;
      end
    end
  end

  // BEAT CAPTURE
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      crc_valid_s1   <= 1'b0;
      crc_data_s1    <= 32'h0000_0000;
      crc_addr_s1    <= 32'h0000_0000;
      crc_last_s1    <= 1'b0;
      crc_trailer_s1 <= 1'b0;
      crc_left_s1    <= {WORDS_W{1'b0}};
    end else begin
      crc_valid_s1 <= crc_dp_valid_q && hready_i && !hresp_i;
      if (crc_dp_valid_q && hready_i && !hresp_i) begin
        crc_data_s1    <= hrdata_i;
        crc_addr_s1    <= crc_dp_addr_q;
        crc_last_s1    <= crc_dp_last_q;
        crc_trailer_s1 <= crc_dp_trailer_q;
        crc_left_s1    <= crc_dp_left_q;
      end
    end
  end

  // CRC STATE
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      crc_state_q         <= CRC_INIT;
      crc_burst_state_q   <= CRC_INIT;
      crc_restart_addr_q  <= 32'h0000_0000;
      crc_restart_words_q <= {WORDS_W{1'b0}};
      crc_restart_borrow_q <= 1'b1;
      crc_retry_left_q    <= {RETRY_W{1'b0}};
    end else begin
      if (crc_start) begin
        crc_state_q         <= CRC_INIT;
        crc_burst_state_q   <= CRC_INIT;
        crc_restart_addr_q  <= crc_base_q;
        crc_restart_words_q <= crc_words;
        crc_restart_borrow_q <= crc_len_borrow_q;
        crc_retry_left_q    <= crc_retry_cfg_q;
      end else if (crc_retry) begin
        crc_state_q      <= crc_burst_state_q;
        crc_retry_left_q <= crc_retry_left_q - 1'b1;
      end else if (crc_valid_s1 && !crc_trailer_s1) begin
        crc_state_q <= crc_state_next;
        if (crc_commit) begin
          crc_burst_state_q   <= crc_state_next;
          crc_restart_addr_q  <= crc_addr_s1 + 32'd4;
          crc_restart_words_q <= crc_left_s1;
          crc_restart_borrow_q <= (crc_left_s1[15:0] == 16'd0);
          crc_retry_left_q    <= crc_retry_cfg_q;
        end
      end
    end
  end

  // STATUS REGISTERS
  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      crc_ended_q       <= 1'b0;
      crc_last_status_q <= MB_ST_NOT_RUN;
      crc_last_code_q   <= MB_CODE_NONE;
      crc_retries_q     <= {RETRY_W{1'b0}};
      crc_value_q       <= 32'h0000_0000;
      crc_trailer_q     <= 32'h0000_0000;
      crc_err_addr_q    <= 32'h0000_0000;
    end else begin
      if (crc_start) begin
        crc_ended_q       <= crc_cfg_bad;
        crc_last_status_q <= crc_cfg_bad ? MB_ST_FAIL : MB_ST_NOT_RUN;
        crc_last_code_q   <= crc_cfg_bad ? MB_CODE_IMG_CFG : MB_CODE_NONE;
        crc_retries_q     <= {RETRY_W{1'b0}};
        crc_value_q       <= 32'h0000_0000;
        crc_trailer_q     <= 32'h0000_0000;
        crc_err_addr_q    <= 32'h0000_0000;
      end else begin
        if (crc_finish_trailer || crc_finish_bus || crc_finish_abort) begin
          crc_ended_q       <= 1'b1;
          crc_last_status_q <= crc_end_status_d;
          crc_last_code_q   <= crc_end_code_d;
        end
        if (crc_finish_trailer) begin
          crc_value_q   <= ~crc_state_q;
          crc_trailer_q <= crc_data_s1;
        end
        if (crc_err_first) begin
          crc_err_addr_q <= crc_dp_addr_q;
        end
        if (crc_retry && (crc_retries_q != {RETRY_W{1'b1}})) begin
          crc_retries_q <= crc_retries_q + 1'b1;
        end
      end
    end
  end

  // REGISTER WRITES
  assign crc_wr = rb_sel_i && rb_wr_i;
  assign crc_rd = rb_sel_i && rb_rd_i;

  // The end-of-image check and the borrow of the word count are taken with
  // every write, from the values being written, which keeps their carry
  // chains off the start path.
  assign crc_base_d = (crc_wr && (rb_addr_i == OFF_BASE)) ? rb_wdata_i : crc_base_q;
  assign crc_len_d = (crc_wr && (rb_addr_i == OFF_LEN)) ? rb_wdata_i : crc_len_q;
  assign crc_image_end = {1'b0, crc_base_d} + {1'b0, crc_len_d};

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      crc_base_q      <= 32'h0000_0000;
      crc_len_q       <= 32'h0000_0000;
      crc_retry_cfg_q <= RETRY_RESET;
      crc_over_q      <= 1'b0;
      crc_len_borrow_q <= 1'b1;
    end else if (crc_wr) begin
      crc_over_q <= (crc_image_end > ADDR_SPACE_END);
      crc_len_borrow_q <= (crc_len_d[17:2] == 16'd0);
      case (rb_addr_i)
        OFF_BASE:  crc_base_q <= rb_wdata_i;
        OFF_LEN:   crc_len_q <= rb_wdata_i;
        OFF_RETRY: crc_retry_cfg_q <= rb_wdata_i[RETRY_W-1:0];
        default:   ;
      endcase
    end
  end

  // REGISTER READS
  always @(*) begin
    case (rb_addr_i)
      OFF_BASE: crc_rdata_d = crc_base_q;
      OFF_LEN: crc_rdata_d = crc_len_q;
      OFF_RETRY: crc_rdata_d = {28'd0, crc_retry_cfg_q};
      OFF_STATUS:
      crc_rdata_d = {
        12'd0, crc_retries_q, crc_last_code_q, 3'd0, crc_last_status_q, crc_ended_q, busy_o
      };
      OFF_CRC: crc_rdata_d = crc_value_q;
      OFF_TRAILER: crc_rdata_d = crc_trailer_q;
      OFF_ERR_ADDR: crc_rdata_d = crc_err_addr_q;
      default: crc_rdata_d = 32'h0000_0000;
    endcase
  end

  always @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      rb_rdata_o <= 32'h0000_0000;
    end else if (crc_rd) begin
      rb_rdata_o <= crc_rdata_d;
    end
  end

  assign rb_err_o    = 1'b0;

  // AHB OUTPUTS
  assign haddr_o     = crc_haddr_q;
  assign htrans_o    = crc_htrans_q;
  assign hburst_o    = crc_hburst_q;
  assign hsize_o     = HSIZE_WORD;
  assign hwrite_o    = 1'b0;
  assign hprot_o     = HPROT_DATA_PRIV;
  assign hmastlock_o = 1'b0;
  assign hwdata_o    = 32'h0000_0000;

endmodule
