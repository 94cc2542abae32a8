module mb_tap_chk (
    input logic        tck,
    input logic        por_n,
    input logic        tap_rst_n,
    input logic        update_dr,
    input logic        in_shift,
    input logic [ 4:0] ir,
    input logic [ 5:0] count,
    input logic [48:0] dr,
    input logic        busy,
    input logic        bad_scan,
    input logic        pending,
    input logic        commit,
    input logic        req_tgl,
    input logic [ 1:0] op,
    input logic [13:0] addr,
    input logic [31:0] wdata,
    input logic        tdo_en
);

  `include "mb_jtag.vh"

  wire  [47:0] held = {wdata, addr, op};
  wire  [47:0] shifted = dr[47:0];
  wire         full_update = update_dr && ir == MB_JTAG_INS_ACCESS && count == 6'(MB_JTAG_DR_W);
  wire         short_update = update_dr && ir == MB_JTAG_INS_ACCESS && count != 6'(MB_JTAG_DR_W);
  wire         clear = dr[MB_JTAG_CLEAR_BIT];
  wire         op_active = dr[1:0] == MB_JTAG_OP_READ || dr[1:0] == MB_JTAG_OP_WRITE;
  wire         op_update = full_update && !clear && op_active;
  wire         accept = op_update && !busy && !pending;
  wire         refused = op_update && !busy && pending;

  // A reset pulse between two edges of tck_i shows at the second edge.
  logic        trst_seen_q;
  logic        por_seen_q;
  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) trst_seen_q <= 1'b1;
    else trst_seen_q <= 1'b0;
  end

  always_ff @(posedge tck or negedge por_n) begin
    if (!por_n) por_seen_q <= 1'b1;
    else por_seen_q <= 1'b0;
  end

  // HELD REQUEST
  a_held_while_pending :
  assert property (@(posedge tck) disable iff (!por_n) pending |=> $stable(held) || por_seen_q);

  a_toggle_kept_while_pending :
  assert property (@(posedge tck) disable iff (!por_n) pending && !commit |=> $stable(
      req_tgl
  ) || por_seen_q);

  a_held_only_at_accept :
  assert property (@(posedge tck) disable iff (!por_n) !accept |=> $stable(held) || por_seen_q);

  a_toggle_only_at_commit :
  assert property (@(posedge tck) disable iff (!por_n) !commit |=> $stable(req_tgl) || por_seen_q);

  a_held_at_accept :
  assert property (@(posedge tck) disable iff (!por_n) accept |=> held == $past(
      shifted
  ) || por_seen_q);

  // The toggle flips at the edge after the fields load, unless trst_n_i
  // cancelled the commit in between.
  a_commit_after_accept :
  assert property (@(posedge tck) disable iff (!por_n) accept |=> commit || trst_seen_q || por_seen_q);

  a_toggle_at_commit :
  assert property (@(posedge tck) disable iff (!por_n) commit |=> req_tgl != $past(
      req_tgl
  ) || por_seen_q);

  // STICKY BUSY AND BAD SCAN
  a_busy_on_pending_update :
  assert property (@(posedge tck) disable iff (!tap_rst_n)
    refused |=> (busy || trst_seen_q) && (($stable(
      req_tgl
  ) && $stable(
      held
  )) || por_seen_q));

  a_busy_kept :
  assert property (@(posedge tck) disable iff (!tap_rst_n)
    busy && !(full_update && clear) |=> busy || trst_seen_q);

  a_busy_cleared :
  assert property (@(posedge tck) disable iff (!tap_rst_n) full_update && clear |=> !busy);

  a_busy_set_only_by_refusal :
  assert property (@(posedge tck) disable iff (!tap_rst_n) !busy && !refused |=> !busy);

  a_bad_scan_set :
  assert property (@(posedge tck) disable iff (!tap_rst_n) short_update |=> bad_scan || trst_seen_q);

  // OUTPUT ENABLE
  a_tdo_en_in_shift :
  assert property (@(posedge tck) disable iff (!tap_rst_n) tdo_en |-> in_shift);

  a_shift_has_tdo_en :
  assert property (@(posedge tck) disable iff (!tap_rst_n) in_shift |-> tdo_en);

  // COVERAGE
  c_accept :
  cover property (@(posedge tck) disable iff (!por_n) accept);

  c_refused :
  cover property (@(posedge tck) disable iff (!tap_rst_n) refused);

  c_dropped :
  cover property (@(posedge tck) disable iff (!tap_rst_n) op_update && busy);

  c_clear :
  cover property (@(posedge tck) disable iff (!tap_rst_n) full_update && clear && busy);

  c_bad_scan :
  cover property (@(posedge tck) disable iff (!tap_rst_n) short_update);

endmodule

bind mb_tap mb_tap_chk u_mb_tap_chk (
    .tck      (tck_i),
    .por_n    (por_n),
    .tap_rst_n(tap_rst_n),
    .update_dr(state_q == ST_UPDATE_DR),
    .in_shift (state_q == ST_SHIFT_IR || state_q == ST_SHIFT_DR),
    .ir       (ir_q),
    .count    (count_q),
    .dr       (dr_q),
    .busy     (busy_q),
    .bad_scan (bad_scan_q),
    .pending  (pending),
    .commit   (commit_q),
    .req_tgl  (req_tgl_q),
    .op       (op_q),
    .addr     (addr_q),
    .wdata    (wdata_q),
    .tdo_en   (tdo_en_o)
);
