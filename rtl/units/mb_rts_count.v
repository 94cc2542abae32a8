// Event counter of the scheduler, built as two halves with a registered carry.
module mb_rts_count #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             step_i,
    output wire [WIDTH-1:0] count_o
);

  localparam integer HALF_W = WIDTH / 2;
  localparam [HALF_W-1:0] HALF_LAST = {{(HALF_W - 1) {1'b1}}, 1'b0};

  reg [WIDTH-1:0] count_q;
  reg             wrap_q;  // low half all ones

  // The upper half steps on the registered wrap flag, so the carry of the
  // low half never reaches it in the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {WIDTH{1'b0}};
      wrap_q  <= 1'b0;
    end else if (step_i) begin
      count_q[HALF_W-1:0] <= count_q[HALF_W-1:0] + 1'b1;
      if (wrap_q) begin
        count_q[WIDTH-1:HALF_W] <= count_q[WIDTH-1:HALF_W] + 1'b1;
      end
      wrap_q <= count_q[HALF_W-1:0] == HALF_LAST;
    end
  end

  assign count_o = count_q;

endmodule
