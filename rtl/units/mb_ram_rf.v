// Flop-based register file with reset contents and a registered read port.
module mb_ram_rf #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16,
    parameter integer ADDR_W = 4,
    parameter [WIDTH*DEPTH-1:0] INIT = {(WIDTH * DEPTH) {1'b0}}
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              we_i,
    input  wire [ADDR_W-1:0] waddr_i,
    input  wire [ WIDTH-1:0] wdata_i,
    input  wire              re_i,
    input  wire [ADDR_W-1:0] raddr_i,
    output reg  [ WIDTH-1:0] rdata_o
);

  localparam [ADDR_W:0] DEPTH_W = DEPTH[ADDR_W:0];

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  integer i;

  // ARRAY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        mem_q[i] <= INIT[i*WIDTH+:WIDTH];
      end
    end else if (we_i && ({1'b0, waddr_i} < DEPTH_W)) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // READ PORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_o <= {WIDTH{1'b0}};
    end else if (re_i) begin
      rdata_o <= ({1'b0, raddr_i} < DEPTH_W) ? mem_q[raddr_i] : {WIDTH{1'b0}};
    end
  end

endmodule
