// AHB-Lite master rules and engine handshake of the boot-image reader.
module mb_crc_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic        abort,
    input logic        frz,
    input logic        busy,
    input logic        done,
    input logic [ 2:0] status,
    input logic [31:0] haddr,
    input logic [ 1:0] htrans,
    input logic [ 2:0] hburst,
    input logic [ 2:0] hsize,
    input logic        hwrite,
    input logic        hready,
    input logic        hresp
);

  localparam logic [1:0] IDLE = 2'b00;
  localparam logic [1:0] BUSY = 2'b01;
  localparam logic [1:0] NONSEQ = 2'b10;
  localparam logic [1:0] SEQ = 2'b11;
  localparam logic [2:0] SINGLE = 3'b000;
  localparam logic [2:0] INCR16 = 3'b111;
  localparam logic [2:0] ST_PASS = 3'd1;
  localparam logic [2:0] ST_FAIL = 3'd2;
  localparam logic [2:0] ST_ABORTED = 3'd5;

  // The reset clears the checker's own state and also gates the properties,
  // which Verilator reports as a mixed use.
  /* verilator lint_off SYNCASYNCNET */

  // BUS MODEL
  logic        active;
  logic        accept;
  logic        data_phase_q;
  logic        error_first;
  logic        error_q;
  logic [ 3:0] beats_left_q;
  logic [31:0] last_addr_q;

  assign active = (htrans == NONSEQ) || (htrans == SEQ);
  assign accept = active && hready;
  assign error_first = data_phase_q && !hready && hresp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_phase_q <= 1'b0;
      error_q      <= 1'b0;
      beats_left_q <= 4'd0;
      last_addr_q  <= 32'd0;
    end else begin
      if (hready) begin
        data_phase_q <= accept;
      end
      if (error_first) begin
        error_q      <= 1'b1;
        beats_left_q <= 4'd0;
      end else if (hready) begin
        error_q <= 1'b0;
      end
      if (accept) begin
        last_addr_q <= haddr;
        if (htrans == NONSEQ) begin
          beats_left_q <= (hburst == INCR16) ? 4'd15 : 4'd0;
        end else begin
          beats_left_q <= beats_left_q - 4'd1;
        end
      end
    end
  end

  // TRANSFER ATTRIBUTES
  a_no_busy_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) htrans != BUSY);

  a_read_word_only :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> (!hwrite && hsize == 3'b010));

  a_word_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> haddr[1:0] == 2'b00);

  a_burst_kind :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> (hburst == SINGLE || hburst == INCR16));

  a_incr16_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (htrans == NONSEQ && hburst == INCR16) |-> haddr[5:0] == 6'd0);

  // WAIT STATES
  a_hold_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active && !hready && !error_first) |=> ($stable(
      htrans
  ) && $stable(
      haddr
  ) && $stable(
      hburst
  )));

  a_idle_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) error_first |=> htrans == IDLE);

  // BURST SEQUENCE
  a_seq_inside_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    (htrans == SEQ) |-> (beats_left_q != 4'd0 && hburst == INCR16 && haddr == last_addr_q + 32'd4));

  a_no_early_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    (beats_left_q != 4'd0 && !error_first && !error_q) |-> htrans == SEQ);

  // ENGINE HANDSHAKE
  a_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_busy_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) (busy && !done) |=> busy);

  a_idle_bus_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (htrans == IDLE && !data_phase_q));

  a_result_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> (status == ST_PASS || status == ST_FAIL || status == ST_ABORTED));

  a_no_bus_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (!busy && !start) |-> htrans == IDLE);

  a_abort_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    (done && status == ST_ABORTED) |-> (abort || frz || $past(
      abort
  ) || $past(
      frz
  )));

  // COVERAGE
  c_error_retry :
  cover property (@(posedge clk) disable iff (!rst_n) error_q && hready ##1 htrans == NONSEQ);

  c_wait_in_burst :
  cover property (@(posedge clk) disable iff (!rst_n) htrans == SEQ && !hready);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mb_crc mb_crc_chk u_mb_crc_chk (
    .clk   (clk),
    .rst_n (rst_clk_n),
    .start (start_i),
    .abort (abort_i),
    .frz   (frz),
    .busy  (busy_o),
    .done  (done_o),
    .status(result_o[22:20]),
    .haddr (haddr_o),
    .htrans(htrans_o),
    .hburst(hburst_o),
    .hsize (hsize_o),
    .hwrite(hwrite_o),
    .hready(hready_i),
    .hresp (hresp_i)
);
