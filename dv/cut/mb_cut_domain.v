// Logic domain under test: the datapath stitched into NCHAIN scan chains padded with shift flops.
module mb_cut_domain #(
    parameter integer NCHAIN = 64,
    parameter integer CHAIN_LEN = 200
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              test_mode,
    input  wire [       1:0] cg_en,
    input  wire              scan_en,
    input  wire [NCHAIN-1:0] scan_in,
    output wire [NCHAIN-1:0] scan_out
);

  localparam integer NFLOP = 216;  // scan state bits of mb_cut_mac_crc
  localparam integer NSEG = (NFLOP + CHAIN_LEN - 1) / CHAIN_LEN;
  localparam integer HALF = NCHAIN / 2;
  localparam integer LAST_PAD = NSEG * CHAIN_LEN - NFLOP;

  // CLOCK GATES
  wire [1:0] gclk;

  mb_cut_cg u_cg_lo (
      .clk(clk),
      .test_mode(test_mode),
      .en(cg_en[0]),
      .gclk(gclk[0])
  );

  mb_cut_cg u_cg_hi (
      .clk(clk),
      .test_mode(test_mode),
      .en(cg_en[1]),
      .gclk(gclk[1])
  );

  // DATAPATH
  // The datapath sits on the lower half clock, so it must fit into chains 0..HALF-1. A
  // shorter configuration stops elaboration on a module that does not exist.
  generate
    if (NSEG > HALF) begin : g_chains_too_short
      mb_cut_domain_chains_too_short u_stop ();
    end
  endgenerate

  wire [NSEG-1:0] dp_scan_out;

  // The functional outputs go nowhere while the domain is tested alone.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    31:0] dp_res;
  wire            dp_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  mb_cut_mac_crc #(
      .CHAIN_LEN(CHAIN_LEN),
      .NFLOP(NFLOP),
      .NSEG(NSEG)
  ) u_datapath (
      .clk(gclk[0]),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .scan_en(scan_en),
      .scan_in(scan_in[NSEG-1:0]),
      .scan_out(dp_scan_out),
      .op_a_i(32'h0000_0000),
      .op_b_i(32'h0000_0000),
      .mac_en_i(1'b0),
      .acc_clr_i(1'b0),
      .crc_en_i(1'b0),
      .crc_init_i(1'b0),
      .res_sel_i(1'b0),
      .res_o(dp_res),
      .carry_o(dp_carry)
  );

  // PADDING
  // Plain shift flops that hold while scan_en is low, so the capture pulses leave them alone
  // whatever the scan-in ports carry in those cycles.
  genvar chain;
  generate
    for (chain = 0; chain < NCHAIN; chain = chain + 1) begin : g_chain
      localparam integer PAD = (chain < NSEG - 1) ? 0 : ((chain == NSEG - 1) ? LAST_PAD : CHAIN_LEN);
      localparam integer H = (chain < HALF) ? 0 : 1;
      wire head;
      if (chain < NSEG) begin : g_dp
        assign head = dp_scan_out[chain];
      end else begin : g_in
        assign head = scan_in[chain];
      end
      if (PAD == 0) begin : g_nopad
        assign scan_out[chain] = head;
      end else begin : g_pad
        reg [PAD-1:0] pad_q;
        if (PAD == 1) begin : g_one
          always @(posedge gclk[H] or negedge rst_n) begin
            if (!rst_n) begin
              pad_q <= 1'b0;
            end else if (scan_en) begin
              pad_q <= head;
            end
          end
        end else begin : g_many
          always @(posedge gclk[H] or negedge rst_n) begin
            if (!rst_n) begin
              pad_q <= {PAD{1'b0}};
            end else if (scan_en) begin
              pad_q <= {pad_q[PAD-2:0], head};
            end
          end
        end
        assign scan_out[chain] = pad_q[PAD-1];
      end
    end
  endgenerate

  // FAULT INJECTION
  // Testbench hook for the failing-LOGIC tests. A site picks a datapath net and bit_index
  // one of its bits, which stays forced until release_stuck.
  localparam integer SITE_PROD_LO = 0;
  localparam integer SITE_PROD_SUM = 1;
  localparam integer SITE_ACC_SUM = 2;
  localparam integer SITE_CRC_NEXT = 3;

  reg     fault_on = 1'b0;
  integer fault_site = 0;
  integer fault_bit = 0;
  reg     fault_value = 1'b0;

  task inject_stuck;
    input integer site;
    input integer bit_index;
    input stuck_value;
    begin
      fault_site = site;
      fault_bit = bit_index;
      fault_value = stuck_value;
      fault_on = 1'b1;
    end
  endtask

  task release_stuck;
    begin
      fault_on = 1'b0;
    end
  endtask

  genvar fbit;
  generate
    for (fbit = 0; fbit < 32; fbit = fbit + 1) begin : g_fault
      // Body first, then wait, so that a call at time zero is seen whichever process runs first.
      always begin
        release u_datapath.prod_lo_d[fbit];
        release u_datapath.prod_sum[fbit];
        release u_datapath.acc_sum[fbit];
        release u_datapath.crc_next[fbit];
        if (fault_on && fault_bit == fbit) begin
          case (fault_site)
            SITE_PROD_LO:  force u_datapath.prod_lo_d[fbit] = fault_value;
            SITE_PROD_SUM: force u_datapath.prod_sum[fbit] = fault_value;
            SITE_ACC_SUM:  force u_datapath.acc_sum[fbit] = fault_value;
            SITE_CRC_NEXT: force u_datapath.crc_next[fbit] = fault_value;
            default:       ;
          endcase
        end
        @(fault_on or fault_site or fault_bit or fault_value);
      end
    end
  endgenerate

endmodule
