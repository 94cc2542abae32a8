// Window, slice handshake and period-fault invariants of mb_rts.
module mb_rts_chk #(
    parameter integer NDOM   = 4,
    parameter integer NMEM   = 16,
    parameter integer MEM_AW = 12
) (
    input logic              clk,
    input logic              rst_clk_n,
    input logic              frz,
    input logic              rts_win_i,
    input logic              rts_busy_o,
    input logic              sched_en_i,
    input logic              rts_req_o,
    input logic              rts_eng_o,
    input logic [       5:0] rts_mode_o,
    input logic              rts_gnt_i,
    input logic              rts_done_i,
    input logic [       1:0] slice_dom_o,
    input logic [       1:0] slice_seg_o,
    input logic [       3:0] slice_mem_o,
    input logic [      12:0] slice_words_o,
    input logic [MEM_AW-1:0] slice_addr_o,
    input logic              flt_evt_o,
    input logic              flt_cause_o,
    input logic [       7:0] flt_code_o,
    input logic [       7:0] flt_item_o,
    // rotation
    input logic [       2:0] state,
    input logic [       4:0] item,
    input logic [       4:0] pick,
    input logic [      31:0] eligible
);

  // The shared table is included whole and the checker uses a few entries.
  /* verilator lint_off UNUSEDPARAM */
  `include "mb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RELEASE_LIMIT = 64;  // window close to busy low
  localparam integer CLOSE_W = 7;
  localparam logic [5:0] SLICE_MODE = 6'b000001;
  localparam integer MEM_BASE = 16;
  localparam logic [12:0] WORDS_MAX = 13'((1 << MEM_AW) - 1);
  localparam integer OPS_W = 28 + MEM_AW;
  localparam logic [2:0] STATE_PICK = 3'd1;

  // HISTORY
  // Earlier values are kept in flops rather than read with $past, so that
  // both simulators sample them alike.
  logic req_q;
  logic win_q;
  logic en_q;
  logic frz_q;
  logic own_q;
  logic [CLOSE_W-1:0] close_q;
  logic [OPS_W-1:0] operands_q;
  logic turned_q;  // a slice has ended since the last pick

  wire [OPS_W-1:0] operands = {
    rts_eng_o, rts_mode_o, slice_dom_o, slice_seg_o, slice_mem_o, slice_words_o, slice_addr_o
  };
  wire live = own_q || rts_gnt_i;

  always_ff @(posedge clk or negedge rst_clk_n) begin
    if (!rst_clk_n) begin
      req_q      <= 1'b0;
      win_q      <= 1'b0;
      en_q       <= 1'b0;
      frz_q      <= 1'b0;
      own_q      <= 1'b0;
      close_q    <= '0;
      operands_q <= '0;
      turned_q   <= 1'b0;
    end else begin
      req_q      <= rts_req_o;
      win_q      <= rts_win_i;
      en_q       <= sched_en_i;
      frz_q      <= frz;
      own_q      <= live && !rts_done_i;
      operands_q <= operands;
      if (rts_done_i) begin
        turned_q <= 1'b1;
      end else if (state == STATE_PICK) begin
        turned_q <= 1'b0;
      end
      if (rts_win_i) begin
        close_q <= '0;
      end else if (close_q != '1) begin
        close_q <= close_q + 1'b1;
      end
    end
  end

  // REQUEST
  req_needs_window :
  assert property (@(posedge clk) disable iff (!rst_clk_n) rts_req_o |-> (win_q && en_q && !frz_q))
  else $error("slice requested with the window closed or the scheduler disabled");

  req_low_after_done :
  assert property (@(posedge clk) disable iff (!rst_clk_n) rts_done_i |=> !rts_req_o)
  else $error("slice request still high in the cycle after done");

  req_stays_dropped :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (live && !rts_req_o && !rts_done_i) |=> !rts_req_o)
  else $error("slice request raised again before the aborted slice finished");

  req_operands_stable :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (rts_req_o && req_q) |-> (operands == operands_q))
  else $error("slice operands changed while requested");

  req_mode :
  assert property (@(posedge clk) disable iff (!rst_clk_n) rts_req_o |-> (rts_mode_o == SLICE_MODE))
  else $error("slice mode %b", rts_mode_o);

  req_words :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (rts_req_o && rts_eng_o) |->
      ((slice_words_o != 13'd0) && (slice_words_o <= WORDS_MAX) && (32'(slice_mem_o) < NMEM)))
  else $error("memory slice with %0d words on memory %0d", slice_words_o, slice_mem_o);

  req_domain :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (rts_req_o && !rts_eng_o) |-> (32'(slice_dom_o) < NDOM))
  else $error("logic slice on domain %0d", slice_dom_o);

  // GRANT AND BUSY
  gnt_after_req :
  assert property (@(posedge clk) disable iff (!rst_clk_n) rts_gnt_i |-> (req_q && !own_q))
  else $error("slice granted without a request, or while one is running");

  // A grant is decided on a request that the scheduler made in an open window.
  gnt_in_open_window :
  assert property (@(posedge clk) disable iff (!rst_clk_n) rts_gnt_i |-> win_q)
  else $error("slice granted on a request made as the window closed");

  busy_is_owned :
  assert property (@(posedge clk) disable iff (!rst_clk_n) rts_busy_o == own_q)
  else $error("rts_busy_o %b while slice ownership is %b", rts_busy_o, own_q);

  done_owned :
  assert property (@(posedge clk) disable iff (!rst_clk_n) rts_done_i |-> own_q)
  else $error("slice done with no slice running");

  // Holds only when the engines answer an abort within their own bound.
  busy_release :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      rts_busy_o |-> (32'(close_q) < RELEASE_LIMIT))
  else $error("rts_busy_o still high %0d cycles after the window closed", close_q);

  // ROTATION
  // Any slice, preempted or not, hands the turn to another eligible item.
  rotation_moves :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (state == STATE_PICK && turned_q && ((eligible & ~(32'd1 << item)) != '0)) |-> (pick != item))
  else $error("rotation stayed on item %0d after its slice", item);

  rotation_picks_eligible :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      (state == STATE_PICK && eligible != '0) |-> eligible[pick])
  else $error("rotation picked item %0d, which is not eligible", pick);

  // PERIOD FAULT
  flt_event :
  assert property (@(posedge clk) disable iff (!rst_clk_n)
      flt_evt_o |-> (flt_cause_o && (flt_code_o == MB_CODE_RTS_PERIOD) &&
                     ((32'(flt_item_o) < NDOM) ||
                      ((32'(flt_item_o) >= MEM_BASE) && (32'(flt_item_o) < MEM_BASE + NMEM)))))
  else $error("period fault with code %h, item %0d", flt_code_o, flt_item_o);

endmodule

bind mb_rts mb_rts_chk #(
    .NDOM  (NDOM),
    .NMEM  (NMEM),
    .MEM_AW(MEM_AW)
) u_mb_rts_chk (
    .clk          (clk),
    .rst_clk_n    (rst_clk_n),
    .frz          (frz),
    .rts_win_i    (rts_win_i),
    .rts_busy_o   (rts_busy_o),
    .sched_en_i   (sched_en_i),
    .rts_req_o    (rts_req_o),
    .rts_eng_o    (rts_eng_o),
    .rts_mode_o   (rts_mode_o),
    .rts_gnt_i    (rts_gnt_i),
    .rts_done_i   (rts_done_i),
    .slice_dom_o  (slice_dom_o),
    .slice_seg_o  (slice_seg_o),
    .slice_mem_o  (slice_mem_o),
    .slice_words_o(slice_words_o),
    .slice_addr_o (slice_addr_o),
    .flt_evt_o    (flt_evt_o),
    .flt_cause_o  (flt_cause_o),
    .flt_code_o   (flt_code_o),
    .flt_item_o   (flt_item_o),
    .state        (rts_state_q),
    .item         (rts_item_q),
    .pick         (pick),
    .eligible     (eligible)
);
