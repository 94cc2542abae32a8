// Logic domain under test whose chain length is chosen at run time.
module tb_scan_domain #(
    parameter int NCHAIN = 64,
    parameter int PLAIN_MAX = 256
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              test_mode,
    input  logic [       1:0] cg_en,
    input  logic              scan_en,
    input  logic [NCHAIN-1:0] scan_in,
    output logic [NCHAIN-1:0] scan_out,
    input  int                chain_len,
    input  bit                plain
);

  localparam int NFLOP = 216;  // scan state bits of mb_cut_mac_crc
  localparam int HALF = NCHAIN / 2;
  localparam int NLEN = 3;
  localparam int LENGTHS[NLEN] = '{16, 32, 200};

  // The datapath must fit into the lower half of the chains, so the small
  // build has no 16-flop variant.
  function automatic bit fits(input int length);
    return (NFLOP + length - 1) / length <= HALF;
  endfunction

  function automatic bit length_supported();
    if (plain) return chain_len >= 2 && chain_len <= PLAIN_MAX;
    for (int i = 0; i < NLEN; i++) if (LENGTHS[i] == chain_len && fits(chain_len)) return 1'b1;
    return 1'b0;
  endfunction

  // FAULT INJECTION
  // Same calls as mb_cut_domain. Only the selected variant takes the fault.
  int          fault_site;
  int          fault_bit;
  bit          fault_value;
  bit          fault_on;
  int unsigned fault_requests;

  task inject_stuck(input integer site, input integer bit_index, input stuck_value);
    if (plain) begin
      $display("ERROR: a stuck-at fault needs the reference circuit, the chains are plain");
      $display("TEST FAILED");
      $fatal(1, "fault on plain chains");
    end
    fault_site  = site;
    fault_bit   = bit_index;
    fault_value = stuck_value;
    fault_on    = 1'b1;
    fault_requests++;
  endtask

  task release_stuck();
    fault_on = 1'b0;
    fault_requests++;
  endtask

  // REFERENCE CIRCUIT VARIANTS
  // Unselected variants see no clock, so they cost little simulation time.
  logic [NCHAIN-1:0] variant_out[NLEN];

  for (genvar i = 0; i < NLEN; i++) begin : g_len
    if (fits(LENGTHS[i])) begin : g_cut
      wire on = !plain && chain_len == LENGTHS[i];

      mb_cut_domain #(
          .NCHAIN   (NCHAIN),
          .CHAIN_LEN(LENGTHS[i])
      ) cut (
          .clk      (clk & on),
          .rst_n    (rst_n),
          .test_mode(test_mode),
          .cg_en    (cg_en),
          .scan_en  (scan_en),
          .scan_in  (scan_in),
          .scan_out (variant_out[i])
      );

      always @(fault_requests) begin
        if (on && fault_on) cut.inject_stuck(fault_site, fault_bit, fault_value);
        else cut.release_stuck();
      end
    end else begin : g_none
      assign variant_out[i] = '0;
    end
  end

  // PLAIN CHAINS
  // Shift when enabled, and on capture each flop takes the XOR of itself and
  // its neighbour so that captures change the signature. Flops above the
  // chosen length feed nothing back.
  logic [PLAIN_MAX-1:0] chain   [NCHAIN];
  logic [   NCHAIN-1:0] plain_out;
  wire                  plain_clk = clk & plain;

  for (genvar c = 0; c < NCHAIN; c++) begin : g_chain
    wire half_en = cg_en[c>=HALF];
    always @(posedge plain_clk or negedge rst_n) begin
      if (!rst_n) begin
        chain[c] <= '0;
      end else if (test_mode && half_en) begin
        if (scan_en) chain[c] <= {chain[c][PLAIN_MAX-2:0], scan_in[c]};
        else chain[c] <= chain[c] ^ {chain[c][PLAIN_MAX-2:0], chain[c][chain_len-1]};
      end
    end
    assign plain_out[c] = chain[c][chain_len-1];
  end

  // OUTPUT SELECT
  always_comb begin
    scan_out = plain_out;
    if (!plain)
      for (int i = 0; i < NLEN; i++) if (LENGTHS[i] == chain_len) scan_out = variant_out[i];
  end

endmodule
