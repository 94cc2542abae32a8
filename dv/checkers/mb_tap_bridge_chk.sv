// Handshake and bus-slot checks of the JTAG bridge, bound into mb_reg.
module mb_tap_bridge_chk (
    input logic        clk,
    input logic        rst_clk_n,
    input logic        rst_ret_clk_n,
    input logic        frz,
    input logic        req_sync,
    input logic        copy,
    input logic        copy_fail,
    input logic        take,
    input logic        ack_tgl,
    input logic        fail,
    input logic [31:0] rdata,
    input logic        apb_start,
    input logic        apb_wr,
    input logic        apb_rd,
    input logic        rb_jtag,
    input logic        rb_wr,
    input logic        rb_rd,
    input logic [10:0] rb_sel
);

  // Both resets gate properties here while they also reset flops of
  // mb_reg, which Verilator reports as a mixed use.
  /* verilator lint_off SYNCASYNCNET */

  wire accept = copy && !copy_fail;

  // BUS SLOT OWED
  // From a random start state nothing is known until the first power-on
  // reset, so every property waits for a clock edge that has seen it.
  logic rst_seen_q = 1'b0;
  always_ff @(posedge clk) if (!rst_ret_clk_n) rst_seen_q <= 1'b1;

  // Set at a copy edge that passes, cleared when the bus is taken.
  logic owed_q;

  always_ff @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) begin
      owed_q <= 1'b0;
    end else if (accept) begin
      owed_q <= 1'b1;
    end else if (take) begin
      owed_q <= 1'b0;
    end
  end

  // ACKNOWLEDGE
  a_ack_fields_together :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_ret_clk_n)
      !$changed(ack_tgl) |-> ($stable(fail) && $stable(rdata)))
  else $error("JTAG status or read data changed without the acknowledge");

  a_ack_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_ret_clk_n)
      $changed(ack_tgl) |-> $past(req_sync != ack_tgl))
  else $error("JTAG acknowledge without a request");

  a_no_data_on_fail :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_ret_clk_n) fail |-> (rdata == 32'h0))
  else $error("failed JTAG access returned data");

  a_copy_fail :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_ret_clk_n)
      (copy && copy_fail) |=> ($changed(ack_tgl) && fail))
  else $error("JTAG access refused at the copy edge was not failed there");

  // ONE BUS CYCLE PER REQUEST
  a_take_owed :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_ret_clk_n) take |-> owed_q)
  else $error("JTAG bus cycle without a copied request");

  a_copy_not_owed :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_ret_clk_n) copy |-> !owed_q)
  else $error("JTAG request copied while the previous one still waits for the bus");

  a_bus_from_take :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n || !rst_ret_clk_n) rb_jtag |-> $past(
      take
  ))
  else $error("JTAG bus cycle not taken by the bridge");

  // BUS SLOT
  a_slot_second :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n || !rst_ret_clk_n)
      accept ##1 !apb_start |=> rb_jtag)
  else $error("JTAG bus cycle not in the second cycle after the copy edge");

  a_slot_third :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n || !rst_ret_clk_n)
      accept ##1 apb_start |=> !rb_jtag ##1 rb_jtag)
  else $error("JTAG bus cycle not in the third cycle after an APB start");

  a_not_in_apb_cycle :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n) apb_start |=> !rb_jtag)
  else $error("JTAG bus cycle in an APB access cycle");

  a_jtag_strobe :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n)
      rb_jtag |-> ((rb_wr != rb_rd) && $onehot(rb_sel)))
  else $error("JTAG bus cycle without exactly one strobe and window");

  // APB TIMING
  // The cycle after an APB start carries exactly what APB alone would drive.
  a_apb_unchanged :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n)
      apb_start |=> ((rb_wr == $past(apb_wr)) && (rb_rd == $past(apb_rd))))
  else $error("APB access cycle changed by the JTAG bridge");

  // ANSWERS
  a_write_ack :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n || !rst_ret_clk_n)
      (rb_jtag && rb_wr) |=> ($changed(ack_tgl) && (fail == $past(frz))))
  else $error("JTAG write not acknowledged at the end of its bus cycle");

  a_read_ack :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n || !rst_ret_clk_n)
      (rb_jtag && rb_rd) |=> !$changed(ack_tgl) ##1 $changed(ack_tgl))
  else $error("JTAG read not acknowledged one cycle after its bus cycle");

  a_read_frozen :
  assert property (@(posedge clk) disable iff (!rst_seen_q || !rst_ret_clk_n)
      (rb_jtag && rb_rd && frz) |=> ##1 fail)
  else $error("JTAG read in a frozen bus cycle did not fail");

  // SLOTS REACHED
  c_slot_second :
  cover property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n) accept ##1 !apb_start ##1 rb_jtag);

  c_slot_third :
  cover property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n) accept ##1 apb_start ##2 rb_jtag);

  c_bus_frozen :
  cover property (@(posedge clk) disable iff (!rst_seen_q || !rst_clk_n) rb_jtag && frz);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mb_reg mb_tap_bridge_chk u_tap_bridge_chk (
    .clk          (clk),
    .rst_clk_n    (rst_clk_n),
    .rst_ret_clk_n(rst_ret_clk_n),
    .frz          (frz),
    .req_sync     (u_bridge.req_sync),
    .copy         (u_bridge.state_q == u_bridge.ST_COPY),
    .copy_fail    (u_bridge.copy_fail),
    .take         (u_bridge.bus_take_o),
    .ack_tgl      (jtag_ack_tgl_o),
    .fail         (jtag_fail_o),
    .rdata        (jtag_rdata_o),
    .apb_start    (start),
    .apb_wr       (wr_ok),
    .apb_rd       (rd_start && mapped),
    .rb_jtag      (rb_jtag_q),
    .rb_wr        (rb_wr_o),
    .rb_rd        (rb_rd_o),
    .rb_sel       (rb_sel_o)
);
