// Proof wrapper of the safety error timing and status clears of the fault collector.
module mb_fv_flt;

  localparam integer NSRC = 16;
  localparam [NSRC-1:0] FATAL = 16'b0011_0101_0010_1100;  // MB_SRC_FATAL
  localparam [15:0] MIN_ACT_RESET = 16'd1024;

  // FREE INPUTS
`ifdef FORMAL
  wire        clk;
  (* anyseq *) wire [NSRC-1:0] free_evt;
  (* anyseq *) wire [NSRC-1:0] free_cause;
  (* anyseq *) wire [     2:0] free_word;
  (* anyseq *) wire [    31:0] free_wdata;
  (* anyseq *) wire [     3:0] free_ctl;
`else
  reg             clk = 1'b0;
  reg  [NSRC-1:0] free_evt = '0;
  reg  [NSRC-1:0] free_cause = '0;
  reg  [     2:0] free_word = '0;
  reg  [    31:0] free_wdata = '0;
  reg  [     3:0] free_ctl = '0;
  integer         cycle = 0;
  integer         frozen = 0;  // fatal events in the freeze before the internal reset
  always #5 clk = !clk;
  always @(negedge clk) begin
    for (int s = 0; s < NSRC; s++) begin
      free_evt[s]   = ($urandom % 200) == 0;
      free_cause[s] = ($urandom % 4) == 0;
    end
    free_word  = $urandom;
    free_wdata = ($urandom % 2) ? $urandom : ($urandom % 40);
    free_ctl[0] = ($urandom % 2000) != 0;
    free_ctl[1] = ($urandom % 20000) != 0;
    free_ctl[2] = ($urandom % 3) == 0;
    free_ctl[3] = ($urandom % 3) == 0;
    cycle = cycle + 1;
    if (cycle == 200000) begin
      if (frozen == 0) $error("no fatal event fell in the freeze");
      else $display("%0d fatal events in the freeze\nTEST PASSED", frozen);
      $finish;
    end
  end
