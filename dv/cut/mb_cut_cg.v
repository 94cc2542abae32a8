// Latch-based clock gate model of the domain under test.
module mb_cut_cg (
    input  wire clk,
    input  wire test_mode,
    input  wire en,
    output wire gclk
);

  reg en_latch;

  // Transparent while clk is low, so an enable set after a rising edge gates the next one.
  /* verilator lint_off LATCH */  // the enable latch of the gate
  always @(clk or en or test_mode) begin
    if (!clk) begin
      en_latch = en | ~test_mode;
    end
  end

  /* verilator lint_on LATCH */

  assign gclk = clk & en_latch;

endmodule
