// Protocol and key checks bound into mb_reg.
module mb_reg_chk #(
    parameter int BANK_W = 346
) (
    input logic              clk,
    input logic              rst_clk_n,
    input logic              rst_ret_clk_n,
    input logic              frz,
    input logic              psel_i,
    input logic              penable_i,
    input logic              pwrite_i,
    input logic [      15:0] paddr_i,
    input logic [       3:0] pwdata_key,
    input logic [       3:0] pstrb_i,
    input logic              pprot_priv,
    input logic              pready_o,
    input logic              pslverr_o,
    input logic [      31:0] prdata_o,
    input logic [      10:0] rb_sel_o,
    input logic [      11:0] rb_addr_o,
    input logic [       3:0] rb_wdata_key,
    input logic              rb_wr_o,
    input logic              rb_rd_o,
    input logic              rb_jtag,
    input logic              key_port,
    input logic              run_req_o,
    input logic              run_stop_o,
    input logic              chk_req_o,
    input logic              chk_stop_o,
    input logic              flt_evt_o,
    input logic              flt_cause_o,
    input logic [       7:0] flt_code_o,
    input logic              bank_ready_o,
    input logic              seq_wr,
    input logic              seq_fail_wr,
    input logic              busy_q,
    input logic [BANK_W-1:0] bank_state
);

  // The shared table is included whole and each checker uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Both resets gate properties here while they also reset flops of
  // mb_reg, which Verilator reports as a mixed use.
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [11:0] OFS_RUN_CTRL = 12'h004;
  localparam logic [11:0] OFS_SELFCHK = 12'h008;

  // RESET ORDER
  // The internal reset asserts only after two frozen cycles, and the freeze
  // ends one cycle after the reset is released.
  a_reset_after_freeze :
  assert property (@(posedge clk) disable iff (!rst_ret_clk_n) $fell(
      rst_clk_n
  ) |-> ($past(
      frz, 1
  ) && $past(
      frz, 2
  )));

  a_freeze_after_release :
  assert property (@(posedge clk) disable iff (!rst_ret_clk_n) $fell(
      frz
  ) |-> ($past(
      rst_clk_n, 1
  ) && !$past(
      rst_clk_n, 2
  )));

  a_frozen_in_reset :
  assert property (@(posedge clk) disable iff (!rst_ret_clk_n) !rst_clk_n |-> frz);

  // APB
  // A write or read setup phase outside the freeze gets its response at
  // a fixed cycle.
  a_wr_ready :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (psel_i && !penable_i && pwrite_i && !frz && !busy_q) |=> pready_o);

  a_rd_wait :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (psel_i && !penable_i && !pwrite_i && !frz && !busy_q) |=> !pready_o ##1 pready_o);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_clk_n) pready_o |-> (psel_i && penable_i));

  a_rdata_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (prdata_o != 32'h0) |-> (pready_o && !pwrite_i && !pslverr_o));

  // PRIVILEGE
  a_unpriv_no_write :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (psel_i && pwrite_i && !pprot_priv && !busy_q && !frz)
      |=> (!rb_wr_o && pready_o && pslverr_o && flt_evt_o));

  a_wr_qualified :
  assert property (@(posedge clk) disable iff (!rst_clk_n) (rb_wr_o && !rb_jtag) |-> $past(
      psel_i && pwrite_i && pprot_priv && (pstrb_i == 4'hF)
  ));

  a_fault_fields :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      flt_evt_o |-> (flt_cause_o && (flt_code_o == MB_CODE_ACCESS)));

  // REGISTER BUS
  // A JTAG bus cycle may follow or precede an APB one directly.
  a_bus_strobe_once :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      ((rb_wr_o || rb_rd_o) && !rb_jtag) |=> !((rb_wr_o || rb_rd_o) && !rb_jtag));

  a_jtag_strobe_once :
  assert property (@(posedge clk) disable iff (!rst_clk_n) rb_jtag |=> !rb_jtag);

  a_bus_sel :
  assert property (@(posedge clk) disable iff (!rst_clk_n) (rb_wr_o || rb_rd_o) |-> ($onehot(
      rb_sel_o
  ) && !(rb_wr_o && rb_rd_o)));

  // KEYS
  // A run or self-check request traces back to a key write one cycle
  // earlier on the bus, and from APB to a privileged write two cycles
  // earlier.
  a_key_port :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (run_req_o || run_stop_o || chk_req_o || chk_stop_o) |-> (key_port == $past(rb_jtag)));

  a_run_req_keyed :
  assert property (@(posedge clk) disable iff (!rst_clk_n) (run_req_o && !key_port) |-> ($past(
      rb_wr_o && rb_sel_o[MB_WIN_REG] && (rb_addr_o == OFS_RUN_CTRL) &&
                          (rb_wdata_key == MB_KEY_START)
  ) && $past(
      psel_i && pwrite_i && pprot_priv && (paddr_i == {4'h0, OFS_RUN_CTRL})
                              && (pwdata_key == MB_KEY_START),
      2
  )));

  a_chk_req_keyed :
  assert property (@(posedge clk) disable iff (!rst_clk_n) chk_req_o |-> $past(
      rb_wr_o && rb_sel_o[MB_WIN_REG] && (rb_addr_o == OFS_SELFCHK) &&
                          (rb_wdata_key == MB_KEY_START)
  ));

  a_req_stop_apart :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      !(run_req_o && run_stop_o) && !(chk_req_o && chk_stop_o));

  a_no_key_in_freeze :
  assert property (@(posedge clk) disable iff (!rst_clk_n) $past(
      frz
  ) |-> !(run_req_o || chk_req_o || run_stop_o || chk_stop_o));

  // RESULT BANK
  a_ready_low_in_freeze :
  assert property (@(posedge clk) disable iff (!rst_ret_clk_n) frz |=> !bank_ready_o);

  // Only a stage failure from the sequencer is written while frozen.
  a_bank_frozen :
  assert property (@(posedge clk) disable iff (!rst_ret_clk_n)
      frz && !seq_fail_wr |=> $stable(bank_state));

  // In the two frozen cycles before the internal reset the sequencer may still
  // write. The bank keeps a stage failure and drops the rest, which the
  // recovery then marks ABORTED.
  a_seq_waits_ready :
  assert property (@(posedge clk) disable iff (!rst_clk_n) seq_wr |-> bank_ready_o || frz);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mb_reg mb_reg_chk u_mb_reg_chk (
    .clk(clk),
    .rst_clk_n(rst_clk_n),
    .rst_ret_clk_n(rst_ret_clk_n),
    .frz(frz),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .paddr_i(paddr_i),
    .pwdata_key(pwdata_i[3:0]),
    .pstrb_i(pstrb_i),
    .pprot_priv(pprot_i[0]),
    .pready_o(pready_o),
    .pslverr_o(pslverr_o),
    .prdata_o(prdata_o),
    .rb_sel_o(rb_sel_o),
    .rb_addr_o(rb_addr_o),
    .rb_wdata_key(rb_wdata_o[3:0]),
    .rb_wr_o(rb_wr_o),
    .rb_rd_o(rb_rd_o),
    .rb_jtag(rb_jtag_q),
    .key_port(key_port_o),
    .run_req_o(run_req_o),
    .run_stop_o(run_stop_o),
    .chk_req_o(chk_req_o),
    .chk_stop_o(chk_stop_o),
    .flt_evt_o(flt_evt_o),
    .flt_cause_o(flt_cause_o),
    .flt_code_o(flt_code_o),
    .bank_ready_o(bank_ready_o),
    .seq_wr(post_begin_i | rec_wr_i | fail_wr_i | pend_wr_i | abort_wr_i | post_end_i),
    .seq_fail_wr(fail_wr_i | (rec_wr_i && (rec_res_i[MB_RES_ST+:3] == MB_ST_FAIL)) |
                 (pend_wr_i && (pend_res_i[MB_RES_ST+:3] == MB_ST_FAIL))),
    .busy_q(busy_q),
    .bank_state({
      u_bank.run_q,
      u_bank.port_q,
      u_bank.active_q,
      u_bank.cur_q,
      u_bank.stage_q,
      u_bank.prev_run_q,
      u_bank.prev_port_q,
      u_bank.prev_stage_q,
      u_bank.first_valid_q,
      u_bank.first_stage_q,
      u_bank.first_res_q,
      u_bank.abort_valid_q,
      u_bank.abort_run_q,
      u_bank.abort_stage_q,
      u_bank.abort_code_q,
      u_bank.pend_valid_q,
      u_bank.pend_res_q
    })
);