`endif

  // RESETS
  // The warm reset is held low for at least four cycles once it falls.
  reg  [1:0] hold_q = 2'd0;
  reg        started_q = 1'b0;
  wire       rst_n = (hold_q != 2'd0) ? 1'b0 : free_ctl[0];
  wire       rst_ret_n = started_q && free_ctl[1];
  wire       rst_clk_n;
  wire       rst_ret_clk_n;
  wire       frz;

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (hold_q != 2'd0) begin
      hold_q <= hold_q - 2'd1;
    end else if (!free_ctl[0]) begin
      hold_q <= 2'd3;
    end
  end

  mb_rst_ctrl u_rst_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_ret_n      (rst_ret_n),
      .rst_clk_n_o    (rst_clk_n),
      .rst_ret_clk_n_o(rst_ret_clk_n),
      .frz_o          (frz)
  );

  // SOURCES AND REGISTER BUS
  // Sources sit on the warm reset, and a cause is high in its event cycle.
  wire [NSRC-1:0] evt = free_evt & {NSRC{rst_clk_n}};
  wire [NSRC-1:0] cause = (free_cause & {NSRC{rst_clk_n}}) | evt;
  wire            wr = free_ctl[2] && rst_clk_n;
  wire            rd = free_ctl[3] && !free_ctl[2] && rst_clk_n;
  wire [    11:0] addr = {7'd0, free_word, 2'b00};
  wire [    31:0] rdata;
  wire            rb_err;
  wire            err_n;
  wire            irq;
  wire            clk_clr;

  mb_flt u_flt (
      .clk          (clk),
      .rst_clk_n    (rst_clk_n),
      .rst_ret_clk_n(rst_ret_clk_n),
      .frz          (frz),
      .rb_sel_i     (1'b1),
      .rb_addr_i    (addr),
      .rb_wdata_i   (free_wdata),
      .rb_wr_i      (wr),
      .rb_rd_i      (rd),
      .rb_rdata_o   (rdata),
      .rb_err_o     (rb_err),
      .flt_evt_i    (evt),
      .flt_cause_i  (cause),
      .flt_code_i   (128'd0),
      .flt_item_i   (128'd0),
      .reg_irq_i    (1'b0),
      .flt_err_n_o  (err_n),
      .irq_o        (irq),
      .flt_clk_clr_o(clk_clr)
  );

  // STATUS MODEL
  // Fatal bits follow the power-on reset and in the freeze take new events
  // but no clears. The other bits follow every reset.
  reg  [NSRC-1:0] model_status_q = '0;
  reg  [    15:0] model_min_act_q = MIN_ACT_RESET;
  wire [NSRC-1:0] w1c = (wr && (free_word == 3'd0)) ? free_wdata[NSRC-1:0] : '0;
  wire [NSRC-1:0] clear_ok = w1c & ~cause & ~evt;
  wire [NSRC-1:0] model_next = (model_status_q & ~clear_ok) | evt;
  wire            model_fatal = |(model_status_q & FATAL);

  always @(posedge clk) begin
    if (!rst_ret_clk_n) begin
      model_status_q <= '0;
    end else begin
      model_status_q <= ((frz ? (model_status_q | evt) : model_next) & FATAL) |
          ((rst_clk_n ? model_next : '0) & ~FATAL);
    end

    if (!rst_clk_n) begin
      model_min_act_q <= MIN_ACT_RESET;
    end else if (wr && (free_word == 3'd4)) begin
      model_min_act_q <= free_wdata[15:0];
    end
  end

  // HISTORY
  reg  [     2:0] ret_quiet_q = 3'd0;
  reg             read_q = 1'b0;
  reg  [NSRC-1:0] read_status_q = '0;
  reg             err_n_q = 1'b0;
  reg             fatal_q = 1'b0;
  reg  [     1:0] fatal_evt_q = 2'b00;
  reg  [NSRC-1:0] fatal_vec_q = '0;
  reg  [     1:0] frz_q = 2'b11;
  reg  [    16:0] low_q = 17'd0;  // cycles outside the freeze with err_n low
  reg  [    15:0] min_at_fall_q = 16'd0;
  reg  [    15:0] min_before_q = MIN_ACT_RESET;
  reg  [NSRC-1:0] clear_held_q = '0;
  reg  [NSRC-1:0] status_before_q = '0;
  reg             clear_check_q = 1'b0;

  wire            ret_ok = rst_ret_clk_n && (ret_quiet_q == 3'd7);
  wire            fatal_evt = |(evt & FATAL);

  always @(posedge clk) begin
    if (!rst_ret_clk_n) begin
      ret_quiet_q <= 3'd0;
    end else if (ret_quiet_q != 3'd7) begin
      ret_quiet_q <= ret_quiet_q + 3'd1;
    end
    read_q        <= rd && (free_word == 3'd0);
    read_status_q <= model_status_q;
    err_n_q       <= err_n;
    fatal_q       <= model_fatal;
    fatal_evt_q   <= {fatal_evt_q[0], fatal_evt};
    fatal_vec_q   <= evt & FATAL;
    frz_q         <= {frz_q[0], frz};

    // The timer is loaded at the edge where the error asserts, so it takes
    // the value that MIN_ACT held in the cycle before the fall is seen.
    // MIN_ACT is reset at once by the internal reset, and the error can
    // now assert in the freeze, also inside that reset.
    min_before_q <= rst_clk_n ? model_min_act_q : MIN_ACT_RESET;
    if (!rst_ret_clk_n) begin
      low_q         <= 17'd0;
      min_at_fall_q <= 16'd0;
    end else if (err_n_q && !err_n) begin
      low_q         <= {16'd0, !frz};
      min_at_fall_q <= min_before_q;
    end else if (!err_n && !frz && (low_q != 17'h1FFFF)) begin
      low_q <= low_q + 17'd1;
    end

    clear_check_q   <= rst_clk_n && !frz;
    clear_held_q    <= w1c & cause;
    status_before_q <= u_flt.status | evt;
  end

  // PROPERTIES
  wire [16:0] min_needed = (min_at_fall_q == 16'd0) ? 17'd1 : {1'b0, min_at_fall_q};
  wire        err_rise = !err_n_q && err_n;

  wire ok_status_read = !(read_q && rst_clk_n) || (rdata[NSRC-1:0] == read_status_q);
  wire ok_err_latency = !fatal_evt_q[1] || !err_n;
  wire ok_err_held = !err_rise || (!fatal_q && !model_fatal);
  wire ok_fatal_kept = (u_flt.status_ret_q & fatal_vec_q) == fatal_vec_q;
  wire ok_err_frozen = !err_rise || !frz_q[0];
  wire ok_min_active = !err_rise || (low_q >= min_needed);
  wire ok_live_clear = !(clear_check_q && rst_clk_n) ||
      ((u_flt.status & clear_held_q) == (status_before_q & clear_held_q));

  // Helpers that make the properties inductive.
  wire        fall_now = err_n_q && !err_n;
  wire [15:0] fall_min = fall_now ? min_before_q : min_at_fall_q;
  wire [16:0] fall_low = fall_now ? 17'd0 : low_q;
  wire [15:0] timer_expected = (fall_low >= {1'b0, fall_min}) ? 16'd0 : fall_min - fall_low[15:0];
  wire ok_model_fatal = (u_flt.status_ret_q & FATAL) == (model_status_q & FATAL);
  wire ok_model = (u_flt.status == model_status_q) && (u_flt.min_act_q == model_min_act_q);
  wire ok_timer = err_n || (u_flt.timer_q == timer_expected);
  wire helper_on = rst_ret_clk_n && (ret_quiet_q != 3'd0);

`ifdef FORMAL
  always @(posedge clk) begin
    if (helper_on) begin
      h_timer : assert (ok_timer);
      h_model_fatal : assert (ok_model_fatal);
    end
    if (helper_on && rst_clk_n) begin
      h_model : assert (ok_model);
    end
    if (started_q) begin
      p_status_read : assert (ok_status_read);
      p_live_clear : assert (ok_live_clear);
    end
    if (ret_ok) begin
      p_err_latency : assert (ok_err_latency);
      p_err_held : assert (ok_err_held);
      p_min_active : assert (ok_min_active);
      p_fatal_kept : assert (ok_fatal_kept);
      p_err_frozen : assert (ok_err_frozen);
    end
  end
