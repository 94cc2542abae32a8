// Repair-chain load, update and solution-file rules of mb_mbist_rep.
module mb_mbist_rep_chk #(
    parameter int NMEM = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rst_ret_n,
    input logic               frz,
    input logic               sol_wr,
    input logic [ 2*NMEM-1:0] sol_state,
    input logic [42*NMEM-1:0] sol_word,
    input logic               load,
    input logic               load_abort,
    input logic               load_busy,
    input logic               load_done,
    input logic               load_ok,
    input logic               load_fault,
    input logic [        3:0] load_mem,
    input logic               rep_shift,
    input logic               rep_sdo,
    input logic               rep_sdi,
    input logic               rep_upd
);

  localparam int N = 42 * NMEM;  // chain length
  localparam int T_UPDATE = 2 * N + 4;  // load_i to rep_upd_o

  // LOAD HISTORY
  // The bits sent in this load are kept in order, so the second pass is
  // compared with what the first pass really sent.
  logic         start;
  logic [N-1:0] sent_q;
  int           shifts_q;
  int           age_q;  // cycles since load_i
  logic         bad_q;
  logic [  3:0] bad_mem_q;
  logic         cut_q;
  logic         upd_q;
  logic         mismatch;

  assign start    = load && !load_busy;
  assign mismatch = rep_shift && (shifts_q >= N) && (rep_sdi != sent_q[N-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q    <= '0;
      shifts_q  <= 0;
      age_q     <= 0;
      bad_q     <= 1'b0;
      bad_mem_q <= '0;
      cut_q     <= 1'b0;
      upd_q     <= 1'b0;
    end else if (start) begin
      shifts_q <= 0;
      age_q    <= 1;
      bad_q    <= 1'b0;
      cut_q    <= 1'b0;
      upd_q    <= 1'b0;
    end else begin
      age_q <= age_q + 1;
      if (rep_shift) begin
        sent_q   <= {sent_q[N-2:0], rep_sdo};
        shifts_q <= shifts_q + 1;
      end
      if (mismatch && !bad_q) begin
        bad_q     <= 1'b1;
        bad_mem_q <= 4'(NMEM - 1 - (shifts_q - N) / 42);
      end
      if (load_busy && (load_abort || frz) && !rep_upd && !upd_q) cut_q <= 1'b1;
      if (rep_upd) upd_q <= 1'b1;
    end
  end

  // HANDSHAKE
  a_load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !load_busy);

  a_busy_from_load :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(load_busy) |-> $past(start));

  a_busy_covers_load :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> load_busy [* 1: $] ##0 load_done);

  a_busy_ends_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |=> !load_busy);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ##[1:T_UPDATE+1] load_done);

  a_chain_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) (rep_shift || rep_upd) |-> load_busy);

  a_result_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (load_ok || load_fault) |-> load_done && !(load_ok && load_fault));

  // CHAIN
  a_shift_or_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(rep_shift && rep_upd));

  // Shift k of a pass sends C[N-1-k] of the file.
  a_stream_from_file :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_shift |-> rep_sdo == sol_word[N-1-(shifts_q%N)]);

  a_shift_count :
  assert property (@(posedge clk) disable iff (!rst_n) rep_shift |-> shifts_q < 2 * N);

  a_update_after_clean_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_upd |-> (shifts_q == 2 * N) && !bad_q && !cut_q && !upd_q && (age_q == T_UPDATE));

  a_update_reported :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> load_ok == upd_q);

  a_fault_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_done |-> (load_fault == bad_q) && (!bad_q || (load_mem == bad_mem_q)));

  a_fault_ends_load :
  assert property (@(posedge clk) disable iff (!rst_n) (mismatch && !bad_q) |-> ##[1:2] load_done);

  a_cut_ends_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      (load_busy && (load_abort || frz) && !rep_upd && !upd_q && !load_done) |=> load_done && !load_ok);

  // FREEZE AND FILE
  // A shift or update registered before the freeze still goes out in its
  // first cycle, as a collar access does.
  a_no_chain_in_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) (frz && $past(
      frz
  )) |-> !rep_shift && !rep_upd);

  a_file_held_in_freeze :
  assert property (@(posedge clk) disable iff (!rst_ret_n) frz |=> $stable(
      sol_state
  ) && $stable(
      sol_word
  ));

  a_file_held_in_load :
  assert property (@(posedge clk) disable iff (!rst_ret_n)
      (rst_n && load_busy && !load_done) |=> $stable(
      sol_state
  ) && $stable(
      sol_word
  ));

  a_no_flow_write_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) sol_wr |-> !load_busy);

  // COVERAGE
  c_update :
  cover property (@(posedge clk) disable iff (!rst_n) rep_upd);

  c_fault :
  cover property (@(posedge clk) disable iff (!rst_n) load_done && load_fault);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) load_busy && load_abort && !load_done);

endmodule

bind mb_mbist_rep mb_mbist_rep_chk #(
    .NMEM(NMEM)
) u_mb_mbist_rep_chk (
    .clk       (clk),
    .rst_n     (rst_clk_n),
    .rst_ret_n (rst_ret_clk_n),
    .frz       (frz),
    .sol_wr    (sol_wr_i),
    .sol_state (sol_state_o),
    .sol_word  (sol_word_o),
    .load      (load_i),
    .load_abort(load_abort_i),
    .load_busy (load_busy_o),
    .load_done (load_done_o),
    .load_ok   (load_ok_o),
    .load_fault(load_fault_o),
    .load_mem  (load_mem_o),
    .rep_shift (rep_shift_o),
    .rep_sdo   (rep_sdo_o),
    .rep_sdi   (rep_sdi_i),
    .rep_upd   (rep_upd_o)
);
