// Request mux, freeze and restore rules of a memory collar.
module mb_col_chk #(
    parameter int AW = 12
) (
    input logic          clk,
    input logic          rst_n,
    input logic          rst_ret_n,
    input logic          frz,
    input logic          fn_valid,
    input logic          fn_ready,
    input logic          fn_we,
    input logic [AW-1:0] fn_addr,
    input logic          fn_rvalid,
    input logic          ram_cs,
    input logic          ram_we,
    input logic [AW-1:0] ram_addr,
    input logic          tst_own,
    input logic          tst_valid,
    input logic          dirty,
    input logic          restore_taken
);

  // REQUEST MUX
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(fn_valid && fn_ready && tst_valid));

  a_test_owns :
  assert property (@(posedge clk) disable iff (!rst_n) tst_valid |-> tst_own);

  a_ready_low_when_owned :
  assert property (@(posedge clk) disable iff (!rst_n) tst_own |=> !fn_ready);

  // An accepted functional request reaches the macro in the next cycle.
  a_fn_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fn_valid && fn_ready && !frz) |=> (ram_cs && ram_addr == $past(
      fn_addr
  ) && ram_we == $past(
      fn_we
  )));

  a_fn_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n || frz)
    (fn_valid && fn_ready && !fn_we) |-> ##3 fn_rvalid);

  // FREEZE
  a_no_access_in_freeze :
  assert property (@(posedge clk) disable iff (!rst_ret_n) (frz && $past(frz)) |-> !ram_cs);

  a_dirty_held_in_freeze :
  assert property (@(posedge clk) disable iff (!rst_ret_n) frz |=> $stable(dirty));

  // RESTORE
  a_ready_low_when_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) dirty |-> !fn_ready);

  a_dirty_clears_on_restore :
  assert property (@(posedge clk) disable iff (!rst_ret_n) $fell(
      dirty
  ) |-> $past(
      restore_taken && !frz
  ));

  // COVERAGE
  c_restore_after_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) dirty && !frz && restore_taken);

  c_fn_waits :
  cover property (@(posedge clk) disable iff (!rst_n) fn_valid && !fn_ready ##1 fn_valid && fn_ready);

endmodule

bind mb_col mb_col_chk #(
    .AW(AW)
) u_mb_col_chk (
    .clk          (clk),
    .rst_n        (rst_clk_n),
    .rst_ret_n    (rst_ret_clk_n),
    .frz          (frz),
    .fn_valid     (fn_valid_i),
    .fn_ready     (fn_ready_o),
    .fn_we        (fn_we_i),
    .fn_addr      (fn_addr_i),
    .fn_rvalid    (fn_rvalid_o),
    .ram_cs       (ram_cs_o),
    .ram_we       (ram_we_o),
    .ram_addr     (ram_addr_o),
    .tst_own      (tst_own_i),
    .tst_valid    (tst_valid_i),
    .dirty        (dirty_q),
    .restore_taken(restore_taken)
);