`else
  always @(posedge clk) begin
    if (frz && rst_clk_n && fatal_evt) frozen = frozen + 1;
  end

  a_status_read :
  assert property (@(posedge clk) disable iff (!started_q)
      (rd && (free_word == 3'd0)) |=> !rst_clk_n || (rdata[NSRC-1:0] == $past(model_status_q)));

  a_live_clear :
  assert property (@(posedge clk) disable iff (!started_q)
      (rst_clk_n && !frz) |=> !rst_clk_n ||
      ((u_flt.status & $past(w1c & cause)) == ($past(u_flt.status | evt) & $past(w1c & cause))));

  a_err_latency :
  assert property (@(posedge clk) disable iff (!ret_ok) fatal_evt |-> ##2 !err_n);

  a_fatal_kept :
  assert property (@(posedge clk) disable iff (!ret_ok)
      fatal_evt |=> (u_flt.status_ret_q & $past(evt & FATAL)) == $past(evt & FATAL));

  a_err_frozen :
  assert property (@(posedge clk) disable iff (!ret_ok) $rose(err_n) |-> !$past(frz));

  a_err_held :
  assert property (@(posedge clk) disable iff (!ret_ok)
      $rose(err_n) |-> !$past(model_fatal) && !model_fatal);

  a_min_active :
  assert property (@(posedge clk) disable iff (!ret_ok) $rose(err_n) |-> low_q >= min_needed);
`endif

endmodule
