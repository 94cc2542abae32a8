// Proof wrapper showing that the repair loader updates the macros only after a whole clean load.
module mb_fv_rep;

  // The loader is proved with 4-bit words on three memories, which keeps
  // the load at 29 cycles. Its simulation form runs 42-bit words on two.
  // The window and the file are checked as built, with two memories.
  localparam integer NMEM = 2;
  localparam integer WORD_W = 42;
`ifdef FORMAL
  localparam integer LOAD_MEM = 3;
  localparam integer LOAD_WORD = 4;
`else
  localparam integer LOAD_MEM = 2;
  localparam integer LOAD_WORD = 42;
`endif
  localparam integer N = LOAD_WORD * LOAD_MEM;  // chain length
  localparam integer AGE_W = 9;
  localparam [AGE_W-1:0] T_SHIFT = 3;  // first shift, in cycles after load_i
  localparam [AGE_W-1:0] T_UPDATE = 2 * N + 4;
  localparam [AGE_W-1:0] T_DONE = 2 * N + 5;
  localparam [AGE_W-1:0] T_HOLD = 2 * N + 1;  // first cycle of upd_hold_o
  localparam [AGE_W-1:0] SHIFTS = 2 * N;

  // FREE INPUTS
  // The chain input, the aborts, the freeze, the resets and the register
  // bus are free in every cycle. The flow writes the file only while no
  // load runs, as its specification asks.
`ifdef FORMAL
  wire clk;
  (* anyseq *) wire [7:0] free_ctl;
  (* anyseq *) wire [11:0] free_addr;
  (* anyseq *) wire [31:0] free_wdata;
  (* anyseq *) wire [3:0] free_mem;
  (* anyseq *) wire [1:0] free_state;
  (* anyseq *) wire [WORD_W-1:0] free_word;
  (* anyseq *) wire [N-1:0] free_file;
  (* anyseq *) wire free_sdi;
