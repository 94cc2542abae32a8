module mb_top_chk #(
    parameter int NUM_WIN = 10
) (
    input logic        clk,
    input logic        rst_ret_n,
    input logic        rst_ret_clk_n,
    input logic        rst_clk_n,
    input logic        psel,
    input logic        pwrite,
    input logic [ 2:0] pprot,
    input logic [NUM_WIN-1:0] rb_sel,
    input logic        rb_wr,
    input logic        rb_jtag,
    input logic        run_req,
    input logic        chk_req,
    input logic [ 4:0] eng_start,
    input logic [39:0] eng_mode,
    input logic [15:0] flt_evt,
    input logic        post_done,
    input logic        post_pass,
    input logic        clk_degraded,
    input logic        pready,
    input logic        pslverr,
    input logic        err_n,
    input logic        irq
);

  `include "mb_defs.vh"

  // KEY PATH HISTORY
  logic priv_wr_q;
  logic key_wr_q;
  logic key_q;

  always_ff @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      priv_wr_q <= 1'b0;
      key_wr_q  <= 1'b0;
      key_q     <= 1'b0;
    end else begin
      priv_wr_q <= psel && pwrite && pprot[0];
      key_wr_q  <= rb_wr && rb_sel[MB_WIN_REG];
      key_q     <= run_req || chk_req;
    end
  end

  // NO TEST WITHOUT A PRIVILEGED KEY
  // A JTAG write is privileged by the unlock, which the bridge checks.
  bus_write_privileged :
  assert property (@(posedge clk) disable iff (!rst_clk_n) (rb_wr && !rb_jtag) |-> priv_wr_q)
  else $error("register write without a privileged APB write");

  key_from_write :
  assert property (@(posedge clk) disable iff (!rst_clk_n) (run_req || chk_req) |-> key_wr_q)
  else $error("run or self-check request without a key write");

  for (genvar e = 0; e < MB_NUM_ENG; e++) begin : g_eng
    sw_start_keyed :
    assert property (@(posedge clk) disable iff (!rst_clk_n)
        (eng_start[e] && (eng_mode[e*MB_MODE_W+:2] == MB_OWN_SW)) |-> key_q)
    else $error("software start of engine %0d without a key", e);
  end

  // SAFETY OUTPUTS
  // The error flop is reset by the synchronized retention reset. A two-state
  // simulator that starts that reset low sees no falling edge, and the flop
  // keeps its random value until the first clock edge in reset, so the check
  // starts one edge after the flop's reset has been seen low. The flag has a
  // declared initial value because a random start must not set it.
  bit err_reset_seen = 1'b0;

  always @(posedge clk or negedge rst_ret_clk_n) begin
    if (!rst_ret_clk_n) err_reset_seen <= 1'b1;
  end

  err_in_power_on_reset :
  assert property (@(posedge clk) disable iff (!err_reset_seen) !rst_ret_n |-> !err_n)
  else $error("err_n_o high during power-on reset");

  err_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      |(flt_evt & MB_SRC_FATAL) |-> ##[0:3] !err_n)
  else $error("err_n_o missed its bound after a fatal event");

  pass_needs_done :
  assert property (@(posedge clk) disable iff (!rst_clk_n) post_pass |-> post_done)
  else $error("post_pass_o without post_done_o");

  // KNOWN OUTPUTS OUT OF RESET
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_clk_n) !$isunknown(
      {post_done, post_pass, clk_degraded, pready, pslverr, err_n, irq}
  ))
  else $error("control output unknown after reset");

endmodule

bind mb_top mb_top_chk #(
    .NUM_WIN(MB_NUM_WIN)
) u_top_chk (
    .clk          (clk),
    .rst_ret_n    (rst_ret_n),
    .rst_ret_clk_n(rst_ret_clk_n),
    .rst_clk_n    (rst_clk_n),
    .psel         (psel_i),
    .pwrite       (pwrite_i),
    .pprot        (pprot_i),
    .rb_sel       (rb_sel),
    .rb_wr        (rb_wr),
    .rb_jtag      (u_reg.rb_jtag_q),
    .run_req      (run_req),
    .chk_req      (chk_req),
    .eng_start    (eng_start),
    .eng_mode     (eng_mode),
    .flt_evt      (flt_evt),
    .post_done    (post_done_o),
    .post_pass    (post_pass_o),
    .clk_degraded (clk_degraded_o),
    .pready       (pready_o),
    .pslverr      (pslverr_o),
    .err_n        (err_n_o),
    .irq          (irq_o)
);
