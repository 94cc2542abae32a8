// Single-port SRAM macro of the memory-test testbench, built on the package fault model.
module mbist_sram
  import mbist_tb_pkg::*;
(
    input  logic          clk,
    input  logic          cs,
    input  logic          we,
    input  logic [AW-1:0] addr,
    input  logic [DW-1:0] wdata,
    input  logic [DW-1:0] wmask,
    output logic [DW-1:0] rdata
);

  sram_model   model;
  int unsigned reads;
  int unsigned writes;
  int unsigned unknown_selects;

  initial begin
    model = new();
    reads = 0;
    writes = 0;
    unknown_selects = 0;
  end

  // Read data is held for one cycle only, so a late capture sees a marker pattern.
  always @(posedge clk) begin
    rdata <= {(DW / 16) {16'hBAD0}};
    if ($isunknown(cs)) begin
      unknown_selects++;
    end else if (cs) begin
      if ($isunknown({we, addr})) begin
        $error("macro %m: unknown control with select high");
      end else if (we) begin
        model.write(int'(addr), wdata, wmask);
        writes++;
      end else begin
        rdata <= model.read(int'(addr));
        reads++;
      end
    end
  end

endmodule