`else
  reg                  clk = 1'b0;
  reg     [       7:0] free_ctl = 8'd0;
  reg     [      11:0] free_addr = 12'd0;
  reg     [      31:0] free_wdata = 32'd0;
  reg     [       3:0] free_mem = 4'd0;
  reg     [       1:0] free_state = 2'd0;
  reg     [WORD_W-1:0] free_word = '0;
  reg     [     N-1:0] free_file = '0;
  reg                  free_sdi = 1'b0;
  integer              cycle = 0;
  integer              frz_left = 0;
  integer              flip_at = -1;  // shift of the current load that sees a flipped bit
  integer              n_load = 0;
  integer              n_update = 0;
  integer              n_fault = 0;
  integer              n_cut = 0;
  integer              n_refused = 0;
  always #5 clk = !clk;

  // The stimulus keeps aborts, freezes and resets rare, so most loads run
  // to the end, and corrupts one echo bit in about a third of the loads.
  always @(negedge clk) begin
    free_ctl[0] = ($urandom % 20000) != 0;  // power-on reset released
    free_ctl[1] = ($urandom % 6000) != 0;  // warm reset released
    if (frz_left > 0) frz_left = frz_left - 1;
    else if (($urandom % 4000) == 0) frz_left = 1 + $urandom % 6;
    free_ctl[2] = frz_left > 0;
    free_ctl[3] = ($urandom % 3000) == 0;  // abort
    free_ctl[4] = ($urandom % 40) == 0;  // load
    free_ctl[5] = ($urandom % 8) == 0;  // register access
    free_ctl[6] = ($urandom % 30) == 0;  // flow write
    free_ctl[7] = ($urandom % 50) == 0;  // flow busy, repaired
    free_addr = ($urandom % 2) ? {5'b00010, 5'($urandom), 2'b00} : {8'd0, 2'($urandom), 2'b00};
    free_wdata = $urandom;
    free_mem = $urandom % 3;
    free_state = $urandom;
    free_word = {$urandom, $urandom};
    free_sdi = $urandom;
    for (int b = 0; b < N; b++) free_file[b] = $urandom;
    cycle = cycle + 1;
    if (cycle == 200000) begin
      if (n_update < 20 || n_fault < 20 || n_cut < 5 || n_refused < 5) begin
        $display(
            "TEST FAILED: too few updates (%0d), faults (%0d), cut loads (%0d) or refusals (%0d)",
            n_update, n_fault, n_cut, n_refused);
        $fatal(1);
      end
      $display("loads %0d, updates %0d, faults %0d, cut %0d, refused writes %0d", n_load, n_update,
               n_fault, n_cut, n_refused);
      $display("TEST PASSED");
      $finish;
    end
  end
`endif

  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  wire                   ret_n = started_q && free_ctl[0];
  wire                   rst_n = ret_n && free_ctl[1];
  wire                   frz = free_ctl[2];
  wire                   abort = free_ctl[3];
  wire                   load = free_ctl[4];
  wire                   rb_sel = free_ctl[5];
  wire                   rb_wr = free_ctl[5] && free_wdata[31];
  wire                   rb_rd = free_ctl[5] && !free_wdata[31];
  wire                   flow_busy = free_ctl[7] || free_ctl[6];
  wire                   flow_repaired = free_ctl[7] && free_wdata[0];

  // WINDOW AND FILE
  wire [           31:0] rb_rdata;
  wire                   rb_err;
  wire                   en;
  wire [     2*NMEM-1:0] sol_state;
  wire [WORD_W*NMEM-1:0] sol_word;
  wire                   rep_busy;
  wire                   rep_done;
  wire                   rep_ok;
  wire                   rep_fault;
  wire [            3:0] rep_mem;
  wire                   rep_shift_full;
  wire                   rep_sdo_full;
  wire                   rep_upd_full;
  wire                   irq;
  wire                   sol_wr = free_ctl[6] && !rep_busy;

  mb_mbist_rep #(
      .NMEM(NMEM)
  ) u_rep (
      .clk            (clk),
      .rst_clk_n      (rst_n),
      .rst_ret_clk_n  (ret_n),
      .frz            (frz),
      .rb_sel_i       (rb_sel),
      .rb_addr_i      (free_addr),
      .rb_wdata_i     (free_wdata),
      .rb_wr_i        (rb_wr),
      .rb_rd_i        (rb_rd),
      .rb_rdata_o     (rb_rdata),
      .rb_err_o       (rb_err),
      .en_o           (en),
      .flow_busy_i    (flow_busy),
      .flow_repaired_i(flow_repaired),
      .sol_wr_i       (sol_wr),
      .sol_mem_i      (free_mem),
      .sol_state_i    (free_state),
      .sol_word_i     (free_word),
      .sol_state_o    (sol_state),
      .sol_word_o     (sol_word),
      .load_i         (load),
      .load_abort_i   (abort),
      .load_busy_o    (rep_busy),
      .load_done_o    (rep_done),
      .load_ok_o      (rep_ok),
      .load_fault_o   (rep_fault),
      .load_mem_o     (rep_mem),
      .rep_shift_o    (rep_shift_full),
      .rep_sdo_o      (rep_sdo_full),
      .rep_sdi_i      (free_sdi),
      .rep_upd_o      (rep_upd_full),
      .irq_o          (irq)
  );

  // LOADER
  // Its file holds during a load, which p_file shows for the real one.
  wire         load_busy;
  wire         load_done;
  wire         load_ok;
  wire         load_fault;
  wire [  3:0] load_mem;
  wire         rep_shift;
  wire         rep_sdo;
  wire         rep_upd;
  wire         upd_hold;
  wire         load_sdi;
  reg  [N-1:0] file_q = '0;

  always @(posedge clk) begin
    if (free_ctl[6] && !load_busy) file_q <= free_file;
  end

  mb_mbist_rep_load #(
      .NMEM  (LOAD_MEM),
      .WORD_W(LOAD_WORD)
  ) u_load (
      .clk         (clk),
      .rst_clk_n   (rst_n),
      .frz         (frz),
      .sol_word_i  (file_q),
      .load_i      (load),
      .load_abort_i(abort),
      .load_busy_o (load_busy),
      .load_done_o (load_done),
      .load_ok_o   (load_ok),
      .load_fault_o(load_fault),
      .load_mem_o  (load_mem),
      .rep_shift_o (rep_shift),
      .rep_sdo_o   (rep_sdo),
      .rep_sdi_i   (load_sdi),
      .rep_upd_o   (rep_upd),
      .upd_hold_o  (upd_hold)
  );

  // LOAD MODEL
  // Shift k of a pass sends C[N-1-k] of the file. In the second pass the
  // chain must return the bit sent at the same shift of the first, which is
  // the same file bit, since the file is shown below to hold during a load.
  wire                load_start = rst_n && load && !load_busy;
  reg                 in_load_q = 1'b0;
  reg     [AGE_W-1:0] age_q = '0;
  reg     [AGE_W-1:0] shifts_q = '0;
  reg                 bad_q = 1'b0;
  reg     [      1:0] bad_age_q = 2'd0;
  reg     [      3:0] first_mem_q = 4'd0;
  reg                 cut_q = 1'b0;
  reg                 cut_now_q = 1'b0;
  reg                 upd_seen_q = 1'b0;
  wire                second = shifts_q >= N;
  wire    [AGE_W-1:0] pos = second ? shifts_q - N : shifts_q;
  wire                expect_bit = file_q[N-1-pos];
  wire                mismatch = rep_shift && second && (load_sdi != expect_bit);
  wire                cut = in_load_q && (abort || frz) && !rep_upd && !upd_seen_q && !load_done;
  reg     [      3:0] pos_mem;
  integer             j;

  always @* begin
    pos_mem = 4'd0;
    for (j = 0; j < LOAD_MEM; j = j + 1) begin
      if (pos >= j * LOAD_WORD) pos_mem = 4'(LOAD_MEM - 1 - j);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_load_q <= 1'b0;
      cut_now_q <= 1'b0;
    end else if (load_start) begin
      in_load_q  <= 1'b1;
      age_q      <= 1;
      shifts_q   <= '0;
      bad_q      <= 1'b0;
      bad_age_q  <= 2'd0;
      cut_q      <= 1'b0;
      cut_now_q  <= 1'b0;
      upd_seen_q <= 1'b0;
    end else if (in_load_q) begin
      in_load_q <= !load_done;
      if (age_q != {AGE_W{1'b1}}) age_q <= age_q + 1'b1;
      if (rep_shift && shifts_q != {AGE_W{1'b1}}) shifts_q <= shifts_q + 1'b1;
      if (mismatch && !bad_q) begin
        bad_q       <= 1'b1;
        bad_age_q   <= 2'd1;
        first_mem_q <= pos_mem;
      end else if (bad_q && bad_age_q != 2'd3) begin
        bad_age_q <= bad_age_q + 2'd1;
      end
      cut_q      <= cut_q || cut;
      cut_now_q  <= cut;
      upd_seen_q <= upd_seen_q || rep_upd;
    end else begin
      cut_now_q <= 1'b0;
    end
  end

  // HISTORY
  reg frz_q = 1'b0;
  reg ret_q = 1'b0;
  reg hold_q = 1'b0;
  reg [2:0] upd_hold_q = 3'd0;  // upd_hold_o in the three cycles before
  reg [WORD_W*NMEM-1:0] word_q = '0;
  reg [2*NMEM-1:0] state_q = '0;

  wire sw_file_wr = rb_wr && ((free_addr[11:7] == 5'b00010) || (free_addr[11:2] == 10'h002));

  always @(posedge clk) begin
    frz_q <= frz;
    ret_q <= ret_n;
    upd_hold_q <= {upd_hold_q[1:0], rst_n && upd_hold};
    hold_q  <= (rst_n && rep_busy && !rep_done) || (sw_file_wr && !sol_wr && (flow_busy || rep_busy));
    word_q <= sol_word;
    state_q <= sol_state;
  end

  wire file_held = (sol_word == word_q) && (sol_state == state_q);

  // PROPERTIES
  wire ok_exclusive = !(rep_shift && rep_upd);
  wire ok_busy = load_busy == in_load_q;
  wire ok_bound = !in_load_q || (age_q <= T_DONE);
  wire ok_shift_slot = !rep_shift || (in_load_q && (age_q == shifts_q + T_SHIFT) && (shifts_q < SHIFTS));
  wire ok_shift_due = !(in_load_q && (age_q >= T_SHIFT) && (age_q < T_SHIFT + SHIFTS) && !bad_q && !cut_q) ||
      rep_shift;
  wire ok_stream = !rep_shift || (rep_sdo == expect_bit);
  wire ok_update = !rep_upd || (in_load_q && (shifts_q == SHIFTS) && (age_q == T_UPDATE) && !bad_q && !cut_q);
  wire ok_update_due = !(in_load_q && (age_q == T_UPDATE) && !bad_q && !cut_q) || rep_upd;
  wire ok_done_due = !(in_load_q && (age_q == T_DONE) && !bad_q && !cut_q) || (load_done && load_ok);
  wire ok_done = !load_done || (in_load_q && (load_ok == upd_seen_q) && (load_fault == bad_q) &&
      (!bad_q || (load_mem == first_mem_q)));
  wire ok_cut_ends = !cut_now_q || load_done;
  wire ok_fault_ends = !(in_load_q && (bad_age_q == 2'd2)) || load_done;
  wire ok_frz = !(frz && frz_q) || (!rep_shift && !rep_upd);
  wire ok_file = !(ret_q && ret_n && (frz_q || hold_q)) || file_held;
  wire ok_rep_exclusive = !(rep_shift_full && rep_upd_full);
  wire ok_hold_before = !rep_upd || (upd_hold_q == 3'b111);
  wire ok_hold_window = !upd_hold || (in_load_q && (age_q >= T_HOLD) && (age_q < T_UPDATE));
  wire ok_rep_frz = !(frz && frz_q) || (!rep_shift_full && !rep_upd_full);

`ifdef FORMAL
  assign load_sdi = free_sdi;

  always @(posedge clk) begin
    if (started_q && rst_n) begin
      p_exclusive : assert (ok_exclusive);
      p_busy : assert (ok_busy);
      p_bound : assert (ok_bound);
      p_shift_slot : assert (ok_shift_slot);
      p_shift_due : assert (ok_shift_due);
      p_stream : assert (ok_stream);
      p_update : assert (ok_update);
      p_update_due : assert (ok_update_due);
      p_done_due : assert (ok_done_due);
      p_done : assert (ok_done);
      p_cut_ends : assert (ok_cut_ends);
      p_fault_ends : assert (ok_fault_ends);
      p_frz : assert (ok_frz);
      p_rep_exclusive : assert (ok_rep_exclusive);
      p_rep_frz : assert (ok_rep_frz);
      p_hold_before : assert (ok_hold_before);
      p_hold_window : assert (ok_hold_window);
    end
    if (started_q) begin
      p_file : assert (ok_file);
    end
  end
`else
  // CHAIN MODEL
  reg [N-1:0] chain_q = '0;
  reg [AGE_W-1:0] sim_shift_q = '0;
  always @(posedge clk) begin
    if (load_start) flip_at <= (($urandom % 3) == 0) ? N + $urandom % N : -1;
    if (load_start) sim_shift_q <= '0;
    else if (rep_shift) sim_shift_q <= sim_shift_q + 1'b1;
    if (rep_shift) chain_q <= {chain_q[N-2:0], rep_sdo};
  end
  assign load_sdi = chain_q[N-1] ^ (rep_shift && (sim_shift_q == flip_at));

  always @(posedge clk) begin
    if (load_start) n_load <= n_load + 1;
    if (rep_upd) n_update <= n_update + 1;
    if (load_done && load_fault) n_fault <= n_fault + 1;
    if (rst_n && cut && !cut_q) n_cut <= n_cut + 1;
    if (rst_n && sw_file_wr && (flow_busy || rep_busy)) n_refused <= n_refused + 1;
  end

  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(rep_shift && rep_upd));

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_start |=> load_busy [* 1: $] ##0 load_done ##1 !load_busy);

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> ##[1:T_DONE] load_done);

  a_shift_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_shift |-> in_load_q && (age_q == shifts_q + T_SHIFT) && (shifts_q < SHIFTS));

  a_shift_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_start ##T_SHIFT (!bad_q && !cut_q) [* 1:SHIFTS] |-> rep_shift);

  a_stream :
  assert property (@(posedge clk) disable iff (!rst_n) rep_shift |-> rep_sdo == expect_bit);

  a_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_upd |-> in_load_q && (shifts_q == SHIFTS) && !bad_q && !cut_q && $past(
      load_start, T_UPDATE
  ));

  a_update_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_start ##1 (!bad_q && !cut_q) [* T_UPDATE] |-> rep_upd ##1 (load_done && load_ok));

  a_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_done |-> in_load_q && (load_ok == upd_seen_q) && (load_fault == bad_q) &&
      (!bad_q || (load_mem == first_mem_q)));

  a_cut_ends :
  assert property (@(posedge clk) disable iff (!rst_n) cut |=> load_done);

  a_fault_ends :
  assert property (@(posedge clk) disable iff (!rst_n) (mismatch && !bad_q) |-> ##[1:2] load_done);

  a_frz :
  assert property (@(posedge clk) disable iff (!rst_n) frz ##1 frz |-> !rep_shift && !rep_upd);

  a_file :
  assert property (@(posedge clk) disable iff (!ret_n)
      ((rst_n && rep_busy && !rep_done) || frz || (sw_file_wr && !sol_wr && (flow_busy || rep_busy)))
      |=> $stable(
      sol_word
  ) && $stable(
      sol_state
  ));

  a_rep_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(rep_shift_full && rep_upd_full));

  a_rep_frz :
  assert property (@(posedge clk) disable iff (!rst_n) frz ##1 frz |-> !rep_shift_full && !rep_upd_full);

  a_hold_before :
  assert property (@(posedge clk) disable iff (!rst_n) rep_upd |-> $past(
      upd_hold, 3
  ) && $past(
      upd_hold, 2
  ) && $past(
      upd_hold
  ));

  a_hold_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_hold |-> in_load_q && (age_q >= T_HOLD) && (age_q < T_UPDATE));
`endif

endmodule
