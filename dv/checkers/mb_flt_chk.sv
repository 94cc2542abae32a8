// Safety error and status checks bound into mb_flt.
module mb_flt_chk (
    input logic        clk,
    input logic        rst_clk_n,
    input logic        rst_ret_clk_n,
    input logic        frz,
    input logic [15:0] flt_evt_i,
    input logic [15:0] flt_cause_i,
    input logic        reg_irq_i,
    input logic        flt_err_n_o,
    input logic        irq_o,
    input logic        flt_clk_clr_o,
    input logic [15:0] status,
    input logic [15:0] irq_en_q,
    input logic [15:0] min_act_q
);

  // The shared table is included whole and each checker uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The power-on reset clears the checker's own counters and also gates
  // the properties, which Verilator reports as a mixed use.
  /* verilator lint_off SYNCASYNCNET */

  logic        fatal_set;
  logic        fatal_evt;
  logic [16:0] low_cycles_q;  // cycles low outside the freeze
  logic [15:0] min_act_prev_q;
  logic [15:0] min_act_at_fall_q;
  logic        err_n_prev_q;

  assign fatal_set = |(status & MB_SRC_FATAL);
  assign fatal_evt = |(flt_evt_i & MB_SRC_FATAL);

  // ERROR LATENCY
  // The event is registered by its source at E0, so err_n is low by the
  // third edge after the event cycle starts at the latest. This holds in
  // the freeze too, up to the internal reset.
  a_err_latency :
  assert property (@(posedge clk) disable iff (!rst_ret_clk_n)
      fatal_evt |-> ##[1:3] !flt_err_n_o);

  a_err_frozen :
  assert property (@(posedge clk) disable iff (!rst_ret_clk_n) $rose(flt_err_n_o) |-> !$past(frz));

  a_err_held :
  assert property (@(posedge clk) disable iff (!rst_ret_clk_n) $rose(
      flt_err_n_o
  ) |-> $past(
      !fatal_set
  ));

  // Checked from the second reset cycle on, because a flop that starts
  // from a random state only takes its reset value at the first edge when
  // the reset was already low at time zero. The checker flop itself gets
  // a known start for the same reason.
  /* verilator lint_off PROCASSINIT */
  logic ret_low_q = 1'b0;
  always_ff @(posedge clk) ret_low_q <= !rst_ret_clk_n;
  /* verilator lint_on PROCASSINIT */

  a_err_low_in_reset :
  assert property (@(posedge clk) (ret_low_q && !rst_ret_clk_n) |-> !flt_err_n_o);

  // MINIMUM ACTIVE TIME
  // The fall is seen one edge late, so the applicable MIN_ACT is the value
  // held before the falling edge. Taken any later, a warm reset that asserts
  // at that same edge would show its reset value instead of the one loaded.
  // Frozen cycles are not counted because the timer pauses in the freeze.
  always_ff @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      low_cycles_q      <= '0;
      min_act_prev_q    <= '0;
      min_act_at_fall_q <= '0;
      err_n_prev_q      <= 1'b0;
    end else begin
      err_n_prev_q   <= flt_err_n_o;
      min_act_prev_q <= min_act_q;
      if (err_n_prev_q && !flt_err_n_o) begin
        low_cycles_q      <= {16'd0, !frz};
        min_act_at_fall_q <= min_act_prev_q;
      end else if (!flt_err_n_o && !frz && (low_cycles_q != '1)) begin
        low_cycles_q <= low_cycles_q + 17'd1;
      end
    end
  end

  a_min_active :
  assert property (@(posedge clk) disable iff (!rst_ret_clk_n)
      (!err_n_prev_q && flt_err_n_o && (min_act_at_fall_q != 16'd0))
      |-> (low_cycles_q >= {1'b0, min_act_at_fall_q}));

  // STATUS CLEAR
  for (genvar s = 0; s < MB_NUM_SRC; s++) begin : g_src
    a_no_clear_live :
    assert property (@(posedge clk) disable iff (!rst_clk_n) $fell(
        status[s]
    ) |-> $past(
        !flt_cause_i[s] && !flt_evt_i[s]
    ));

    if (MB_SRC_FATAL[s]) begin : g_fatal
      a_event_sets :
      assert property (@(posedge clk) disable iff (!rst_ret_clk_n) flt_evt_i[s] |=> status[s]);
    end else begin : g_other
      a_event_sets :
      assert property (@(posedge clk) disable iff (!rst_clk_n || frz) flt_evt_i[s] |=> status[s]);
    end
  end

  // INTERRUPT AND CLEAR PULSE
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_clk_n) $past(
      rst_clk_n
  ) |-> (irq_o == $past(
      (|(status & irq_en_q)) || reg_irq_i
  )));

  // Each write of the bit sends its own pulse. A JTAG bus cycle between two
  // APB access cycles gives three writes in a row, so the line can be high
  // for three cycles but never four.
  a_clk_clr_pulse :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      flt_clk_clr_o && $past(flt_clk_clr_o) && $past(flt_clk_clr_o, 2) |=> !flt_clk_clr_o);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mb_flt mb_flt_chk u_mb_flt_chk (
    .clk          (clk),
    .rst_clk_n    (rst_clk_n),
    .rst_ret_clk_n(rst_ret_clk_n),
    .frz          (frz),
    .flt_evt_i    (flt_evt_i),
    .flt_cause_i  (flt_cause_i),
    .reg_irq_i    (reg_irq_i),
    .flt_err_n_o  (flt_err_n_o),
    .irq_o        (irq_o),
    .flt_clk_clr_o(flt_clk_clr_o),
    .status       (status),
    .irq_en_q     (irq_en_q),
    .min_act_q    (min_act_q)
);
