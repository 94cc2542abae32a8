// Miter of the repair-chain loader and its copy with mutant M38, both started in reset.
module mb_fv_m38 #(
    parameter integer NMEM = 16
) (
    input wire               clk,
    input wire               rst_clk_n,
    input wire               frz,
    input wire [42*NMEM-1:0] sol_word_i,
    input wire               load_i,
    input wire               load_abort_i,
    input wire               rep_sdi_i
);

  localparam integer WORD_W = 42;
  localparam [5:0] BIT_LAST = WORD_W - 1;

  reg started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  // BOTH SIDES
  wire [11:0] gold_out;
  wire [11:0] mutant_out;

  mb_mbist_rep_load #(
      .NMEM  (NMEM),
      .WORD_W(WORD_W)
  ) u_gold (
      .clk         (clk),
      .rst_clk_n   (rst_clk_n),
      .frz         (frz),
      .sol_word_i  (sol_word_i),
      .load_i      (load_i),
      .load_abort_i(load_abort_i),
      .load_busy_o (gold_out[0]),
      .load_done_o (gold_out[1]),
      .load_ok_o   (gold_out[2]),
      .load_fault_o(gold_out[3]),
      .load_mem_o  (gold_out[7:4]),
      .rep_shift_o (gold_out[8]),
      .rep_sdo_o   (gold_out[9]),
      .rep_sdi_i   (rep_sdi_i),
      .rep_upd_o   (gold_out[10]),
      .upd_hold_o  (gold_out[11])
  );

  mb_mbist_rep_load_mutant #(
      .NMEM  (NMEM),
      .WORD_W(WORD_W)
  ) u_mutant (
      .clk         (clk),
      .rst_clk_n   (rst_clk_n),
      .frz         (frz),
      .sol_word_i  (sol_word_i),
      .load_i      (load_i),
      .load_abort_i(load_abort_i),
      .load_busy_o (mutant_out[0]),
      .load_done_o (mutant_out[1]),
      .load_ok_o   (mutant_out[2]),
      .load_fault_o(mutant_out[3]),
      .load_mem_o  (mutant_out[7:4]),
      .rep_shift_o (mutant_out[8]),
      .rep_sdo_o   (mutant_out[9]),
      .rep_sdi_i   (rep_sdi_i),
      .rep_upd_o   (mutant_out[10]),
      .upd_hold_o  (mutant_out[11])
  );

  // INVARIANTS
  // The bit counters stay at or below the word's top bit, and with them
  // every register of the two sides stays equal.
  wire [63:0] gold_state = {
    u_gold.state_q,
    u_gold.cnt_valid_q,
    u_gold.cnt_pass_q,
    u_gold.cnt_mem_q,
    u_gold.cnt_bit_q,
    u_gold.fet_valid_q,
    u_gold.fet_pass_q,
    u_gold.fet_last_q,
    u_gold.fet_mem_q,
    u_gold.fet_bit_q,
    u_gold.out_pass_q,
    u_gold.out_last_q,
    u_gold.out_mem_q,
    u_gold.fault_q
  };
  wire [63:0] mutant_state = {
    u_mutant.state_q,
    u_mutant.cnt_valid_q,
    u_mutant.cnt_pass_q,
    u_mutant.cnt_mem_q,
    u_mutant.cnt_bit_q,
    u_mutant.fet_valid_q,
    u_mutant.fet_pass_q,
    u_mutant.fet_last_q,
    u_mutant.fet_mem_q,
    u_mutant.fet_bit_q,
    u_mutant.out_pass_q,
    u_mutant.out_last_q,
    u_mutant.out_mem_q,
    u_mutant.fault_q
  };

  always @(*) begin
    if (!started_q) assume (!rst_clk_n);
  end

  always @(posedge clk) begin
    if (started_q) begin
      p_outputs : assert (gold_out == mutant_out);
      p_state : assert (gold_state == mutant_state);
      p_word : assert (u_gold.fet_word_q == u_mutant.fet_word_q);
      p_cnt_bit : assert (u_gold.cnt_bit_q <= BIT_LAST);
      p_fet_bit : assert (u_gold.fet_bit_q <= BIT_LAST);
    end
  end

endmodule
